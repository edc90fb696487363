// jice_test_reset: core reset in the middle of traffic, then a clean run.
// Function: random jobs run on every queue; at a random cycle with jobs in flight rst_ni is
//           asserted (the APB side stays out of reset, with no transfer in progress); the jobs
//           in flight are dropped by the bench and the memory agent. After the release: the
//           engine idle, CTRL and every Q_CTRL at their reset value 0, ring indices 0, every
//           context invalid (attribute window), no write from a job of before the reset; then
//           keys installed again, queues set up again on new rings, and +JOBS=N random jobs
//           (default 120) completed and checked.
class jice_test_reset extends jice_test_base;

  bit gen_stop;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task traffic();
    while (!gen_stop) begin
      if (env.outstanding() < 48) void'(env.build_submit(env.gen.rand_spec()));
      else repeat (8) @(posedge env.ctl.clk);
    end
  endtask

  virtual task body();
    int unsigned n;
    logic [31:0] v;
    int unsigned lost;
    n = cfg.jobs_given ? cfg.jobs : 120;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    for (int unsigned r = 0; r < 2; r++) begin
      env.phase_name = $sformatf("reset: traffic %0d", r);
      gen_stop = 1'b0;
      fork
        traffic();
      join_none
      repeat ($urandom_range(9000, 3000)) @(posedge env.ctl.clk);
      gen_stop = 1'b1;
      @(posedge env.ctl.clk);
      lost = env.outstanding();
      jice_tb_log::info(
          $sformatf(
          "core reset with %0d jobs outstanding, %0d checked so far", lost, env.sb.n_checked));
      if (lost == 0) jice_tb_log::error("reset test: no job outstanding at the reset");
      env.phase_name = "reset: core reset";
      env.core_reset($urandom_range(40, 5));
      // State after the reset.
      env.regs.rd_check(REG_CTRL, 32'h0, 32'hFFFF_FFFF, "CTRL after reset");
      env.regs.rd(REG_STATUS, v);
      if (!v[STATUS_IDLE_BIT] || v[STATUS_HALTED_LSB+:8] != 0) begin
        jice_tb_log::error($sformatf("STATUS %h after reset", v));
      end
      for (int unsigned k = 0; k < cfg.num_queues; k++) begin
        env.regs.rd_check(env.regs.qaddr(k, Q_CTRL), 32'h0, 32'hFFFF_FFFF, $sformatf(
                          "Q_CTRL %0d after reset", k));
        env.regs.rd_check(env.regs.qaddr(k, Q_DR_CONS), 32'h0, 32'hFFFF, $sformatf(
                          "Q_DR_CONS %0d after reset", k));
        env.regs.rd_check(env.regs.qaddr(k, Q_CR_PROD), 32'h0, 32'hFFFF, $sformatf(
                          "Q_CR_PROD %0d after reset", k));
      end
      for (int unsigned c = 0; c < cfg.num_ctx; c += (cfg.num_ctx / 8)) begin
        env.regs.ctx_status(c, v);
        if (v[CTXST_VALID_BIT]) jice_tb_log::error($sformatf("context %0d valid after reset", c));
      end
      // A quiet spell: no write may arrive for the jobs of before the reset.
      repeat (2000) @(posedge env.ctl.clk);
      env.phase_name = $sformatf("reset: clean run %0d", r);
      bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    end
    run_random(n, 48);
    env.wait_all();
    expect_checked(n);
  endtask

endclass : jice_test_reset
