// jice_test_flush_unstop: a flush requested while an earlier flush of the queue still reads 1,
//                         after STOP was cleared in between ("Registers", Q_CTRL.FLUSH).
// Function: one queue, no other traffic. Two long jobs are dispatched with a payload read of
//           the first held by the memory; the memory then sends no B response, so no job of
//           the queue can complete. STOP, FLUSH: FLUSH reads 1. STOP is cleared: FLUSH still
//           reads 1 (clearing STOP does not cut the flush short). A new long job N1 (its
//           payload read held too) is rung and must be dispatched (Q_STATUS in flight 3).
//           STOP is set again, a job N2 is rung and fetched (DR_CONS = DR_PROD) but not
//           dispatched; then FLUSH is written with STOP set. By the registers page that
//           flush ends N1, in flight and unable to finish, ABORTED, and drops N2, which never
//           gets a completion. The holds and the B responses are released and FLUSH must
//           read 0 in time. Checked: N1 completes ABORTED; after STOP is cleared for good, no
//           completion is written for N2 and its destination stays untouched.
class jice_test_flush_unstop extends jice_test_flush;

  localparam longint unsigned WAIT_MAX = 200_000;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Waits until Q_STATUS counts n jobs of queue q in flight; 0 after WAIT_MAX cycles.
  task wait_in_flight(int unsigned q, int unsigned n, output bit ok);
    logic            [31:0] v;
    longint unsigned        t0;
    t0 = env.ctl.cycle;
    ok = 1'b0;
    while (env.ctl.cycle - t0 < WAIT_MAX) begin
      env.regs.q_status(q, v);
      if (int'(v[QSTAT_INFLIGHT_LSB+:6]) == n) begin
        ok = 1'b1;
        break;
      end
      repeat (40) @(posedge env.ctl.clk);
    end
  endtask

  // Q_CTRL.FLUSH of queue q as read now.
  task flush_bit(int unsigned q, output bit f);
    logic [31:0] v;
    env.regs.rd(env.regs.qaddr(q, Q_CTRL), v);
    f = v[QCTRL_FLUSH_BIT];
  endtask

  // A long job for queue q, rung by the submitter; with hold set, a payload byte of it is
  // held back by the memory.
  task long_job(int unsigned q, bit hold, output jice_job j, output jice_axi_err_rule r);
    jice_job_spec    s;
    longint unsigned a;
    s = flush_spec(q);
    j = env.gen.build(s);
    r = null;
    if (hold) begin
      a = jice_env::seg_addr(j.src_segs, $urandom_range(s.pld.size() - 1, s.pld.size() / 4));
      r = env.axi.add_hold($sformatf("job %0d payload", j.id), a, a);
    end
    env.submit(j);
  endtask

  task allow_abort_all(jice_queue_seq qs);
    foreach (qs.inflight[k]) begin
      qs.inflight[k].abort_ok = 1'b1;
      foreach (qs.inflight[k].refs[r]) qs.inflight[k].refs[r].allow_abort();
    end
  endtask

  task hold_submitter(jice_queue_seq qs);
    qs.hold_submit = 1'b1;
    while (qs.submit_busy) @(posedge env.ctl.clk);
  endtask

  virtual task body();
    int unsigned qf;
    jice_queue_seq qs;
    jice_job a0;
    jice_job a1;
    jice_job n1;
    jice_job n2;
    jice_axi_err_rule h0;
    jice_axi_err_rule h1;
    jice_axi_err_rule hn;
    int unsigned b_rate0;
    bit ok;
    bit f;
    logic [31:0] v;
    longint unsigned t0;
    bit n2_wrote;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 4, 6, 4, 6);
    qf = 0;
    qs = env.q[qf];
    // Two long jobs dispatched, the first one held.
    long_job(qf, 1'b1, a0, h0);
    long_job(qf, 1'b0, a1, hn);
    wait_in_flight(qf, 2, ok);
    if (!ok) jice_tb_log::error("the two first jobs were not both dispatched");
    // No B response from now on: nothing of the queue completes.
    b_rate0 = env.axi.b_rate;
    env.axi.b_rate = 0;
    hold_submitter(qs);
    allow_abort_all(qs);
    env.regs.wr(env.regs.qaddr(qf, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b0));
    repeat ($urandom_range(100, 10)) @(posedge env.ctl.clk);
    env.regs.wr(env.regs.qaddr(qf, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b1));
    flush_bit(qf, f);
    if (!f) jice_tb_log::error("FLUSH reads 0 with two jobs in flight that cannot complete");
    // STOP cleared while the flush runs.
    env.regs.wr(env.regs.qaddr(qf, Q_CTRL), qs.qctrl(1'b1, 1'b0, 1'b0));
    flush_bit(qf, f);
    if (!f) jice_tb_log::error("clearing STOP cut the flush short (FLUSH reads 0)");
    long_job(qf, 1'b1, n1, h1);
    qs.hold_submit = 1'b0;
    wait_in_flight(qf, 3, ok);
    flush_bit(qf, f);
    if (!ok) jice_tb_log::error("STOP cleared: the new job was not dispatched");
    jice_tb_log::info($sformatf("STOP cleared: job %0d dispatched while FLUSH reads %0d", n1.id, f
                      ));
    // STOP again; N2 fetched but not dispatched; the second flush.
    hold_submitter(qs);
    allow_abort_all(qs);
    env.regs.wr(env.regs.qaddr(qf, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b0));
    long_job(qf, 1'b0, n2, hn);
    qs.hold_submit = 1'b0;
    while (qs.pending.size() > 0 || qs.submit_busy) @(posedge env.ctl.clk);
    hold_submitter(qs);
    t0 = env.ctl.cycle;
    forever begin
      env.regs.rd(env.regs.qaddr(qf, Q_DR_CONS), v);
      if (int'(v[15:0]) == qs.prod) break;
      if (env.ctl.cycle - t0 > WAIT_MAX) begin
        jice_tb_log::error("the stopped queue did not fetch the last descriptor");
        break;
      end
      repeat (40) @(posedge env.ctl.clk);
    end
    flush_bit(qf, f);
    jice_tb_log::info($sformatf("second flush written while FLUSH reads %0d", f));
    env.regs.wr(env.regs.qaddr(qf, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b1));
    repeat ($urandom_range(200, 20)) @(posedge env.ctl.clk);
    h0.holding = 1'b0;
    h1.holding = 1'b0;
    env.axi.b_rate = b_rate0;
    t0 = env.ctl.cycle;
    forever begin
      flush_bit(qf, f);
      if (!f) break;
      if (env.ctl.cycle - t0 > 500_000) begin
        jice_tb_log::error("FLUSH still set 500000 cycles after the holds were released");
        break;
      end
      repeat (40) @(posedge env.ctl.clk);
    end
    env.regs.rd_check(env.regs.qaddr(qf, Q_DR_CONS), 32'(qs.prod), 32'hFFFF,
                      "DR_CONS after the second flush");
    // The three dispatched jobs complete; N2 is left.
    t0 = env.ctl.cycle;
    while (!(qs.inflight.size() == 1 && qs.inflight[0] == n2)) begin
      if (env.ctl.cycle - t0 > WAIT_MAX) begin
        jice_tb_log::error("the dispatched jobs did not complete");
        break;
      end
      @(posedge env.ctl.clk);
    end
    if (!a0.completed || a0.cpl.status != ST_ABORTED) begin
      jice_tb_log::error($sformatf("%s: held at the first flush, not ABORTED", a0.describe()));
    end
    if (!n1.completed || n1.cpl.status != ST_ABORTED) begin
      jice_tb_log::error($sformatf(
                         "%s: in flight and held at the second flush (STOP set), but %s",
                         n1.describe(),
                         n1.completed ? $sformatf(
                             "completed with %s", status_e'(n1.cpl.status)
                         ) : "no completion"
                         ));
    end
    // N2 was dropped by the second flush: no completion, even once STOP is cleared.
    qs.quiesce();
    void'(qs.inflight.pop_front());
    env.sb.disallow(n2);
    env.axi.drop_attr(n2.id);
    qs.cr_seq_next -= 1;
    qs.cons_seen = qs.prod;
    qs.enable(1'b1);
    qs.resume();
    repeat (20_000) @(posedge env.ctl.clk);
    if ((env.mem.read_byte(qs.cr_addr(qs.cr_idx) + 11) >> 7) == 8'(qs.cr_phase)) begin
      jice_tb_log::error(
          $sformatf(
          "%s: dropped by the second flush, completed once STOP was cleared", n2.describe()));
    end
    n2_wrote = 1'b0;
    foreach (n2.refs[0].dst[a]) if (env.mem.read_byte(a) != n2.refs[0].dst[a].old) n2_wrote = 1'b1;
    if (n2_wrote) begin
      jice_tb_log::error(
          $sformatf(
          "%s: dropped by the second flush, but its destination was written", n2.describe()));
    end
    qs.release_job(n2);
  endtask

endclass : jice_test_flush_unstop
