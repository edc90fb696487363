// gh_test_reset: GHASH unit test ghash_reset: reset under traffic.
// Random jobs on both channels, IV hashes and side-port requests run; at random moments the
// reset is asserted asynchronously inside a cycle for 1 to 6 cycles. Everything in flight
// is dropped; no output may be valid during reset and none of the jobs, IV hashes or
// products from before the reset may come out afterwards (the scoreboard and the agents
// expect nothing); after each reset the traffic resumes and every result must be correct.
class gh_test_reset extends gh_test;

  function new(gh_cfg cfg, virtual tb_ghash_if vif);
    super.new(cfg, vif);
  endfunction

  task body();
    gh_job j;
    int unsigned n_rounds;
    n_rounds       = 8;
    str.mix        = gh_stream::MIX_RANDOM;
    str.idle_pm    = 100;
    str.prep_depth = 2;
    ivh.gap_pm     = 200;
    mul.rate_pm    = 400;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      mul.n_left = 1000;
      for (int unsigned k = 0; k < cfg.jobs / n_rounds + 4; k++) begin
        j = rand_job(chan_e'($urandom_range(1)), 100, 50, 80, 0);
        if (j.chan == CH_LA && $urandom_range(2) == 0) begin
          j.iv = gh_job::rand_bytes($urandom_range(64, 13));
        end
        str.push(j);
      end
      // Traffic for a random time, then a reset in the middle of it.
      run_cycles($urandom_range(1500, 100));
      apply_reset($urandom_range(6, 1));
    end
    // Traffic again after the last reset, run to the end and checked.
    mul.n_left = 300;
    for (int unsigned k = 0; k < cfg.jobs / n_rounds + 4; k++) begin
      str.push(rand_job(chan_e'($urandom_range(1)), 100, 50, 80, 0));
    end
    run_until_idle();
    mul.n_left = 0;
  endtask

  function void final_checks();
    tb_report::check(n_resets == 8, $sformatf("%0d resets applied", n_resets));
    tb_report::check(str.n_dropped > 0, "no reset hit a job in flight");
  endfunction

endclass : gh_test_reset
