// gh_test_basic: GHASH unit test ghash_basic.
// 1. Every AAD and text block count from 0 to 2*LANES (so every residue of the job's block
//    count modulo q), each field with a full and with a partial last block (masked data):
//    empty jobs (LEN only) and GMAC-only jobs included; both channels, random idle cycles,
//    H powers written early and just in time (one cycle before the first token).
// 2. NULL-ended jobs: for every AAD and text count up to LANES, a NULL in place of each of
//    the job's tokens (the first one included: a NULL job of its own).
// 3. Random jobs on both channels with random gaps.
class gh_test_basic extends gh_test;

  function new(gh_cfg cfg, virtual tb_ghash_if vif);
    super.new(cfg, vif);
  endfunction

  task body();
    int unsigned q;
    int unsigned n;
    gh_job       j;
    chan_e       ch;
    q           = cfg.lanes;
    ch          = CH_LA;
    // 1. Block counts and partial blocks.
    str.mix     = gh_stream::MIX_RANDOM;
    str.idle_pm = 300;
    for (int unsigned pass = 0; pass < 2; pass++) begin
      str.prep_depth = (pass == 0) ? 2 : 0;
      for (int unsigned na = 0; na <= 2 * q; na++) begin
        for (int unsigned nt = 0; nt <= 2 * q; nt++) begin
          for (int unsigned pa = 0; pa < 2; pa++) begin
            for (int unsigned pt = 0; pt < 2; pt++) begin
              if ((na == 0 && pa == 1) || (nt == 0 && pt == 1)) continue;
              str.push(new_job(ch, blk_len(na, pa == 1), blk_len(nt, pt == 1)));
              ch = (ch == CH_LA) ? CH_IL : CH_LA;
            end
          end
        end
      end
      run_until_idle();
    end
    tb_report::info($sformatf("block counts done: %0d jobs", str.n_ended));
    // 2. NULL-ended jobs.
    str.prep_depth = 1;
    str.idle_pm    = 200;
    n              = 0;
    for (int unsigned na = 0; na <= q; na++) begin
      for (int unsigned nt = 0; nt <= q; nt++) begin
        for (int unsigned at = 0; at <= na + nt; at++) begin
          j = new_job(ch, blk_len(na, 1'($urandom())), blk_len(nt, 1'($urandom())));
          end_with_null(j, at);
          str.push(j);
          ch = (ch == CH_LA) ? CH_IL : CH_LA;
          n++;
        end
      end
    end
    run_until_idle();
    tb_report::info($sformatf("NULL-ended jobs done: %0d", n));
    // 3. Random jobs.
    str.prep_depth = 2;
    str.idle_pm    = 150;
    for (int unsigned k = 0; k < cfg.jobs; k++) begin
      str.push(rand_job(chan_e'($urandom_range(1)), 100, 50, 100, 0));
    end
    run_until_idle();
  endtask

  function void final_checks();
    tb_report::check(sb.n_aborted > 0 && sb.n_sums > sb.n_aborted,
                     "no aborted or no complete job checked");
  endfunction

endclass : gh_test_basic
