// gh_test: base of the GHASH unit tests: the environment, the cycle loop and the end report.
// Each cycle, at the rising edge, the agents sample the values of the cycle that ends (the
// scoreboard, the IV-hash and side-port agents) and then drive the next cycle (stream,
// IV-hash, side port). A test derives from this class and writes body(); run() resets the
// unit, runs body(), drains, and prints TEST PASSED only when no check failed, every job
// was checked and the test's own conditions hold. The watchdog is in the top module.
virtual class gh_test;

  gh_cfg              cfg;
  virtual tb_ghash_if vif;
  gh_scoreboard       sb;
  gh_ivh_agent        ivh;
  gh_mul_agent        mul;
  gh_stream           str;
  longint             cyc;  // number of the cycle being driven
  bit                 in_reset;
  int unsigned        n_resets;

  function new(gh_cfg cfg, virtual tb_ghash_if vif);
    this.cfg = cfg;
    this.vif = vif;
    sb       = new(cfg);
    ivh      = new(cfg);
    mul      = new(cfg);
    str      = new(cfg, sb, ivh);
    cyc      = 0;
    in_reset = 1'b1;
    n_resets = 0;
  endfunction

  pure virtual task body();

  // Checks particular to a test, after the drain; report errors through tb_report.
  virtual function void final_checks();
  endfunction

  function void drive_idle();
    vif.in_valid  <= 1'b0;
    vif.hp_we     <= 1'b0;
    vif.ivh_valid <= 1'b0;
    vif.mul_valid <= 1'b0;
  endfunction

  // One cycle: sample the cycle that ends at this edge, then drive the next one.
  task cycle();
    gh_job released;
    @(posedge vif.clk);
    if (vif.rst_n && !in_reset) begin
      sb.sample(cyc, vif.sum_valid, vif.sum, released);
      if (released != null) str.release_slot(released);
      ivh.sample(cyc, vif.ivh_ready, vif.ivh_done, vif.ivh_j0);
      mul.sample(cyc, vif.mul_ready, vif.mul_rsp_valid, vif.mul_rsp);
    end else begin
      tb_report::check(!vif.sum_valid && !vif.ivh_done && !vif.mul_rsp_valid, $sformatf(
                       "cycle %0d: output valid during reset (sum %0b, J0 %0b, product %0b)",
                       cyc,
                       vif.sum_valid,
                       vif.ivh_done,
                       vif.mul_rsp_valid
                       ));
    end
    cyc++;
    if (in_reset) begin
      drive_idle();
      return;
    end
    str.step(cyc);
    ivh.drive(cyc);
    mul.drive(cyc);
    vif.in_valid  <= str.in_valid;
    vif.hp_we     <= str.hp_we;
    vif.ivh_valid <= ivh.valid;
    vif.mul_valid <= mul.valid;
    // Data registers of the neighbours hold their last value when not valid.
    if (str.in_valid) vif.in_tok <= str.in_tok;
    if (str.hp_we) begin
      vif.hp_slot <= str.hp_slot;
      vif.hp_data <= str.hp_data;
    end
    vif.ivh_slot <= ivh.slot;
    vif.ivh_data <= ivh.data;
    vif.ivh_last <= ivh.last;
    vif.mul_a    <= mul.a;
    vif.mul_b    <= mul.b;
  endtask

  task run_cycles(int unsigned n);
    repeat (n) cycle();
  endtask

  // Reset asserted asynchronously inside a cycle, held for n cycles, released between edges.
  // Everything in flight is dropped on both sides; afterwards any output of a job from before
  // the reset is an error (the scoreboard and agents expect nothing).
  task apply_reset(int unsigned n);
    #0.3;
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    n_resets++;
    sb.reset();
    str.reset();
    ivh.reset();
    mul.reset();
    drive_idle();
    run_cycles(n);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    in_reset  = 1'b0;
  endtask

  // Runs until the stream has sent every queued job (their sums may still be on the way).
  task run_until_idle();
    int unsigned n;
    n = 0;
    while (str.busy()) begin
      cycle();
      n++;
      if (n > 200000) begin
        tb_report::error("stream did not finish");
        return;
      end
    end
  endtask

  // Runs until every queued job, IV hash and side-port request is done; timeout in cycles.
  task drain(int unsigned timeout);
    int unsigned n;
    n = 0;
    while (str.busy() || sb.pending() != 0 || ivh.busy() || mul.busy()) begin
      cycle();
      n++;
      if (n > timeout) begin
        tb_report::error($sformatf(
                         "drain: not done in %0d cycles (stream %0b, %0d sums, IV %0b, side %0b)",
                         timeout,
                         str.busy(),
                         sb.pending(),
                         ivh.busy(),
                         mul.busy()
                         ));
        return;
      end
    end
    // Nothing more may come out.
    run_cycles(4 * cfg.lat_max());
  endtask

  // Job of a channel with AAD and text lengths in bytes.
  function gh_job new_job(chan_e ch, int unsigned a_len, int unsigned t_len);
    gh_job j;
    j = new(ch);
    j.rand_key();
    j.aad = gh_job::rand_bytes(a_len);
    j.txt = gh_job::rand_bytes(t_len);
    return j;
  endfunction

  // A byte length of nblk blocks; partial: the last block has 1 .. 15 bytes.
  static function int unsigned blk_len(int unsigned nblk, bit partial);
    if (nblk == 0) return 0;
    return partial ? 16 * nblk - $urandom_range(15, 1) : 16 * nblk;
  endfunction

  function void end_with_null(gh_job j, int at);
    status_e st[4] = '{ST_RD_SLVERR, ST_RD_DECERR, ST_ABORTED, ST_SG_MISMATCH};
    j.null_at     = at;
    j.null_status = st[$urandom_range(3)];
    j.null_phase  = phase_e'($urandom_range(5, 1));
  endfunction

  // A random job: lengths mostly short, around block boundaries, sometimes long; GMAC-only,
  // empty and NULL-ended jobs at the given rates (per mille).
  function gh_job rand_job(chan_e ch, int unsigned gmac_pm, int unsigned empty_pm,
                           int unsigned null_pm, int unsigned min_blocks);
    gh_job       j;
    int unsigned a;
    int unsigned t;
    int unsigned r;
    do begin
      r = $urandom_range(999);
      a = ($urandom_range(3) == 0) ? 0 : rand_len();
      t = rand_len();
      if (r < gmac_pm) t = 0;
      else if (r < gmac_pm + empty_pm) begin
        a = 0;
        t = 0;
      end
    end while (((a + 15) / 16 + (t + 15) / 16 + 1) < min_blocks);
    j = new_job(ch, a, t);
    if ($urandom_range(999) < null_pm) begin
      end_with_null(j, $urandom_range((a + 15) / 16 + (t + 15) / 16));
    end
    return j;
  endfunction

  static function int unsigned rand_len();
    int unsigned r;
    r = $urandom_range(99);
    if (r < 60) return $urandom_range(16 * 2 * MAX_LANES);
    if (r < 90) return 16 * $urandom_range(12, 1) + $urandom_range(2) - 1;
    if (r < 98) return $urandom_range(600);
    return $urandom_range(4096);
  endfunction

  task run();
    // A falling edge of the reset, so that the flops' asynchronous reset takes effect
    // before the first clock edge whatever the random initial state.
    vif.rst_n = 1'b1;
    #0.2;
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    drive_idle();
    vif.in_tok   <= '0;
    vif.hp_slot  <= '0;
    vif.hp_data  <= '0;
    vif.ivh_slot <= '0;
    vif.ivh_data <= '0;
    vif.ivh_last <= 1'b0;
    vif.mul_a    <= '0;
    vif.mul_b    <= '0;
    run_cycles(5);
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    in_reset  = 1'b0;
    tb_report::info($sformatf(
                    "tb_ghash: test %s, LANES %0d, MUL_STAGES %0d, %0d + %0d slots",
                    cfg.test,
                    cfg.lanes,
                    cfg.mul_stages,
                    cfg.la_slots,
                    cfg.num_slots - cfg.la_slots
                    ));
    body();
    drain(20000);
    final_checks();
    sb.report();
    tb_report::info($sformatf(
                    "stream: %0d jobs, %0d tokens in %0d cycles, %0d idle for the spacing rule",
                    str.n_ended,
                    str.n_tok,
                    cyc,
                    str.n_idle_rule
                    ));
    tb_report::info($sformatf(
                    "IV hashes %0d, longest %0d; side port %0d, latency %0d .. %0d, wait <= %0d",
                    ivh.n_done,
                    ivh.lat_hi,
                    mul.n_rsp,
                    mul.lat_lo,
                    mul.lat_hi,
                    mul.wait_hi
                    ));
    tb_report::check(str.n_started == str.n_ended + str.n_dropped, $sformatf(
                     "%0d jobs started, %0d ended, %0d dropped by a reset",
                     str.n_started,
                     str.n_ended,
                     str.n_dropped
                     ));
    if (tb_report::n_errors == 0 && tb_report::n_checks > 0) begin
      $display("TEST PASSED: %s, %0d checks", cfg.test, tb_report::n_checks);
    end else begin
      $display("TEST FAILED: %s, %0d errors in %0d checks", cfg.test, tb_report::n_errors,
               tb_report::n_checks);
    end
  endtask

endclass : gh_test
