// jice_test_irq: interrupt coalescing by count and by timer, RW1C and enable masks
//                ("Registers", interrupt coalescing; irq_o the OR of IRQ_STATUS AND
//                IRQ_ENABLE).
// Function: the bench's interrupt handler is off; the test reads and clears IRQ_STATUS
//           itself and watches irq_o. Jobs run one at a time so that each completion's time
//           is known (the cycle its record lands in memory).
//           - count: with Q_COAL_CNT = N and no timer, IRQ_STATUS[q] is set exactly when the
//             N-th completion of a descriptor with the IRQ bit has been written (completions
//             without the bit do not count), stays set over later completions until written 1,
//             and the count starts again; Q_COAL_CNT = 0 acts as 1; lowering the count below
//             the pending number fires at the next such completion;
//           - timer: with Q_COAL_TIMER = T and a count not reached, the interrupt rises T
//             cycles after the first pending completion (within the B-response delay and the
//             register stages), the timer counting from the first completion, not the last;
//             with both, the count fires first and stops the timer; with no timer a pending
//             count below the threshold never fires;
//           - masks: two queues' bits set; irq_o follows IRQ_ENABLE and each W1C clear;
//           - after the look-aside jobs, the PN event FIFO, IRQ_STATUS[16] and the inline
//             statistics read as with the inline port idle (jice_reg_seq).
class jice_test_irq extends jice_test_base;

  longint unsigned rises[$];  // cycles of irq_o rising edges

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task watch_irq();
    logic prev;
    prev = 1'b0;
    forever begin
      @(posedge env.ctl.clk);
      if (env.ctl.irq === 1'b1 && prev !== 1'b1) rises.push_back(env.ctl.cycle);
      prev = env.ctl.irq;
    end
  endtask

  // One job on queue q with the descriptor IRQ bit irq; returns the cycle its completion
  // record appeared in memory, after the bench has checked it.
  task one_job(int unsigned q, bit irq, output longint unsigned t_cpl);
    jice_job_spec    s;
    jice_job         j;
    jice_queue_seq   qs;
    longint unsigned a;
    byte unsigned    old;
    longint unsigned t0;
    qs = env.q[q];
    s = env.gen.rand_spec(q);
    s.irq = irq;
    s.aad = jice_job_gen::rand_bytes($urandom_range(40, 0));
    if (s.dir == DIR_DEC) env.gen.make_dec(s, jice_job_gen::rand_bytes($urandom_range(60, 0)));
    else s.pld = jice_job_gen::rand_bytes($urandom_range(60, 0));
    s.label = irq ? "with IRQ bit" : "without IRQ bit";
    a = qs.cr_addr(qs.cr_seq_next) + 11;
    old = env.mem.read_byte(a);
    j = env.build_submit(s);
    t0 = env.ctl.cycle;
    while (env.mem.read_byte(
        a
    ) == old) begin
      @(posedge env.ctl.clk);
      if (env.ctl.cycle - t0 > 100_000) begin
        jice_tb_log::error($sformatf("%s: no completion after 100000 cycles", j.describe()));
        break;
      end
    end
    t_cpl = env.ctl.cycle;
    while (!j.completed) @(posedge env.ctl.clk);
    // The B response and the coalescing event follow the record.
    repeat (env.cfg.b_lat + 40) @(posedge env.ctl.clk);
  endtask

  task expect_status(logic [31:0] exp, logic [31:0] mask, string what);
    env.regs.rd_check(REG_IRQ_STATUS, exp, mask, {"IRQ_STATUS ", what});
  endtask

  task expect_pin(bit exp, string what);
    repeat (8) @(posedge env.ctl.clk);
    if (env.ctl.irq !== exp) begin
      jice_tb_log::error($sformatf("irq_o %b %s, expected %b", env.ctl.irq, what, exp));
    end
  endtask

  // Count coalescing on queue q with threshold n (0 acts as 1): the flagged-completion
  // pattern of flags, the bit checked after every job.
  task count_case(int unsigned q, int unsigned n, bit flags[$]);
    int unsigned            th;
    int unsigned            pend;
    bit                     set;
    longint unsigned        t;
    logic            [31:0] b;
    b  = 32'h1 << (IRQ_CPL_LSB + q);
    th = (n == 0) ? 1 : n;
    env.regs.set_coalescing(q, n, 0);
    env.regs.wr(REG_IRQ_STATUS, b);
    pend = 0;
    set  = 1'b0;
    foreach (flags[k]) begin
      one_job(q, flags[k], t);
      if (flags[k]) begin
        pend++;
        if (pend >= th) begin
          pend = 0;
          set  = 1'b1;
        end
      end
      expect_status(set ? b : 32'h0, b, $sformatf(
                    "queue %0d, count %0d, after completion %0d", q, n, k));
      expect_pin(set, $sformatf("queue %0d, count %0d, after completion %0d", q, n, k));
      // Cleared after being seen once in a while, so that later events can set it again.
      if (set && $urandom_range(1, 0) == 1) begin
        env.regs.wr(REG_IRQ_STATUS, b);
        set = 1'b0;
        expect_status(32'h0, b, "after the clear");
        expect_pin(1'b0, "after the clear");
      end
    end
    env.regs.wr(REG_IRQ_STATUS, b);
    // Leave no completion pending: the remaining count is cleared with a threshold of 1.
    if (pend > 0) begin
      env.regs.set_coalescing(q, 1, 0);
      one_job(q, 1'b1, t);
      env.regs.wr(REG_IRQ_STATUS, b);
    end
  endtask

  // Lowering the threshold below the pending count fires at the next flagged completion.
  task lower_case(int unsigned q);
    longint unsigned        t;
    logic            [31:0] b;
    b = 32'h1 << (IRQ_CPL_LSB + q);
    env.regs.set_coalescing(q, 5, 0);
    env.regs.wr(REG_IRQ_STATUS, b);
    for (int k = 0; k < 3; k++) one_job(q, 1'b1, t);
    expect_status(32'h0, b, "with 3 of 5 completions pending");
    env.regs.set_coalescing(q, 2, 0);
    expect_status(32'h0, b, "after lowering the count to 2, before the next completion");
    one_job(q, 1'b1, t);
    expect_status(b, b, "at the completion after lowering the count");
    env.regs.wr(REG_IRQ_STATUS, b);
  endtask

  // Timer on queue q: count 8 (not reached), timer tm.
  task timer_case(int unsigned q, int unsigned tm);
    longint unsigned        t1;
    longint unsigned        t2;
    longint unsigned        r;
    int unsigned            n0;
    logic            [31:0] b;
    b = 32'h1 << (IRQ_CPL_LSB + q);
    env.regs.set_coalescing(q, 8, tm);
    env.regs.wr(REG_IRQ_STATUS, b);
    expect_pin(1'b0, "before the timer case");
    n0 = rises.size();
    one_job(q, 1'b1, t1);
    // A second completion within the period: the timer counts from the first.
    if (tm > 600) one_job(q, 1'b1, t2);
    while (rises.size() == n0 && env.ctl.cycle < t1 + 64'(tm) + 2000) @(posedge env.ctl.clk);
    if (rises.size() == n0) begin
      jice_tb_log::error($sformatf(
                         "queue %0d: timer %0d, no interrupt %0d cycles after the completion",
                         q,
                         tm,
                         env.ctl.cycle - t1
                         ));
    end else begin
      r = rises[n0];
      if (r < t1 + 64'(tm) || r > t1 + 64'(tm) + 64'(env.cfg.b_lat) + 40) begin
        jice_tb_log::error(
            $sformatf(
            "queue %0d: timer %0d, interrupt %0d cycles after the first completion", q, tm, r - t1
            ));
      end else begin
        jice_tb_log::info(
            $sformatf(
            "queue %0d: timer %0d, interrupt %0d cycles after the first completion", q, tm, r - t1
            ));
      end
    end
    expect_status(b, b, "after the timer");
    env.regs.wr(REG_IRQ_STATUS, b);
    expect_pin(1'b0, "after clearing the timer interrupt");
    // Timer stopped: nothing more without a new completion.
    repeat (tm + 200) @(posedge env.ctl.clk);
    expect_status(32'h0, b, "one timer period after the clear");
  endtask

  // Count before timer: count 2, timer long; the second completion fires and stops the timer.
  task count_beats_timer(int unsigned q);
    longint unsigned        t;
    int unsigned            n0;
    logic            [31:0] b;
    b = 32'h1 << (IRQ_CPL_LSB + q);
    env.regs.set_coalescing(q, 2, 4000);
    env.regs.wr(REG_IRQ_STATUS, b);
    n0 = rises.size();
    one_job(q, 1'b1, t);
    one_job(q, 1'b1, t);
    expect_status(b, b, "after 2 completions with count 2 and timer 4000");
    if (rises.size() == n0) jice_tb_log::error("count 2 reached, irq_o did not rise");
    env.regs.wr(REG_IRQ_STATUS, b);
    repeat (4400) @(posedge env.ctl.clk);
    expect_status(32'h0, b, "timer 4000 after the count fired (timer stopped)");
    // No timer: a count below the threshold never fires.
    env.regs.set_coalescing(q, 4, 0);
    one_job(q, 1'b1, t);
    repeat (3000) @(posedge env.ctl.clk);
    expect_status(32'h0, b, "1 of 4 completions pending and no timer, 3000 cycles later");
    env.regs.set_coalescing(q, 1, 0);
    one_job(q, 1'b1, t);
    env.regs.wr(REG_IRQ_STATUS, b);
  endtask

  // Two queues' bits; irq_o follows the enable mask.
  task mask_case(int unsigned qa, int unsigned qb);
    longint unsigned        t;
    logic            [31:0] ba;
    logic            [31:0] bb;
    ba = 32'h1 << (IRQ_CPL_LSB + qa);
    bb = 32'h1 << (IRQ_CPL_LSB + qb);
    env.regs.wr(REG_IRQ_ENABLE, 32'h0);
    env.regs.set_coalescing(qa, 1, 0);
    env.regs.set_coalescing(qb, 1, 0);
    one_job(qa, 1'b1, t);
    one_job(qb, 1'b1, t);
    expect_status(ba | bb, ba | bb, "with both queues' completions");
    expect_pin(1'b0, "with IRQ_ENABLE 0");
    env.regs.wr(REG_IRQ_ENABLE, ba);
    expect_pin(1'b1, "with one queue's bit enabled");
    env.regs.wr(REG_IRQ_STATUS, ba);
    expect_pin(1'b0, "with the enabled bit cleared and the other still set");
    expect_status(bb, ba | bb, "after clearing one queue's bit");
    env.regs.wr(REG_IRQ_ENABLE, ba | bb);
    expect_pin(1'b1, "with the other queue's bit enabled");
    env.regs.wr(REG_IRQ_STATUS, bb);
    expect_pin(1'b0, "with both bits cleared");
  endtask

  virtual task body();
    int unsigned q;
    int unsigned q2;
    env.phase_name = "irq: set-up";
    env.irq.active = 1'b0;
    env.install_random((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.setup_queues();
    foreach (env.q[k]) env.regs.set_coalescing(k, 1, 0);
    env.regs.wr(REG_IRQ_STATUS, env.irq.all_sources());
    env.regs.wr(REG_IRQ_ENABLE, env.irq.all_sources());
    fork
      watch_irq();
    join_none
    q = $urandom_range(cfg.num_queues - 1, 0);
    q2 = (q + 1) % cfg.num_queues;
    env.phase_name = "irq: coalescing by count";
    count_case(q, 3, {1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b0, 1'b1});
    count_case(q2, 0, {1'b1, 1'b0, 1'b1, 1'b1});
    count_case(q, 1, {1'b0, 1'b1, 1'b1});
    env.phase_name = "irq: lowering the count";
    lower_case(q2);
    env.phase_name = "irq: coalescing by timer";
    timer_case(q, 300);
    timer_case(q2, 1500);
    env.phase_name = "irq: count and timer";
    count_beats_timer(q);
    env.phase_name = "irq: enable masks";
    mask_case(q, q2);
    // Queues back to the bench's default before the final checks.
    foreach (env.q[k]) begin
      env.q[k].coal_cnt   = 1;
      env.q[k].coal_timer = 0;
      env.regs.set_coalescing(k, 1, 0);
    end
    env.regs.wr(REG_IRQ_ENABLE, 32'h0);
    // Look-aside traffic and key commands leave the inline registers as after reset.
    env.phase_name = "irq: inline registers after look-aside traffic";
    env.regs.inline_idle_check("after look-aside jobs, inline port idle");
  endtask

endclass : jice_test_irq
