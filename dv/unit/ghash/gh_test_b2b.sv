// gh_test_b2b: GHASH unit test ghash_b2b: back-to-back jobs, no bubble added.
// Phases, each started after a quiet stretch, with a token at in_i in every cycle:
//  A. look-aside only, B. inline only: jobs of GH_JOB_GAP or more blocks, every residue of
//     the block count modulo q, no idle cycle between or inside jobs; every sum must come at
//     the exact latency the specification gives (2 + S, plus S - n for a tail of n < S
//     blocks after a full group), so the unit adds no bubble;
//  C. both channels interleaved block by block, jobs of two or more blocks: no idle cycle,
//     every sum within the specification's bounds;
//  D. tiny jobs (empty, one block, NULL jobs) back to back on both channels: idle cycles
//     only where the spacing rule needs them;
//  E. random jobs on random channels with no idle cycle except for the spacing rule.
// Each phase's input utilization is measured and printed; phases A and B must have a token
// in every cycle, phase C in every cycle while both channels have jobs.
class gh_test_b2b extends gh_test;

  function new(gh_cfg cfg, virtual tb_ghash_if vif);
    super.new(cfg, vif);
  endfunction

  // A job of at least min_blocks GHASH blocks with a given tail residue.
  function gh_job sized_job(chan_e ch, int unsigned min_blocks);
    int unsigned nb;
    int unsigned na;
    int unsigned nt;
    nb = min_blocks + $urandom_range(3 * cfg.lanes);
    na = $urandom_range(nb - 1);
    nt = nb - 1 - na;
    return new_job(ch, blk_len(na, 1'($urandom())), blk_len(nt, 1'($urandom())));
  endfunction

  // Runs one phase of n jobs of a kind (0: GH_JOB_GAP blocks or more, 1: two or more, 2:
  // tiny, 3: random), then checks and prints its input utilization.
  task phase(string name, gh_stream::mix_e mix, int unsigned kind, int unsigned n,
             bit must_be_full);
    longint      t0;
    longint      t1;
    longint      tok0;
    longint      rule0;
    longint      both0;
    int unsigned exact0;
    int unsigned ended0;
    chan_e       ch;
    run_cycles(4 * int'(gh_stream::QUIET));  // quiet stretch
    str.mix     = mix;
    str.idle_pm = 0;
    str.exact   = (mix == gh_stream::MIX_LA || mix == gh_stream::MIX_IL);
    exact0      = sb.n_exact;
    ended0      = str.n_ended;
    for (int unsigned k = 0; k < n; k++) begin
      ch = (mix == gh_stream::MIX_IL) ? CH_IL : (mix == gh_stream::MIX_LA) ? CH_LA : chan_e'(k % 2);
      case (kind)
        0: str.push(sized_job(ch, GH_JOB_GAP));
        1: str.push(sized_job(ch, 2));
        2: str.push(tiny_job(ch));
        default: str.push(rand_job(chan_e'($urandom_range(1)), 100, 50, 80, 0));
      endcase
    end
    // Let the stream prepare its first jobs, then measure from the first token on.
    do cycle(); while (!str.in_valid);
    t0    = cyc;
    tok0  = str.n_tok - 1;
    rule0 = str.n_idle_rule;
    both0 = str.n_idle_both;
    while (str.busy()) cycle();
    t1 = (str.last_tok_cycle[0] > str.last_tok_cycle[1]) ? str.last_tok_cycle[0] :
        str.last_tok_cycle[1];
    drain(20000);
    tb_report::info($sformatf(
                    "phase %s: %0d jobs, %0d tokens/%0d cycles (%0d %%), %0d gap idle, %0d exact",
                    name,
                    str.n_ended - ended0,
                    str.n_tok - tok0,
                    t1 - t0 + 1,
                    100 * (str.n_tok - tok0) / (t1 - t0 + 1),
                    str.n_idle_rule - rule0,
                    sb.n_exact - exact0
                    ));
    // One channel: a token in every cycle. Two channels: a token in every cycle while both
    // have jobs (at the end of the phase one channel runs alone, and its short jobs may
    // need idle cycles for the spacing rule).
    if (must_be_full && mix != gh_stream::MIX_ALT) begin
      tb_report::check((str.n_tok - tok0) == (t1 - t0 + 1), $sformatf(
                       "phase %s: %0d tokens in %0d cycles, expected one token every cycle",
                       name,
                       str.n_tok - tok0,
                       t1 - t0 + 1
                       ));
    end
    if (must_be_full) begin
      tb_report::check(
          str.n_idle_both == both0, $sformatf(
          "phase %s: %0d idle cycles while both channels had jobs", name, str.n_idle_both - both0));
    end
    if (str.exact) begin
      tb_report::check(
          (sb.n_exact - exact0) == n, $sformatf(
          "phase %s: %0d of %0d jobs checked at their exact latency", name, sb.n_exact - exact0, n
          ));
    end
  endtask

  function gh_job tiny_job(chan_e ch);
    gh_job j;
    case ($urandom_range(
        3
    ))
      0: j = new_job(ch, 0, 0);
      1: j = new_job(ch, $urandom_range(16, 1), 0);
      2: j = new_job(ch, 0, $urandom_range(16, 1));
      default: begin
        j = new_job(ch, $urandom_range(16), 0);
        end_with_null(j, 0);
      end
    endcase
    return j;
  endfunction

  task body();
    int unsigned n;
    n = (cfg.jobs < 40) ? 40 : cfg.jobs;
    str.prep_depth = 2;
    phase("A (look-aside only)", gh_stream::MIX_LA, 0, n / 2, 1'b1);
    phase("B (inline only)", gh_stream::MIX_IL, 0, n / 2, 1'b1);
    phase("C (interleaved)", gh_stream::MIX_ALT, 1, n, 1'b1);
    phase("D (tiny jobs)", gh_stream::MIX_ALT, 2, n, 1'b0);
    phase("E (random)", gh_stream::MIX_RANDOM, 3, n, 1'b0);
  endtask

endclass : gh_test_b2b
