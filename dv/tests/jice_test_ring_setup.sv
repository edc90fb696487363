// jice_test_ring_setup: rings moved and resized by the ring setup of the specification
//                       ("Registers", per-queue registers; "Formats", completion record).
// Function: queue 0 runs jobs on its first rings, is set up again as the procedure and the
//           shipped driver do it (ENABLE cleared, IDLE, ring registers written, DR_CONS and
//           CR_PROD read, a written completion ring prepared with PHASE 1 below CR_PROD,
//           DR_PROD := DR_CONS, CR_CONS := CR_PROD, ENABLE) and runs more jobs. Cases: A
//           descriptor ring shrunk below DR_CONS; B completion ring shrunk below CR_PROD; C
//           both moved after an odd number of completion ring laps; D both grown in place,
//           the new completion ring then wrapping; E both moved and resized together; F both
//           written again with the base and size they hold, the completion ring on its second
//           lap; G descriptor ring shrunk in place while it holds prefetched descriptors (the
//           queue stopped, then disabled, with jobs posted and fetched, not dispatched). The
//           last queue runs random jobs throughout. A model of the ring rules (a written
//           descriptor ring is fetched from DR_CONS mod 2^DR_SIZE, a written completion ring
//           written from CR_PROD mod 2^CR_SIZE with PHASE 1, PHASE flipping on each wrap)
//           predicts every descriptor read and completion write of every queue, compared
//           with the memory agent's AR and write burst log; no burst may fall outside every
//           ring and job buffer, nor touch a buffer of a dropped job; after the ring setup
//           Q_DR_CONS and Q_CR_PROD read exactly their values before it modulo the new sizes
//           (unchanged for a ring not written); Q_JOBS counts exactly the completions (a
//           ring setup adds none); the scoreboard checks every job. Guard space that is never
//           allocated follows each ring of queue 0, so that an access past a ring's end is
//           seen as one. A core reset separates the cases; +CASES=<letters> runs some of them
//           (default ABCDEFG).
class jice_test_ring_setup extends jice_test_base;

  localparam int unsigned DR_GUARD = 64 * 65536;  // every 16-bit index past the ring base
  localparam int unsigned CR_GUARD = 16 * 65536;

  // Model of the ring rules, per queue: the rings, the next descriptor entry (DR_PROD, and
  // DR_CONS once fetched), the next completion entry (CR_PROD once written) and its PHASE,
  // and the predicted descriptor reads and completion records in order.
  longint unsigned m_dr_base [8];
  int unsigned     m_dr_log2 [8];
  int unsigned     m_dr_idx  [8];
  longint unsigned m_cr_base [8];
  int unsigned     m_cr_log2 [8];
  int unsigned     m_cr_idx  [8];
  bit              m_cr_phase[8];
  longint unsigned exp_dr    [8]                                                            [$];
  longint unsigned exp_cr    [8]                                                            [$];
  bit              exp_ph    [8]                                                            [$];
  int unsigned     n_cpl     [8];  // jobs of the case per queue (Q_JOBS)
  // Ring windows of the case (ring and guard), newest last.
  longint unsigned win_lo    [$];
  longint unsigned win_hi    [$];
  int unsigned     win_q     [$];
  bit              win_cpl   [$];
  int unsigned     win_log2  [$];
  jice_job         jobs      [$];
  jice_job         dropped   [$];  // posted, fetched and dropped by the ring setup (case G)
  int unsigned     bg_q;
  bit              gen_stop;
  bit              bg_busy;
  // Queue 0's ring setup: cycles after it before the next job, jobs in flight at it.
  int unsigned     settle;
  int unsigned     n_flying;

  function new(string n, jice_env e);
    super.new(n, e);
    settle   = 200;
    n_flying = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Ring model
  // ---------------------------------------------------------------------------------------
  function void add_win(int unsigned q, bit cpl, longint unsigned lo, longint unsigned hi,
                        int unsigned log2);
    win_lo.push_back(lo);
    win_hi.push_back(hi);
    win_q.push_back(q);
    win_cpl.push_back(cpl);
    win_log2.push_back(log2);
  endfunction

  // The rings of a queue as set up at the start of a case: indices 0, first lap. hi: end of
  // each ring's window.
  function void model_start(int unsigned q, longint unsigned dr_base, int unsigned dr_log2,
                            longint unsigned dr_hi, longint unsigned cr_base, int unsigned cr_log2,
                            longint unsigned cr_hi);
    m_dr_base[q]  = dr_base;
    m_dr_log2[q]  = dr_log2;
    m_dr_idx[q]   = 0;
    m_cr_base[q]  = cr_base;
    m_cr_log2[q]  = cr_log2;
    m_cr_idx[q]   = 0;
    m_cr_phase[q] = 1'b1;
    exp_dr[q]     = {};
    exp_cr[q]     = {};
    exp_ph[q]     = {};
    n_cpl[q]      = 0;
    add_win(q, 1'b0, m_dr_base[q], dr_hi, m_dr_log2[q]);
    add_win(q, 1'b1, m_cr_base[q], cr_hi, m_cr_log2[q]);
  endfunction

  // The ring setup: a changed descriptor ring is fetched from DR_CONS modulo its size; a
  // changed completion ring is written from CR_PROD modulo its size, first lap (PHASE 1).
  function void model_setup(int unsigned q, bit new_dr, longint unsigned dr_base,
                            int unsigned dr_log2, longint unsigned dr_hi, bit new_cr,
                            longint unsigned cr_base, int unsigned cr_log2, longint unsigned cr_hi);
    if (new_dr) begin
      m_dr_base[q] = dr_base;
      m_dr_log2[q] = dr_log2;
      m_dr_idx[q]  = m_dr_idx[q] % (1 << dr_log2);
      add_win(q, 1'b0, dr_base, dr_hi, dr_log2);
    end
    if (new_cr) begin
      m_cr_base[q]  = cr_base;
      m_cr_log2[q]  = cr_log2;
      m_cr_idx[q]   = m_cr_idx[q] % (1 << cr_log2);
      m_cr_phase[q] = 1'b1;
      add_win(q, 1'b1, cr_base, cr_hi, cr_log2);
    end
  endfunction

  // One job posted on queue q: its descriptor at the next entry, its record at the next
  // completion entry with the current PHASE, which flips when the index wraps.
  function void model_post(int unsigned q);
    exp_dr[q].push_back(m_dr_base[q] + 64'(64 * m_dr_idx[q]));
    m_dr_idx[q] = (m_dr_idx[q] + 1) % (1 << m_dr_log2[q]);
    exp_cr[q].push_back(m_cr_base[q] + 64'(16 * m_cr_idx[q]));
    exp_ph[q].push_back(m_cr_phase[q]);
    m_cr_idx[q] = (m_cr_idx[q] + 1) % (1 << m_cr_log2[q]);
    if (m_cr_idx[q] == 0) m_cr_phase[q] = ~m_cr_phase[q];
    n_cpl[q]++;
  endfunction

  // Ring memory of n bytes in region r with guard bytes behind it that nothing is allocated
  // in; hi: the end of the guard.
  function longint unsigned place_ring(int unsigned n, int unsigned al, int unsigned guard, int r,
                                       output longint unsigned hi);
    longint unsigned a;
    longint unsigned g;
    a  = env.alloc.get(n, al, 0, r);
    g  = env.alloc.get(guard, 64, 0, r);
    hi = g + 64'(guard) - 1;
    if (g < a) jice_tb_log::error($sformatf("ring guard at %h below its ring at %h", g, a));
    return a;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------------------
  // A job posted and fetched that the ring setup drops: its descriptor read, no completion.
  function void model_fetch_only(int unsigned q);
    exp_dr[q].push_back(m_dr_base[q] + 64'(64 * m_dr_idx[q]));
    m_dr_idx[q] = (m_dr_idx[q] + 1) % (1 << m_dr_log2[q]);
  endfunction

  // A short random job on queue q; fetch_only: one that is fetched and then dropped by the
  // ring setup.
  virtual task post(int unsigned q, string label, bit fetch_only = 1'b0);
    jice_job j;
    j = env.build_submit(env.gen.short_spec(q, 40, 200, label));
    if (fetch_only) begin
      dropped.push_back(j);
      model_fetch_only(q);
    end else begin
      jobs.push_back(j);
      model_post(q);
    end
  endtask

  // Random jobs on the last queue until gen_stop, at most six outstanding.
  task background();
    bg_busy = 1'b1;
    while (!gen_stop) begin
      if (env.q[bg_q].outstanding() < 6) post(bg_q, "other queue");
      repeat ($urandom_range(120, 10)) @(posedge env.ctl.clk);
    end
    bg_busy = 1'b0;
  endtask

  // Waits until queue q has no job outstanding; error when no completion of it is seen for
  // 20,000 cycles.
  virtual task wait_queue(int unsigned q, string what, output bit ok);
    longint unsigned t_last;
    longint unsigned n_last;
    t_last = env.ctl.cycle;
    n_last = env.q[q].n_completed;
    ok     = 1'b1;
    while (env.q[q].outstanding() > 0) begin
      if (env.q[q].n_completed != n_last) begin
        n_last = env.q[q].n_completed;
        t_last = env.ctl.cycle;
      end
      if (env.ctl.cycle - t_last > 20_000) begin
        jice_tb_log::error($sformatf(
                           {
                             "%s: %0d jobs of queue %0d not completed: no record at completion ",
                             "entry %0d (%h) with PHASE %0d for 20000 cycles"
                           },
                           what,
                           env.q[q].outstanding(),
                           q,
                           env.q[q].cr_idx,
                           env.q[q].cr_addr(
                               env.q[q].cr_idx
                           ),
                           env.q[q].cr_phase
                           ));
        ok = 1'b0;
        return;
      end
      repeat (16) @(posedge env.ctl.clk);
    end
    // The last record's B response, then CR_PROD and Q_JOBS.
    while (env.q[q].cpl_b_pending() > 0) @(posedge env.ctl.clk);
    repeat (100) @(posedge env.ctl.clk);
  endtask

  task check_jobs_reg(int unsigned q, string what);
    env.regs.rd_check(env.regs.qaddr(q, Q_JOBS), 32'(n_cpl[q]), '1, $sformatf(
                      "%s: queue %0d Q_JOBS", what, q));
  endtask

  // ---------------------------------------------------------------------------------------
  // Burst checks
  // ---------------------------------------------------------------------------------------
  // The newest ring window of the kind that overlaps lo..hi, -1 none.
  function int find_win(longint unsigned lo, longint unsigned hi, bit cpl);
    for (int k = int'(win_lo.size()) - 1; k >= 0; k--) begin
      if (win_cpl[k] == cpl && lo <= win_hi[k] && hi >= win_lo[k]) return k;
    end
    return -1;
  endfunction

  // The job whose buffers (data, IV, SG lists) overlap lo..hi, null none.
  function jice_job job_at(jice_job js[$], longint unsigned lo, longint unsigned hi);
    foreach (js[j]) begin
      foreach (js[j].alloc_lo[k]) begin
        if (lo <= js[j].alloc_hi[k] && hi >= js[j].alloc_lo[k]) return js[j];
      end
    end
    return null;
  endfunction

  function bit in_jobs(longint unsigned lo, longint unsigned hi);
    return job_at(jobs, lo, hi) != null;
  endfunction

  // An address as a ring entry, for messages.
  function string where(longint unsigned a, bit cpl);
    int              w;
    longint unsigned idx;
    int unsigned     eb;
    string           past;
    eb = cpl ? 16 : 64;
    w  = find_win(a, a, cpl);
    if (w < 0) return $sformatf("%h", a);
    idx  = (a - win_lo[w]) / 64'(eb);
    past = "";
    if (idx >= 64'(1 << win_log2[w])) past = ", past its end";
    return $sformatf(
        "%h (entry %0d of the %0d-entry ring at %h%s)", a, idx, 1 << win_log2[w], win_lo[w], past
    );
  endfunction

  function void compare(string c, int unsigned q, bit cpl, longint unsigned exp[$],
                        longint unsigned got[$], bit exp_p[$], bit got_p[$]);
    int unsigned n;
    int unsigned bad;
    string       what;
    if (cpl) what = "completion record";
    else what = "descriptor read";
    n   = (exp.size() > got.size()) ? exp.size() : got.size();
    bad = 0;
    for (int unsigned k = 0; k < n; k++) begin
      string msg;
      msg = "";
      if (k >= got.size()) begin
        msg = $sformatf("none, expected at %s", where(exp[k], cpl));
      end else if (k >= exp.size()) begin
        msg = $sformatf("at %s, none expected", where(got[k], cpl));
      end else if (got[k] != exp[k]) begin
        msg = $sformatf("at %s, expected at %s", where(got[k], cpl), where(exp[k], cpl));
      end else if (cpl && got_p[k] != exp_p[k]) begin
        msg = $sformatf("at %s with PHASE %0d, expected PHASE %0d", where(got[k], cpl), got_p[k],
                        exp_p[k]);
      end
      if (msg != "") begin
        bad++;
        if (bad <= 6)
          jice_tb_log::error($sformatf("case %s: queue %0d %s %0d %s", c, q, what, k, msg));
      end
    end
    if (bad > 6)
      jice_tb_log::error($sformatf("case %s: queue %0d: %0d more %ss differ", c, q, bad - 6, what));
    if (bad == 0) begin
      jice_tb_log::info($sformatf(
                        "case %s: queue %0d: %0d %ss as the ring model predicts", c, q, n, what));
    end
  endfunction

  // A burst (bytes lo..hi) in no ring window: an error when it touches a buffer of a job that
  // the ring setup dropped (verb: what the burst does to it), or when it falls outside every
  // job buffer (span: the bytes, for the message), the first six of those reported; n_out
  // counts them.
  function void check_stray(string c, jice_axi_burst b, string verb, string span,
                            longint unsigned lo, longint unsigned hi, inout int unsigned n_out);
    jice_job dj;
    dj = job_at(dropped, lo, hi);
    if (dj != null) begin
      jice_tb_log::error($sformatf(
                         "case %s: %s %s a buffer of %s, dropped by the ring setup",
                         c,
                         b.describe(),
                         verb,
                         dj.describe()
                         ));
    end else if (!in_jobs(lo, hi)) begin
      n_out++;
      if (n_out <= 6) begin
        jice_tb_log::error(
            $sformatf("case %s: %s%s outside every ring and job buffer", c, b.describe(), span));
      end
    end
  endfunction

  // Every logged AR and write burst: descriptor reads and completion records per queue in
  // order against the model; data bursts inside a job's buffers; nothing else.
  function void check_bursts(string c);
    longint unsigned got_dr[8][$];
    longint unsigned got_cr[8][$];
    bit              got_ph[8][$];
    int unsigned     n_out;
    jice_axi_burst   b;
    longint unsigned lo;
    longint unsigned hi;
    int              w;
    n_out = 0;
    foreach (env.axi.ar_log[i]) begin
      b  = env.axi.ar_log[i];
      lo = b.beat_addr(0);
      hi = b.last_addr();
      w  = find_win(lo, hi, 1'b0);
      if (w >= 0) begin
        if ((lo - win_lo[w]) % 64 != 0 || (hi - lo + 1) % 64 != 0) begin
          jice_tb_log::error(
              $sformatf("case %s: descriptor read %s not of whole ring entries", c, b.describe()));
        end
        for (longint unsigned a = lo; a + 63 <= hi; a += 64) got_dr[win_q[w]].push_back(a);
      end else begin
        check_stray(c, b, "reads", "", lo, hi, n_out);
      end
    end
    foreach (env.axi.wr_log[i]) begin
      byte unsigned    rec  [longint unsigned] [16];
      int unsigned     cnt  [longint unsigned];
      longint unsigned a;
      longint unsigned slot;
      rec.delete();
      cnt.delete();
      b  = env.axi.wr_log[i];
      lo = '1;
      hi = 0;
      for (int unsigned k = 0; k <= b.len; k++) begin
        for (int unsigned l = 0; l < b.nbytes(); l++) begin
          if (!b.wstrb[k][l]) continue;
          a = b.beat_addr(k) + 64'(l);
          if (a < lo) lo = a;
          if (a > hi) hi = a;
          slot = a & ~64'hF;
          rec[slot][a[3:0]] = b.wdata[k][8*l+:8];
          if (cnt.exists(slot)) cnt[slot]++;
          else cnt[slot] = 1;
        end
      end
      if (hi < lo) continue;
      w = find_win(lo, hi, 1'b1);
      if (w >= 0) begin
        foreach (cnt[s]) begin
          if (cnt[s] != 16) begin
            jice_tb_log::error($sformatf(
                               "case %s: %s writes %0d bytes of the record at %s",
                               c,
                               b.describe(),
                               cnt[s],
                               where(
                                   s, 1'b1
                               )
                               ));
          end
          got_cr[win_q[w]].push_back(s);
          got_ph[win_q[w]].push_back(rec[s][11][7]);
        end
      end else begin
        check_stray(c, b, "writes", $sformatf(" (bytes %h..%h)", lo, hi), lo, hi, n_out);
      end
    end
    if (n_out > 6) begin
      jice_tb_log::error(
          $sformatf("case %s: %0d more bursts outside every ring and job buffer", c, n_out - 6));
    end
    for (int unsigned q = 0; q < cfg.num_queues; q++) begin
      if (exp_dr[q].size() == 0 && got_dr[q].size() == 0 && got_cr[q].size() == 0) continue;
      compare(c, q, 1'b0, exp_dr[q], got_dr[q], exp_ph[q], got_ph[q]);
      compare(c, q, 1'b1, exp_cr[q], got_cr[q], exp_ph[q], got_ph[q]);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Queue 0's software: the bench's queue sequence here (jice_test_drv_ring runs the shipped
  // driver instead)
  // ---------------------------------------------------------------------------------------
  // At the start of a case, before anything else touches the engine.
  virtual task case_start();
  endtask

  // Queue 0's first rings at dr_base and cr_base (dr_bytes and cr_bytes of memory placed
  // there), the queue enabled.
  virtual task q0_first_rings(int unsigned dr_log2, int unsigned cr_log2, longint unsigned dr_base,
                              int unsigned dr_bytes, longint unsigned cr_base,
                              int unsigned cr_bytes);
    env.q[0].setup(dr_log2, cr_log2, $urandom_range(15, 0), 3'($urandom), 4'($urandom), 1'b1,
                   dr_base, cr_base);
  endtask

  virtual task engine_on();
    env.regs.engine_enable(1'b1);
  endtask

  // What q0_hold does with its jobs, for the log.
  virtual function string held_text();
    return "fetched and held";
  endfunction

  // Before the ring setup of case c: n jobs held (case G: fetched, not dispatched).
  virtual task q0_hold(string c, int unsigned n, output bit ok);
    prefetch_held(c, n, ok);
  endtask

  // The ring setup of queue 0 (the ring registers of new_dr, new_cr written).
  virtual task q0_ring_setup(bit new_dr, longint unsigned dr_base, int unsigned dr_log2, bit new_cr,
                             longint unsigned cr_base, int unsigned cr_log2, output bit ok);
    env.q[0].ring_setup(new_dr, dr_base, dr_log2, new_cr, cr_base, cr_log2, ok);
  endtask

  // Software's next descriptor entry, next completion entry and the PHASE it expects there.
  virtual task q0_sw_state(output int unsigned prod, output int unsigned cr_idx, output bit phase);
    prod   = env.q[0].prod;
    cr_idx = env.q[0].cr_idx;
    phase  = env.q[0].cr_phase;
  endtask

  virtual function int unsigned q0_outstanding();
    return env.q[0].outstanding();
  endfunction

  // 1: every ring setup writes the registers of both rings (a ring kept is written with the
  // base and size it holds).
  virtual function bit both_rings();
    return 1'b0;
  endfunction

  // Software's ring positions against the model.
  task check_sw_state(string c, string when);
    int unsigned prod;
    int unsigned cr_idx;
    bit          phase;
    q0_sw_state(prod, cr_idx, phase);
    if (prod != m_dr_idx[0] || cr_idx != m_cr_idx[0] || phase != m_cr_phase[0]) begin
      jice_tb_log::error($sformatf(
                         {
                           "case %s: software %s at descriptor entry %0d, completion entry %0d ",
                           "PHASE %0d; the model at %0d, %0d, %0d"
                         },
                         c,
                         when,
                         prod,
                         cr_idx,
                         phase,
                         m_dr_idx[0],
                         m_cr_idx[0],
                         m_cr_phase[0]
                         ));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------
  // Keys, queue 0 with its first rings at the given places, the other queues with random
  // rings, interrupts; the model and the burst log start here.
  task bring_up_case(int unsigned dr_log2, int unsigned cr_log2, longint unsigned dr_base,
                     int unsigned dr_bytes, longint unsigned dr_hi, longint unsigned cr_base,
                     int unsigned cr_bytes, longint unsigned cr_hi);
    case_start();
    env.irq_on();
    env.install_random((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    q0_first_rings(dr_log2, cr_log2, dr_base, dr_bytes, cr_base, cr_bytes);
    for (int unsigned k = 1; k < cfg.num_queues; k++) begin
      env.q[k].setup($urandom_range(6, 3), $urandom_range(6, 2), $urandom_range(15, 0),
                     3'($urandom), 4'($urandom));
    end
    env.run_queues();
    engine_on();
    win_lo = {};
    win_hi = {};
    win_q = {};
    win_cpl = {};
    win_log2 = {};
    jobs = {};
    dropped = {};
    model_start(0, dr_base, dr_log2, dr_hi, cr_base, cr_log2, cr_hi);
    for (int unsigned k = 1; k < cfg.num_queues; k++) begin
      model_start(k, env.q[k].dr_base, env.q[k].dr_log2,
                  env.q[k].dr_base + 64'(64 << env.q[k].dr_log2) - 1, env.q[k].cr_base,
                  env.q[k].cr_log2, env.q[k].cr_base + 64'(16 << env.q[k].cr_log2) - 1);
    end
    for (int unsigned k = 0; k < cfg.num_queues; k++) begin
      env.regs.wr(env.regs.qaddr(k, Q_JOBS), 32'h0);
      check_jobs_reg(k, "at the start");
    end
    env.axi.ar_log = {};
    env.axi.wr_log = {};
    env.axi.log_on = 1'b1;
  endtask

  // Case G, before the ring setup: STOP with ENABLE (the queue dispatches nothing and goes on
  // prefetching: "Queue scheduler", stop), n jobs posted, every one fetched (DR_CONS), none
  // dispatched; then the queue sequence gives them up (the ring setup drops them).
  task prefetch_held(string c, int unsigned n, output bit ok);
    jice_queue_seq          qs;
    jice_job                js    [$];
    logic            [31:0] v;
    longint unsigned        t0;
    longint unsigned        done0;
    int unsigned            want;
    qs = env.q[0];
    ok = 1'b1;
    env.regs.wr(env.regs.qaddr(0, Q_CTRL), qs.qctrl(1'b1, 1'b1, 1'b0));
    done0 = qs.n_completed;
    for (int unsigned k = 0; k < n; k++) post(0, "prefetched, dropped", 1'b1);
    want = m_dr_idx[0];
    t0   = env.ctl.cycle;
    do begin
      repeat (50) @(posedge env.ctl.clk);
      env.regs.rd(env.regs.qaddr(0, Q_DR_CONS), v);
    end while (int'(v[15:0]) != want && env.ctl.cycle - t0 < 20_000);
    if (int'(v[15:0]) != want) begin
      jice_tb_log::error($sformatf(
                         "case %s: %0d jobs posted on the stopped queue: Q_DR_CONS %0d, not %0d",
                         c,
                         n,
                         v[15:0],
                         want
                         ));
      ok = 1'b0;
    end
    repeat (500) @(posedge env.ctl.clk);
    env.regs.q_status(0, v);
    if (v[QSTAT_INFLIGHT_LSB+:6] != 0 || qs.n_completed != done0) begin
      jice_tb_log::error($sformatf(
                         "case %s: stopped queue with %0d jobs in flight, %0d completed",
                         c,
                         v[QSTAT_INFLIGHT_LSB+:6],
                         qs.n_completed - done0
                         ));
      ok = 1'b0;
    end
    qs.quiesce();
    qs.abandon(js);
    if (js.size() != n) begin
      jice_tb_log::error(
          $sformatf("case %s: %0d jobs given up in the old ring, %0d posted", c, js.size(), n));
      ok = 1'b0;
    end
    jice_tb_log::info($sformatf("case %s: %0d descriptors fetched and held, DR_CONS %0d", c, n, want
                      ));
  endtask

  // The completion ring as the queue sequence prepared it: PHASE 1 in the entries below the
  // first entry of the first lap, every other byte zero ("Formats", completion record).
  function void check_prepared(string c, longint unsigned base, int unsigned log2,
                               int unsigned first);
    byte unsigned b;
    byte unsigned e;
    for (int unsigned k = 0; k < (16 << log2); k++) begin
      b = env.mem.read_byte(base + 64'(k));
      e = ((k % 16) == 11 && (k / 16) < first) ? 8'h80 : 8'h00;
      if (b != e) begin
        jice_tb_log::error(
            $sformatf(
            "case %s: prepared completion ring at %h: byte %0d %h, not %h", c, base, k, b, e));
        return;
      end
    end
  endfunction

  // One case: n1 jobs on the first rings (log2 dr0, cr0; room for 2^dr_room and 2^cr_room
  // entries, so that a ring can grow in place), n_drop jobs fetched and held (case G), the
  // ring setup (new_dr: the descriptor ring's registers written, log2 dr1, in place or at a
  // new base; new_cr likewise), then batches of jobs, each waited for.
  task run_case(string c, int unsigned ci, int unsigned dr0, int unsigned cr0, int unsigned dr_room,
                int unsigned cr_room, int unsigned n1, int unsigned n_drop, bit new_dr,
                int unsigned dr1, bit new_cr, int unsigned cr1, bit in_place, int unsigned b1,
                int unsigned b2);
    longint unsigned        dr_base;
    longint unsigned        dr_hi;
    longint unsigned        cr_base;
    longint unsigned        cr_hi;
    longint unsigned        ndr_base;
    longint unsigned        ndr_hi;
    longint unsigned        ncr_base;
    longint unsigned        ncr_hi;
    longint unsigned        checked0;
    logic            [31:0] v;
    bit                     ok;
    int unsigned            nreg;
    int unsigned            dr_cons0;
    int unsigned            cr_prod0;
    int unsigned            dr_cons1;
    int unsigned            cr_prod1;
    string                  what;
    int unsigned            batches  [$];
    batches.push_back(b1);
    if (b2 > 0) batches.push_back(b2);
    nreg = env.alloc.lo.size();
    env.phase_name = $sformatf("ring setup case %s", c);
    // String operands of ?: are padded to one width in Verilator: build the text by parts.
    what = "";
    if (n_drop > 0) what = {what, $sformatf(", %0d more %s", n_drop, held_text())};
    if (new_dr) what = {what, $sformatf(", descriptor ring to %0d entries", 1 << dr1)};
    if (new_cr) what = {what, $sformatf(", completion ring to %0d entries", 1 << cr1)};
    if (in_place) what = {what, ", in place"};
    else what = {what, ", at new bases"};
    jice_tb_log::info($sformatf(
                      "case %s: %0d jobs on %0d-entry descriptor and %0d-entry completion rings%s",
                      c,
                      n1,
                      1 << dr0,
                      1 << cr0,
                      what
                      ));
    dr_base = place_ring(64 << dr_room, 64, DR_GUARD, ci % nreg, dr_hi);
    cr_base = place_ring(16 << cr_room, 16, CR_GUARD, (ci + 1) % nreg, cr_hi);
    bring_up_case(dr0, cr0, dr_base, 64 << dr_room, dr_hi, cr_base, 16 << cr_room, cr_hi);
    checked0 = env.sb.n_checked;
    gen_stop = 1'b0;
    n_flying = 0;
    fork
      background();
    join_none
    // First rings.
    for (int unsigned k = 0; k < n1; k++) post(0, "first rings");
    wait_queue(0, $sformatf("case %s, first rings", c), ok);
    if (ok) begin
      check_jobs_reg(0, $sformatf("case %s, before the ring setup", c));
      if (n_drop > 0) q0_hold(c, n_drop, ok);
    end
    if (ok) begin
      env.regs.rd(env.regs.qaddr(0, Q_DR_CONS), v);
      dr_cons0 = int'(v[15:0]);
      if (dr_cons0 != m_dr_idx[0]) begin
        jice_tb_log::error(
            $sformatf(
            "case %s, before the ring setup: Q_DR_CONS %0d, the model %0d", c, dr_cons0, m_dr_idx[0]
            ));
      end
      // Jobs in flight complete before the ring registers are written (the procedure waits
      // for IDLE); the model has counted them.
      env.regs.rd(env.regs.qaddr(0, Q_CR_PROD), v);
      cr_prod0 = (int'(v[15:0]) + n_flying) % (1 << m_cr_log2[0]);
      if (cr_prod0 != m_cr_idx[0]) begin
        jice_tb_log::error($sformatf(
                           {
                             "case %s, before the ring setup: Q_CR_PROD %0d (+%0d in flight), ",
                             "the model %0d"
                           },
                           c,
                           v[15:0],
                           n_flying,
                           m_cr_idx[0]
                           ));
      end
      // The ring setup, on the model and on the queue.
      if (in_place) begin
        ndr_base = dr_base;
        ndr_hi   = dr_hi;
        ncr_base = cr_base;
        ncr_hi   = cr_hi;
      end else begin
        ndr_base = place_ring(64 << dr1, 64, DR_GUARD, (ci + 2) % nreg, ndr_hi);
        ncr_base = place_ring(16 << cr1, 16, CR_GUARD, (ci + 3) % nreg, ncr_hi);
      end
      // A setup that writes both rings writes a ring kept with the base and size it holds.
      if (both_rings() && !new_dr) begin
        new_dr   = 1'b1;
        dr1      = m_dr_log2[0];
        ndr_base = m_dr_base[0];
        ndr_hi   = dr_hi;
      end
      if (both_rings() && !new_cr) begin
        new_cr   = 1'b1;
        cr1      = m_cr_log2[0];
        ncr_base = m_cr_base[0];
        ncr_hi   = cr_hi;
      end
      model_setup(0, new_dr, ndr_base, dr1, ndr_hi, new_cr, ncr_base, cr1, ncr_hi);
      q0_ring_setup(new_dr, ndr_base, dr1, new_cr, ncr_base, cr1, ok);
      // "Registers", per-queue registers: a write of a ring's base or size sets DR_CONS to
      // DR_CONS mod 2^DR_SIZE, CR_PROD to CR_PROD mod 2^CR_SIZE; Q_JOBS does not count it.
      dr_cons1 = new_dr ? (dr_cons0 % (1 << dr1)) : dr_cons0;
      cr_prod1 = new_cr ? (cr_prod0 % (1 << cr1)) : cr_prod0;
      check_jobs_reg(0, $sformatf("case %s, just after the ring setup", c));
      env.regs.rd_check(env.regs.qaddr(0, Q_DR_CONS), 32'(dr_cons1), 32'hFFFF, $sformatf(
                        "case %s, after the ring setup: Q_DR_CONS (%0d before it)", c, dr_cons0));
      env.regs.rd_check(env.regs.qaddr(0, Q_CR_PROD), 32'(cr_prod1), 32'hFFFF, $sformatf(
                        "case %s, after the ring setup: Q_CR_PROD (%0d before it)", c, cr_prod0));
      if (dr_cons1 != m_dr_idx[0] || cr_prod1 != m_cr_idx[0]) begin
        jice_tb_log::error($sformatf(
                           "case %s: register rule gives entries %0d, %0d; the ring model %0d, %0d",
                           c,
                           dr_cons1,
                           cr_prod1,
                           m_dr_idx[0],
                           m_cr_idx[0]
                           ));
      end
      check_sw_state(c, "after the ring setup");
      if (new_cr) check_prepared(c, ncr_base, cr1, m_cr_idx[0]);
      // DR_PROD and CR_CONS as the procedure sets them; nothing fetched or completed.
      env.regs.rd_check(env.regs.qaddr(0, Q_DR_PROD), 32'(dr_cons1), 32'hFFFF, $sformatf(
                        "case %s, after the ring setup: Q_DR_PROD (DR_CONS)", c));
      env.regs.rd_check(env.regs.qaddr(0, Q_CR_CONS), 32'(cr_prod1), 32'hFFFF, $sformatf(
                        "case %s, after the ring setup: Q_CR_CONS (CR_PROD)", c));
      repeat (settle) @(posedge env.ctl.clk);
      check_jobs_reg(0, $sformatf("case %s, after the ring setup (no completion)", c));
      env.regs.rd_check(env.regs.qaddr(0, Q_DR_CONS), 32'(dr_cons1), 32'hFFFF, $sformatf(
                        "case %s, %0d cycles after the ring setup: Q_DR_CONS", c, settle));
    end
    // New rings, batch by batch.
    foreach (batches[b]) begin
      if (!ok) break;
      for (int unsigned k = 0; k < batches[b]; k++) post(0, "new rings");
      what = $sformatf("case %s, new rings, batch %0d of %0d jobs", c, b, batches[b]);
      wait_queue(0, what, ok);
      if (ok) check_jobs_reg(0, what);
    end
    if (ok) begin
      env.regs.rd_check(env.regs.qaddr(0, Q_DR_CONS), 32'(m_dr_idx[0]), 32'hFFFF, $sformatf(
                        "case %s, at the end: Q_DR_CONS", c));
      env.regs.rd_check(env.regs.qaddr(0, Q_CR_PROD), 32'(m_cr_idx[0]), 32'hFFFF, $sformatf(
                        "case %s, at the end: Q_CR_PROD", c));
      check_sw_state(c, "at the end");
    end
    gen_stop = 1'b1;
    while (bg_busy) @(posedge env.ctl.clk);
    wait_queue(bg_q, $sformatf("case %s, queue %0d", c, bg_q), ok);
    check_jobs_reg(bg_q, $sformatf("case %s, at the end", c));
    env.axi.log_on = 1'b0;
    check_bursts(c);
    if (q0_outstanding() == 0 && env.q[bg_q].outstanding() == 0 &&
        env.sb.n_checked - checked0 != longint'(jobs.size())) begin
      jice_tb_log::error(
          $sformatf("case %s: %0d jobs checked of %0d", c, env.sb.n_checked - checked0, jobs.size()
          ));
    end
  endtask

  // The cases this test runs without +CASES.
  virtual function string all_cases();
    return "ABCDEFG";
  endfunction

  // Case c, the i-th of the run.
  virtual task run_named(string c, int unsigned i);
    case (c)
      // 16-entry rings, 11 jobs; the descriptor ring to 4 entries at a new base: fetching
      // resumes at entry 3; one job, then five more around the small ring.
      "A": run_case(c, i, 4, 4, 4, 4, 11, 0, 1'b1, 2, 1'b0, 4, 1'b0, 1, 5);
      // 16-entry rings, 9 jobs; the completion ring to 4 entries at a new base: the next
      // record at entry 1 with PHASE 1.
      "B": run_case(c, i, 4, 4, 4, 4, 9, 0, 1'b0, 4, 1'b1, 2, 1'b0, 1, 5);
      // A 2-entry completion ring wrapped once (next PHASE 0); new 16- and 4-entry rings:
      // PHASE 1 again, then 0 after the new ring wraps.
      "C": run_case(c, i, 2, 1, 2, 1, 2, 0, 1'b1, 4, 1'b1, 2, 1'b0, 3, 3);
      // 4-entry rings, 6 jobs (completion ring on its second lap); both grown in place to
      // 16 entries; 16 jobs wrap the new completion ring once.
      "D": run_case(c, i, 2, 2, 4, 4, 6, 0, 1'b1, 4, 1'b1, 4, 1'b1, 16, 0);
      // 16-entry descriptor and 8-entry completion rings, 13 jobs; both moved together,
      // the descriptor ring to 4 entries, the completion ring to 32.
      "E": run_case(c, i, 4, 3, 4, 3, 13, 0, 1'b1, 2, 1'b1, 5, 1'b0, 1, 9);
      // 4-entry descriptor and 2-entry completion rings, 3 jobs (the completion ring on
      // its second lap, next entry 1 with PHASE 0); both written again with the base and
      // size they hold: entry 1 with PHASE 1, then around the ring twice more.
      "F": run_case(c, i, 2, 1, 2, 1, 3, 0, 1'b1, 2, 1'b1, 1, 1'b1, 1, 4);
      // 16-entry rings, 10 jobs; 3 more fetched and held (DR_CONS 13); the descriptor ring
      // shrunk in place to 4 entries (the completion ring kept, CR_PROD 10): the held
      // descriptors are dropped, fetching resumes at entry 1.
      "G": run_case(c, i, 4, 4, 4, 4, 10, 3, 1'b1, 2, 1'b0, 4, 1'b1, 1, 5);
      default: jice_tb_log::error($sformatf("+CASES: no case %s", c));
    endcase
  endtask

  virtual task body();
    string cases;
    string c;
    bit    first;
    if (!$value$plusargs("CASES=%s", cases)) cases = all_cases();
    bg_q  = cfg.num_queues - 1;
    first = 1'b1;
    for (int unsigned i = 0; i < cases.len(); i++) begin
      c = cases.substr(i, i);
      if (!first) env.core_reset(20);
      first = 1'b0;
      run_named(c, i);
      if ((env.outstanding() > 0 || q0_outstanding() > 0) && i + 1 == cases.len()) begin
        // A queue hung: reset, so that the final checks see a clean engine.
        env.core_reset(20);
      end
    end
    if (cases.len() == 0) jice_tb_log::error("+CASES: no case to run");
  endtask

endclass : jice_test_ring_setup
