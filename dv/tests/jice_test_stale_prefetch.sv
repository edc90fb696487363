// jice_test_stale_prefetch: a descriptor ring moved while the queue holds prefetched
//                           descriptors runs only the new ring's jobs ("Registers", ring
//                           base and size registers).
// Function: on one queue more jobs than the job slots hold are rung while the memory holds
//           back a payload read of the first one, so the slots fill and descriptors stay
//           prefetched behind them; the other queues run random jobs. The queue is disabled
//           (ENABLE cleared, STOP clear), the held read released, and the test waits for
//           Q_STATUS.IDLE: the dispatched jobs complete and are checked, and DR_CONS counts
//           the fetched descriptors, prefetched ones included (the test fails unless some
//           were fetched and not dispatched). Then the procedure of the specification:
//           Q_DR_BASE_LO/HI written with a new ring (no PSLVERR: the queue is disabled and
//           idle), DR_PROD set to DR_CONS, new jobs written into the new ring at those
//           indices, ENABLE set and the doorbell rung. Every new job must complete in ring
//           order as the model predicts; a dispatched stale descriptor would give a
//           completion with a foreign cookie or a write outside the allowed destinations.
//           At the end no job of the old ring that was not dispatched has written its
//           destination or a completion. Done twice, on two queues.
class jice_test_stale_prefetch extends jice_test_base;

  bit          gen_stop;
  jice_job     stale    [$];
  int unsigned n_sub;

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub = 0;
  endfunction

  task background(int unsigned qv);
    int unsigned others[$];
    for (int unsigned k = 0; k < cfg.num_queues; k++) if (k != qv) others.push_back(k);
    while (!gen_stop) begin
      if (env.outstanding() < 24 + cfg.job_slots + 8 && others.size() > 0) begin
        void'(env.build_submit(env.gen.rand_spec(others[$urandom_range(others.size()-1, 0)])));
        n_sub++;
      end else begin
        repeat (16) @(posedge env.ctl.clk);
      end
    end
  endtask

  task move_ring(int unsigned qv);
    jice_queue_seq           qs;
    jice_job                 j;
    jice_job                 first;
    jice_axi_err_rule        hold;
    logic             [31:0] v;
    bit                      ok;
    int unsigned             cons;
    int unsigned             n_old;
    int unsigned             n_stale;
    int unsigned             dropped;
    longint unsigned         t0;
    longint unsigned         a;
    longint unsigned         new_base;
    qs = env.q[qv];
    n_old = cfg.job_slots + 10;
    // Old ring: the first job's payload read is held; the slots fill behind it.
    for (int unsigned k = 0; k < n_old; k++) begin
      // Short random jobs; the first an encryption of 256 bytes.
      j = env.build_submit(env.gen.short_spec(qv, 40, 200, "old ring", (k == 0) ? 256 : 0));
      n_sub++;
      if (k == 0) begin
        first = j;
        a = jice_env::seg_addr(j.src_segs, 100);
        hold = env.axi.add_hold($sformatf("job %0d payload, held", j.id), a, a);
      end
    end
    while (qs.pending.size() > 0) @(posedge env.ctl.clk);
    t0 = env.ctl.cycle;
    while (hold.hits == 0 && env.ctl.cycle - t0 < 400_000) @(posedge env.ctl.clk);
    if (hold.hits == 0) jice_tb_log::error($sformatf("queue %0d: held read never issued", qv));
    repeat (3000) @(posedge env.ctl.clk);
    // Disable; the dispatched jobs finish once the read is released.
    qs.hold_submit = 1'b1;
    while (qs.submit_busy) @(posedge env.ctl.clk);
    qs.enable(1'b0);
    repeat ($urandom_range(200, 20)) @(posedge env.ctl.clk);
    hold.holding = 1'b0;
    env.regs.wait_q_idle(qv, 400_000, ok);
    // Let the poller take the completions of the dispatched jobs.
    env.regs.rd(env.regs.qaddr(qv, Q_CR_PROD), v);
    t0 = env.ctl.cycle;
    while (qs.cr_idx != (int'(v[15:0]) & qs.cr_mask()) && env.ctl.cycle - t0 < 100_000) begin
      @(posedge env.ctl.clk);
    end
    qs.quiesce();
    env.axi.remove_rule(hold);
    if (!first.completed)
      jice_tb_log::error($sformatf("%s: held job not completed", first.describe()));
    env.regs.rd(env.regs.qaddr(qv, Q_DR_CONS), v);
    cons = int'(v[15:0]) & qs.dr_mask();
    // Jobs left: fetched and not dispatched (stale), or never fetched.
    n_stale = 0;
    dropped = 0;
    if (qs.inflight.size() > 0) begin
      n_stale = (cons - qs.inflight[0].dr_idx) & qs.dr_mask();
      if (n_stale > qs.inflight.size()) n_stale = qs.inflight.size();
    end
    while (qs.inflight.size() > 0) begin
      j = qs.inflight.pop_front();
      env.sb.disallow(j);
      stale.push_back(j);
      dropped++;
    end
    jice_tb_log::info($sformatf(
                      {
                        "queue %0d disabled and idle: %0d jobs completed, DR_CONS %0d, %0d jobs ",
                        "left (%0d fetched, not dispatched)"
                      },
                      qv,
                      n_old - dropped,
                      cons,
                      dropped,
                      n_stale
                      ));
    if (n_stale == 0) begin
      jice_tb_log::error($sformatf(
                         {
                           "queue %0d: no descriptor prefetched and not dispatched at the ",
                           "disable (test precondition)"
                         },
                         qv
                         ));
    end
    qs.cr_seq_next -= dropped;
    // The new ring: same size, new base; indices continue at DR_CONS.
    new_base = env.alloc.get(64 << qs.dr_log2, 64, 0);
    env.regs.wr(env.regs.qaddr(qv, Q_DR_BASE_LO), new_base[31:0]);
    env.regs.wr(env.regs.qaddr(qv, Q_DR_BASE_HI), new_base[63:32]);
    env.regs.rd_check(env.regs.qaddr(qv, Q_DR_BASE_LO), new_base[31:0], 32'hFFFF_FFC0,
                      "Q_DR_BASE_LO after the move");
    qs.dr_base   = new_base;
    qs.prod      = cons;
    qs.cons_seen = cons;
    env.regs.wr(env.regs.qaddr(qv, Q_DR_PROD), 32'(cons));
    qs.enable(1'b1);
    qs.resume();
    for (int unsigned k = 0; k < 8; k++) begin
      void'(env.build_submit(env.gen.short_spec(qv, 40, 200, "new ring")));
      n_sub++;
    end
  endtask

  // No stale job wrote its destination.
  function void check_stale();
    foreach (stale[k]) begin
      foreach (stale[k].refs[0].dst[a]) begin
        if (env.mem.read_byte(a) != stale[k].refs[0].dst[a].old) begin
          jice_tb_log::error($sformatf(
                             "%s: a descriptor of the old ring ran: destination byte %h written",
                             stale[k].describe(),
                             a
                             ));
          break;
        end
      end
    end
  endfunction

  virtual task body();
    int unsigned     qv;
    longint unsigned t0;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 6, 6, 6, 6);
    for (int unsigned r = 0; r < 2; r++) begin
      qv = (r == 0) ? 0 : cfg.num_queues - 1;
      env.phase_name = $sformatf("stale prefetch: queue %0d", qv);
      gen_stop = 1'b0;
      fork
        background(qv);
      join_none
      move_ring(qv);
      // The new ring's jobs complete while the other queues keep running.
      t0 = env.ctl.cycle;
      while (env.q[qv].outstanding() > 0 && env.ctl.cycle - t0 < 300_000) begin
        repeat (16) @(posedge env.ctl.clk);
      end
      if (env.q[qv].outstanding() > 0) begin
        jice_tb_log::error($sformatf(
                           "queue %0d: %0d jobs of the new ring not completed after 300000 cycles",
                           qv,
                           env.q[qv].outstanding()
                           ));
      end
      gen_stop = 1'b1;
      env.wait_all(300_000);
      // A stale descriptor that ran shifts every later completion: end here.
      if (jice_tb_log::errors != 0)
        env.fail_now("jobs of the moved ring did not complete as predicted");
    end
    check_stale();
    foreach (stale[k]) env.q[stale[k].qid()].release_job(stale[k]);
    expect_checked(n_sub - stale.size());
  endtask

endclass : jice_test_stale_prefetch
