// jice_test_flush: stop and flush one queue while the other queues keep running.
// Function: the flushed queue holds long jobs (4..8 KiB, slower memory); the memory holds
//           back the read burst of one payload byte of the queue's first job until FLUSH is
//           written, so the job is in flight at the flush at every seed. STOP, then FLUSH:
//           FLUSH reads 1 until done, the flush interrupt follows, DR_CONS equals DR_PROD,
//           every job in flight completes in order either clean or ABORTED (phase NONE, any
//           bytes up to its total), the held job ABORTED, every job never dispatched has no
//           completion and an untouched destination, CR_PROD counts exactly the completions.
//           Random jobs run on the other queues throughout and are checked as usual; with the
//           queue still stopped after the flush they must complete more jobs. Then the queue
//           runs new jobs correctly. Done twice, on two queues. No AXI burst may fall outside
//           every ring and job buffer the bench has registered (a job's buffers are
//           registered from its doorbell to its completion; those of a job never dispatched
//           to the end of the flush).
class jice_test_flush extends jice_test_base;

  bit gen_stop;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Random jobs on every queue but qf until gen_stop.
  task background(int unsigned qf);
    int unsigned others[$];
    for (int unsigned k = 0; k < cfg.num_queues; k++) if (k != qf) others.push_back(k);
    while (!gen_stop) begin
      if (env.outstanding() < 40) begin
        void'(env.build_submit(env.gen.rand_spec(others[$urandom_range(others.size()-1, 0)])));
      end else begin
        repeat (16) @(posedge env.ctl.clk);
      end
    end
  endtask

  // A long job (4..8 KiB of payload) for the queue to flush.
  virtual function jice_job_spec flush_spec(int unsigned qf);
    jice_job_spec s;
    s = env.gen.rand_spec(qf);
    s.aad = jice_job_gen::rand_bytes($urandom_range(64, 0));
    if (s.dir == DIR_DEC)
      env.gen.make_dec(s, jice_job_gen::rand_bytes(4096 + $urandom_range(4096, 0)));
    else s.pld = jice_job_gen::rand_bytes(4096 + $urandom_range(4096, 0));
    s.label = "flushed queue";
    return s;
  endfunction

  task flush_one(int unsigned qf);
    jice_queue_seq           qs;
    jice_job_spec            s;
    jice_job                 j;
    logic             [31:0] v;
    longint unsigned         t0;
    longint unsigned         flushes;
    longint unsigned         aborted0;
    int unsigned             p;
    int unsigned             dropped;
    longint unsigned         a;
    jice_axi_err_rule        hold;
    jice_job                 held;
    longint unsigned         checked0;
    qs = env.q[qf];
    flushes = env.irq.n_flush;
    aborted0 = env.sb.n_status.exists(int'(ST_ABORTED)) ? env.sb.n_status[int'(ST_ABORTED)] : 0;
    // Long jobs on the queue to flush; the read of one payload byte of the first one is held
    // back by the memory until the flush has been written.
    hold = null;
    for (int unsigned k = 0; k < 12; k++) begin
      s = flush_spec(qf);
      j = env.build_submit(s);
      if (k == 0) begin
        held = j;
        a = jice_env::seg_addr(j.src_segs, $urandom_range(s.pld.size() - 1, s.pld.size() / 4));
        hold = env.axi.add_hold($sformatf("job %0d payload, held until the flush", j.id), a, a);
      end
    end
    stop_flush(qf, hold, "payload");
    // Stopped, flushed: DR_CONS equals DR_PROD.
    env.regs.q_status(qf, v);
    if (v[QSTAT_FLUSHING_BIT])
      jice_tb_log::error($sformatf("queue %0d: FLUSHING after the flush", qf));
    env.regs.rd_check(env.regs.qaddr(qf, Q_DR_CONS), 32'(qs.prod), 32'hFFFF, $sformatf(
                      "queue %0d DR_CONS after the flush", qf));
    // Completions written: up to CR_PROD; the poller takes them.
    flush_records(qf, p);
    env.axi.remove_rule(hold);
    if (qs.cr_idx != p) begin
      jice_tb_log::error(
          $sformatf("queue %0d: %0d completions after the flush, CR_PROD %0d", qf, qs.cr_idx, p));
    end
    // Jobs never dispatched: no completion, destination untouched.
    dropped = flush_drop(qf, "destination");
    repeat (200) @(posedge env.ctl.clk);
    if (env.irq.n_flush == flushes)
      jice_tb_log::error($sformatf("queue %0d: no flush interrupt", qf));
    if ((env.sb.n_status.exists(
            int'(ST_ABORTED)
        ) ? env.sb.n_status[int'(ST_ABORTED)] : 0) == aborted0) begin
      jice_tb_log::error($sformatf("queue %0d: the flush aborted no job (test precondition)", qf));
    end
    expect_held_aborted(held);
    jice_tb_log::info($sformatf("queue %0d flushed: %0d jobs never dispatched", qf, dropped));
    // The other queues keep completing jobs while this one is stopped and flushed.
    checked0 = env.sb.n_checked;
    t0 = env.ctl.cycle;
    while (env.sb.n_checked < checked0 + 8) begin
      if (env.ctl.cycle - t0 > 200_000) begin
        jice_tb_log::error($sformatf(
                           "queue %0d stopped: the other queues completed %0d jobs in 200k cycles",
                           qf,
                           env.sb.n_checked - checked0
                           ));
        break;
      end
      repeat (16) @(posedge env.ctl.clk);
    end
    qs.enable(1'b1);
    qs.resume();
    // New jobs on the flushed queue.
    for (int unsigned k = 0; k < 6; k++) void'(env.build_submit(env.gen.rand_spec(qf)));
  endtask

  // Slower memory; twice, on the first and on the last queue: that queue flushed while random
  // jobs run on the others.
  task flush_rounds();
    int unsigned qf;
    env.axi.rd_lat = cfg.rd_lat + 30;
    for (int unsigned r = 0; r < 2; r++) begin
      qf = (r == 0) ? 0 : cfg.num_queues - 1;
      gen_stop = 1'b0;
      fork
        background(qf);
      join_none
      flush_one(qf);
      gen_stop = 1'b1;
      env.wait_all();
    end
  endtask

  virtual task body();
    longint unsigned stray0;
    stray0 = env.axi.n_attr_unknown;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 5, 6, 5, 6);
    flush_rounds();
    env.check_no_stray(stray0);
  endtask

endclass : jice_test_flush
