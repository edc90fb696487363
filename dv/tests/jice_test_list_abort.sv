// jice_test_list_abort: an SG-list read ended by an abort (queue stop and flush), then a
//                       good job in the same job slot ("Read DMA", "A stop belongs to its
//                       job"; "Queue scheduler", stop, flush and job table).
// Function: for the AAD list and the source list (gather lists) and the destination list
//           (scatter list), twice each: a victim on queue A whose list's first burst is held
//           at the memory from its AR on; once that burst is issued, JOB_SLOTS - 1 jobs
//           failing at dispatch (CTX_INVALID) on queue B, so that the next job dispatched
//           takes the victim's slot (the scheduler's slot FIFO, checked at the read DMA's job
//           port); then STOP and FLUSH of queue A with the burst still held. The victim must
//           complete ABORTED, phase NONE (it cannot have finished: its list was never
//           answered); FLUSH reads 0 afterwards. With a gather list the victim completes
//           while the burst is held; STOP is then cleared, the reuse job is rung on queue A,
//           and once it has reached the read DMA the burst is released: no read of the reuse
//           job may come before the held burst's last R beat (the intake wait after a stop).
//           With the scatter list the write DMA waits for the list's last segment, which
//           follows the held beats, so the burst is released after a while and the victim
//           completes then; the reuse job follows. The reuse job must match the model
//           bit-exact; after the victim's completion no AXI access may touch its buffers.
//           Nothing else runs. Fails unless every reuse job took its victim's slot and the
//           intake wait was seen for both gather lists.
class jice_test_list_abort extends jice_test_list_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task one_group(int unsigned qa, int unsigned qb, int unsigned l);
    jice_queue_seq    qs;
    jice_job          v;
    jice_job          r;
    int unsigned      n;
    longint unsigned  la;
    longint unsigned  t0;
    jice_axi_err_rule hold;
    jice_axi_err_rule rw     [$];
    bit               ok;
    bit               waited;
    qs = env.q[qa];
    v = env.gen.build(victim_spec(qa, l));
    la = list_addr(v, l, n);
    hold = env.axi.add_hold($sformatf("job %0d %s first burst", v.id, list_name(l)), la, la + 127);
    env.submit(v);
    n_sub++;
    t0 = env.ctl.cycle;
    while (hold.hits == 0 && env.ctl.cycle - t0 < 100_000) @(posedge env.ctl.clk);
    if (hold.hits == 0) jice_tb_log::error($sformatf("%s: its list was never read", v.describe()));
    // The victim is in flight with its list burst outstanding; the fillers follow it.
    for (int unsigned k = 0; k + 1 < cfg.job_slots; k++) void'(sub(filler_spec(qb)));
    repeat ($urandom_range(200, 20)) @(posedge env.ctl.clk);
    qs.hold_submit = 1'b1;
    while (qs.submit_busy) @(posedge env.ctl.clk);
    foreach (qs.inflight[k]) begin
      qs.inflight[k].abort_ok = 1'b1;
      foreach (qs.inflight[k].refs[i]) qs.inflight[k].refs[i].allow_abort();
    end
    env.regs.wr(env.regs.qaddr(qa, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b0));
    repeat ($urandom_range(60, 5)) @(posedge env.ctl.clk);
    env.regs.wr(env.regs.qaddr(qa, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b1));
    waited = 1'b0;
    if (l == L_DST) begin
      // The write DMA needs the list's end, which comes after the held beats.
      repeat ($urandom_range(600, 200)) @(posedge env.ctl.clk);
      if (v.completed) begin
        jice_tb_log::error($sformatf(
                           "%s: completed with its destination list unanswered", v.describe()));
      end
      hold.holding = 1'b0;
      wait_done(v, 200_000, ok);
      if (!ok) jice_tb_log::error($sformatf("%s: no completion after the flush", v.describe()));
      watch_after(v);
      env.regs.wait_flush_done(qa, 300_000);
      env.wait_all();
      qs.enable(1'b1);
      qs.resume();
      r = env.gen.build(reuse_spec(qa));
      env.submit(r);
      n_sub++;
    end else begin
      wait_done(v, 50_000, ok);
      if (!ok) begin
        jice_tb_log::error(
            $sformatf(
            "%s: no completion after the flush with its %s held", v.describe(), list_name(l)));
        hold.holding = 1'b0;
        wait_done(v, 200_000, ok);
      end
      watch_after(v);
      env.regs.wait_flush_done(qa, 300_000);
      // The fillers on queue B complete behind the victim; then the reuse job.
      while (env.q[qb].outstanding() > 0) @(posedge env.ctl.clk);
      qs.enable(1'b1);
      qs.resume();
      r = env.gen.build(reuse_spec(qa));
      env.watch(r, rw, 1'b0);  // reads only
      env.submit(r);
      n_sub++;
      release_after_reuse(hold, r, 20_000, waited);
    end
    env.wait_all();
    if (!v.completed || v.cpl.status != ST_ABORTED || v.cpl.err_phase != PH_NONE) begin
      jice_tb_log::error($sformatf(
                         "%s: list held at the flush, but %s",
                         v.describe(),
                         v.completed ? $sformatf(
                             "completed with %s phase %s",
                             status_e'(v.cpl.status),
                             phase_e'(v.cpl.err_phase)
                         ) : "no completion"
                         ));
    end
    check_reuse(v, r);
    if (waited) check_intake_wait(hold, r, rw, l);
    env.cov.sample_list(int'(l), 2, -1, waited ? 2 : -1);
    jice_tb_log::info($sformatf(
                      "%s, %s held at the flush: %s; reuse %s; %s",
                      v.describe(),
                      list_name(
                          l
                      ),
                      status_e'(v.cpl.status),
                      status_e'(r.cpl.status),
                      waited ? "intake wait seen" : "no intake wait"
                      ));
    env.axi.remove_rule(hold);
    remove_rules(rw);
    check_watches();
  endtask

  virtual task body();
    int unsigned qa;
    int unsigned qb;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 5, 6, 5, 6);
    find_invalid_ctx();
    jice_probe::rd_on = 1'b1;
    for (int unsigned k = 0; k < 2; k++) begin
      qa = (k == 0) ? 0 : cfg.num_queues - 1;
      qb = (k == 0) ? cfg.num_queues - 1 : 0;
      for (int unsigned l = L_AAD; l <= L_DST; l++) begin
        env.phase_name = $sformatf("list abort: %s on queue %0d", list_name(l), qa);
        one_group(qa, qb, l);
      end
    end
    env.phase_name = "list abort: random jobs after the aborts";
    for (int unsigned k = 0; k < 30; k++) void'(sub(env.gen.rand_spec()));
    env.wait_all();
    jice_probe::rd_on = 1'b0;
    expect_checked(n_sub);
    if (n_reuse != 6) jice_tb_log::error($sformatf("%0d of 6 reuse jobs took the slot", n_reuse));
    if (n_wait_list[L_AAD] == 0 || n_wait_list[L_SRC] == 0) begin
      jice_tb_log::error("the intake wait after an abort was not seen for both gather lists");
    end
    jice_tb_log::info($sformatf(
                      "6 list reads aborted, %0d slots reused, intake wait %0d/%0d (AAD/source)",
                      n_reuse,
                      n_wait_list[L_AAD],
                      n_wait_list[L_SRC]
                      ));
  endtask

endclass : jice_test_list_abort
