// chain_xts_test: base of the XTS chain tests: the cycle loop, the reset, the job
// generator and the end report. A test derives from this class, queues XTS jobs in body()
// (rand_job() gives a job with random Key2, key size, i_0 and number of units); run() resets
// the unit, runs the jobs to their release and the freeing of their chain, idles 300 cycles
// (no candidate, no tweak word may be valid) and prints TEST PASSED only when no check
// failed and checks were made. Needs XTS_EN = 1 (the top module fails the run otherwise).
// Plusargs: +xjobs=N (jobs), +pop_pm=N (per mille of cycles the generator pops a word at the
// head), +cand_pm (chain_cfg).
virtual class chain_xts_test extends chain_xts_env;

  int unsigned n_jobs;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    int unsigned v;
    super.new(cfg, vif);
    if (!$value$plusargs("xjobs=%d", n_jobs)) n_jobs = 60;
    if ($value$plusargs("pop_pm=%d", v)) pop_pm = v;
  endfunction

  pure virtual task body();

  virtual function void final_checks();
  endfunction

  // XTS key sizes of the configuration: XTS-AES-128 and XTS-AES-256 only.
  function key_size_e rand_ks();
    if (!cfg.supports(KS_256)) return KS_128;
    if (!cfg.supports(KS_128)) return KS_256;
    return ($urandom_range(1) != 0) ? KS_256 : KS_128;
  endfunction

  function chain_xts_job rand_job();
    chain_xts_job j;
    j = new();
    j.slot = SLOT_W'($urandom_range(cfg.job_slots - 1));
    j.ks = rand_ks();
    for (int k = 0; k < 8; k++) j.key2[32*k+:32] = $urandom();
    if (j.ks == KS_128) j.key2[127:0] = '0;
    for (int k = 0; k < 4; k++) j.i0[32*k+:32] = $urandom();
    case ($urandom_range(
        9
    ))
      0, 1:    j.nunits = 1;
      2, 3, 4: j.nunits = $urandom_range(8, 2);
      5, 6, 7: j.nunits = $urandom_range(24, 9);
      8:       j.nunits = $urandom_range(70, 25);
      default: j.nunits = $urandom_range(4, 3);
    endcase
    for (int k = 0; k < 8; k++) j.key1[32*k+:32] = $urandom();
    if (j.ks == KS_128) j.key1[127:0] = '0;
    j.cts_dir = ($urandom_range(1) != 0) ? AES_INV : AES_FWD;
    for (int k = 0; k < 4; k++) begin
      j.cts_block[32*k+:32] = $urandom();
      j.cts_data[32*k+:32]  = $urandom();
    end
    j.rel_delay = $urandom_range(6);
    return j;
  endfunction

  // Plans an early release of job j after p pops (p < nunits; no stealing return then).
  function void plan_release(chain_xts_job j, int unsigned p, int unsigned delay);
    j.cts            = 1'b0;
    j.rel_after_pops = (p < j.nunits) ? int'(p) : int'(j.nunits) - 1;
    j.rel_delay      = int'(delay);
  endfunction

  task cycle();
    @(posedge vif.clk);
    if (vif.rst_n && !in_reset) begin
      sample (cyc);
    end else begin
      chk(
          !vif.cand_valid && !vif.crd_req_valid && !vif.imp_res_valid && !vif.cres_valid &&
          vif.xtw_valid == '0,
          "an output valid during reset");
    end
    cyc++;
    if (in_reset) begin
      drive_idle();
      return;
    end
    drive(cyc);
  endtask

  task run_cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  task run_jobs(longint timeout);
    longint t0;
    t0 = cyc;
    while (todo.size() != 0 || j0 != null || by_chain.size() != 0) begin
      cycle();
      if (cyc - t0 > timeout) begin
        err($sformatf(
            "%0d jobs not finished after %0d cycles",
            todo.size() + (j0 != null) + by_chain.size(),
            timeout
            ));
        foreach (by_chain[k]) tb_report::info({"  open: ", by_chain[k].describe()});
        return;
      end
    end
  endtask

  task run();
    int unsigned n_units;
    vif.rst_n = 1'b1;
    #0.2;
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    drive_idle();
    run_cycles(5);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    in_reset  = 1'b0;
    clear_inputs();
    for (int b = 0; b < XTW_BUFS; b++) buf_free_at[b] = cyc;
    tb_report::info($sformatf(
                    "tb_chain: test %s, CHAINS %0d, XTW_BUFS %0d, XTW_DEPTH %0d, L = %0d (AES-128)",
                    cfg.test,
                    cfg.chains,
                    XTW_BUFS,
                    XTW_DEPTH,
                    cfg.aes_lat(
                        KS_128
                    )
                    ));
    body();
    n_units = 0;
    foreach (todo[k]) n_units += todo[k].nunits;
    run_jobs(longint'(n_units) * 400 + 20000);
    for (int k = 0; k < 300; k++) begin
      cycle();
      chk(!vif.cand_valid && vif.xtw_valid == '0,
          "a candidate or a tweak word valid with no XTS job open");
    end
    final_checks();
    tb_report::info($sformatf(
                    {
                      "jobs: %0d finished of %0d; %0d tweak tokens, %0d words returned, %0d pops, ",
                      "%0d XC1 returns, %0d early releases, %0d returns dropped after a release, ",
                      "%0d candidates withdrawn"
                    },
                    finished.size(),
                    n_jobs,
                    n_tok,
                    n_words,
                    n_pops,
                    n_cts,
                    n_rel_early,
                    n_dropped_ret,
                    n_withdrawn
                    ));
    tb_report::info($sformatf(
                    {
                      "cycles: %0d with XTW_DEPTH words held, %0d with an open waiting for a ",
                      "buffer; %0d abort and %0d kill cycles (noise)"
                    },
                    n_full,
                    n_wait_buf,
                    n_aborts,
                    n_kills
                    ));
    chk(finished.size() == n_jobs, "not every XTS job finished");
    if (tb_report::n_errors == 0 && tb_report::n_checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", cfg.test, tb_report::n_checks);
    end else begin
      $display("TEST FAILED: %s, %0d errors in %0d checks", cfg.test, tb_report::n_errors,
               tb_report::n_checks);
    end
  endtask

endclass : chain_xts_test
