// jice_test_drv_ring: ring setup, descriptor post and completion poll by the shipped driver.
// Function: the cases of jice_test_ring_setup with queue 0 run by sw/jice_drv.c itself
//           (jice_drv_host): jice_init at each case start, jice_ring_setup for the first
//           rings and every ring setup (it writes both rings: a ring kept is written with the
//           base and size it holds), jice_enable, jice_desc_post for every job (the descriptor
//           the driver wrote must be the bench's serialization of the job) and jice_cpl_poll
//           for every completion (the driver's entry and PHASE against the ring model, its
//           parse against the record in its memory, which the scoreboard checks; one more
//           poll after each batch must take nothing). Each ring
//           setup's register accesses follow "Registers": ENABLE cleared, IDLE read, the ring
//           registers as asked, DR_PROD and CR_CONS, ENABLE with the weight last; without IDLE
//           in JICE_IDLE_POLLS reads, JICE_EBUSY and no ring register written. Cases A to F as
//           there; H: jobs posted while the queue is disabled (not fetched), then a setup in
//           place: never fetched, their buffers untouched, later jobs complete; I: a setup
//           with a job in flight (its payload read held until the driver has read Q_STATUS
//           twice): the driver waits for IDLE, the record is in the old ring as modelled.
//           +CASES selects (default ABCDEFHI; G needs the bench's STOP and is not run here).
class jice_test_drv_ring extends jice_test_ring_setup;

  // Ring base and size registers, DR_PROD and CR_CONS: written by a ring setup only after
  // IDLE.
  localparam logic [11:0] RING_REGS[8] = '{
      Q_DR_BASE_LO,
      Q_DR_BASE_HI,
      Q_DR_SIZE,
      Q_CR_BASE_LO,
      Q_CR_BASE_HI,
      Q_CR_SIZE,
      Q_DR_PROD,
      Q_CR_CONS
  };

  jice_drv_host drv;
  jice_job q0_jobs[$];  // posted, completion not yet taken, ring order
  longint unsigned q0_cr_addr[$];  // each one's record entry and PHASE (ring model)
  bit q0_cr_ph[$];
  int unsigned sw_prod;  // the driver's next descriptor entry, as expected
  longint unsigned cur_dr;  // the driver's rings: bus address and log2
  int unsigned cur_dr_log2;
  longint unsigned cur_cr;
  int unsigned cur_cr_log2;
  string hold_mode;  // q0_hold of the case: "disabled", "inflight"
  jice_axi_err_rule hold;  // case I: the in-flight job's payload read
  int unsigned n_taken;  // completions taken by jice_cpl_poll
  int unsigned n_busy_seen;  // case I: Q_STATUS reads without IDLE by the driver

  function new(string n, jice_env e);
    super.new(n, e);
    drv     = new(e.cfg, e.mem, e.regs, e.ctl);
    settle  = 1000;
    hold    = null;
    n_taken = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driver calls
  // ---------------------------------------------------------------------------------------
  virtual task case_start();
    int rc;
    drv.clear_regions();
    q0_jobs    = {};
    q0_cr_addr = {};
    q0_cr_ph   = {};
    drv.init(rc);
    if (rc != jice_drv_host::JICE_OK) jice_tb_log::error($sformatf("jice_init returned %0d", rc));
  endtask

  virtual task engine_on();
    drv.enable(1'b1, 1'b0);
  endtask

  virtual task q0_first_rings(int unsigned dr_log2, int unsigned cr_log2, longint unsigned dr_base,
                              int unsigned dr_bytes, longint unsigned cr_base,
                              int unsigned cr_bytes);
    bit ok;
    void'(drv.region(dr_base, dr_bytes));
    void'(drv.region(cr_base, cr_bytes));
    setup_rings(dr_base, dr_log2, cr_base, cr_log2, ok);
    sw_prod = 0;
  endtask

  virtual task q0_ring_setup(bit new_dr, longint unsigned dr_base, int unsigned dr_log2, bit new_cr,
                             longint unsigned cr_base, int unsigned cr_log2, output bit ok);
    if (!new_dr || !new_cr) jice_tb_log::error("jice_ring_setup writes both rings");
    setup_rings(dr_base, dr_log2, cr_base, cr_log2, ok);
    sw_prod = m_dr_idx[0];
    if (hold != null) check_inflight();
  endtask

  virtual task q0_sw_state(output int unsigned prod, output int unsigned cr_idx, output bit phase);
    drv.ring(0, prod, cr_idx, phase);
  endtask

  virtual function int unsigned q0_outstanding();
    return q0_jobs.size();
  endfunction

  virtual function bit both_rings();
    return 1'b1;
  endfunction

  // jice_ring_setup of queue 0 with the rings at dr_base and cr_base (regions of the driver's
  // memory, added when new), a random weight; its accesses checked. A JICE_EBUSY is followed,
  // as jice_drv.h says, by a new call once Q_STATUS.IDLE is set.
  task setup_rings(longint unsigned dr_base, int unsigned dr_log2, longint unsigned cr_base,
                   int unsigned cr_log2, output bit ok);
    int          dr;
    int          cr;
    int unsigned weight;
    int          rc;
    dr = drv.region_at(dr_base);
    if (dr < 0) dr = drv.region(dr_base, 64 << dr_log2);
    cr = drv.region_at(cr_base);
    if (cr < 0) cr = drv.region(cr_base, 16 << cr_log2);
    if (drv.reg_bytes[dr] < (64 << dr_log2) || drv.reg_bytes[cr] < (16 << cr_log2)) begin
      jice_tb_log::error("ring setup: a ring larger than the memory placed for it");
    end
    weight      = $urandom_range(15, 1);
    n_busy_seen = 0;
    if (hold != null) begin
      fork
        release_hold();
      join_none
    end
    drv.ring_setup(0, dr, dr_log2, cr, cr_log2, weight, rc);
    check_setup_log(rc, dr_base, dr_log2, cr_base, cr_log2, weight);
    if (rc == jice_drv_host::JICE_EBUSY) begin
      jice_tb_log::info("jice_ring_setup: JICE_EBUSY; called again once the queue is idle");
      env.regs.wait_q_idle(0, 400_000, ok);
      drv.ring_setup(0, dr, dr_log2, cr, cr_log2, weight, rc);
      check_setup_log(rc, dr_base, dr_log2, cr_base, cr_log2, weight);
    end
    ok = (rc == jice_drv_host::JICE_OK);
    if (!ok) jice_tb_log::error($sformatf("jice_ring_setup returned %0d", rc));
    cur_dr      = dr_base;
    cur_dr_log2 = dr_log2;
    cur_cr      = cr_base;
    cur_cr_log2 = cr_log2;
    env.sb.add_ring(cr_base, cr_base + 64'(16 << cr_log2) - 1);
    // The driver's Q_CTRL has AxCACHE and AxPROT 0.
    env.axi.drop_attr(-1);
    env.axi.add_attr(-1, dr_base, dr_base + 64'(64 << dr_log2) - 1, 4'h0, 3'h0);
    env.axi.add_attr(-1, cr_base, cr_base + 64'(16 << cr_log2) - 1, 4'h0, 3'h0);
  endtask

  function bit is_ring_reg(logic [11:0] a);
    foreach (RING_REGS[k]) if (a == env.regs.qaddr(0, RING_REGS[k])) return 1'b1;
    return 1'b0;
  endfunction

  // The accesses of the last jice_ring_setup against the procedure of "Registers",
  // per-queue registers: clear ENABLE, wait for IDLE, write the ring registers, set DR_PROD
  // and CR_CONS, then set ENABLE; JICE_IDLE_POLLS bounds the wait (jice_drv.h).
  function void check_setup_log(int rc, longint unsigned dr_base, int unsigned dr_log2,
                                longint unsigned cr_base, int unsigned cr_log2,
                                int unsigned weight);
    int                 dis;
    int                 idle;
    int                 first;
    int unsigned        busy;
    int unsigned        n;
    logic        [11:0] o;
    logic        [31:0] d;
    logic        [31:0] wv     [logic [11:0]];
    logic        [11:0] a_ctrl;
    logic        [11:0] a_stat;
    dis    = -1;
    idle   = -1;
    first  = -1;
    busy   = 0;
    a_ctrl = env.regs.qaddr(0, Q_CTRL);
    a_stat = env.regs.qaddr(0, Q_STATUS);
    n      = drv.acc_off.size();
    for (int k = 0; k < int'(n); k++) begin
      o = drv.acc_off[k];
      d = drv.acc_data[k];
      if (drv.acc_wr[k]) begin
        if (o == a_ctrl && !d[QCTRL_ENABLE_BIT] && dis < 0) dis = k;
        if (is_ring_reg(o) && first < 0) first = k;
        wv[o] = d;
      end else if (o == a_stat && dis >= 0 && idle < 0) begin
        if (d[QSTAT_IDLE_BIT]) idle = k;
        else busy++;
      end
    end
    if (dis < 0) jice_tb_log::error("jice_ring_setup: Q_CTRL.ENABLE never cleared");
    if (first >= 0 && (dis < 0 || dis > first || idle < 0 || idle > first)) begin
      jice_tb_log::error($sformatf(
                         {
                           "jice_ring_setup: access %0d writes a ring register before ENABLE ",
                           "was cleared (access %0d) and IDLE read (access %0d)"
                         },
                         first,
                         dis,
                         idle
                         ));
    end
    if (busy + ((idle >= 0) ? 1 : 0) > drv.idle_polls()) begin
      jice_tb_log::error($sformatf(
                         "jice_ring_setup: %0d Q_STATUS reads, JICE_IDLE_POLLS is %0d",
                         busy + ((idle >= 0) ? 1 : 0),
                         drv.idle_polls()
                         ));
    end
    n_busy_seen += busy;
    if (rc == jice_drv_host::JICE_EBUSY) begin
      if (first >= 0 || idle >= 0 || busy != drv.idle_polls()) begin
        jice_tb_log::error($sformatf(
                           {
                             "jice_ring_setup: JICE_EBUSY after %0d Q_STATUS reads without IDLE ",
                             "(JICE_IDLE_POLLS %0d), IDLE read %0d, ring register written %0d"
                           },
                           busy,
                           drv.idle_polls(),
                           idle >= 0,
                           first >= 0
                           ));
      end
      return;
    end
    if (rc != jice_drv_host::JICE_OK) return;
    check_written(wv, Q_DR_BASE_LO, dr_base[31:0], "Q_DR_BASE_LO");
    check_written(wv, Q_DR_BASE_HI, dr_base[63:32], "Q_DR_BASE_HI");
    check_written(wv, Q_DR_SIZE, 32'(dr_log2), "Q_DR_SIZE");
    check_written(wv, Q_CR_BASE_LO, cr_base[31:0], "Q_CR_BASE_LO");
    check_written(wv, Q_CR_BASE_HI, cr_base[63:32], "Q_CR_BASE_HI");
    check_written(wv, Q_CR_SIZE, 32'(cr_log2), "Q_CR_SIZE");
    o = env.regs.qaddr(0, Q_DR_PROD);
    if (!wv.exists(o)) jice_tb_log::error("jice_ring_setup: Q_DR_PROD not written");
    o = env.regs.qaddr(0, Q_CR_CONS);
    if (!wv.exists(o)) jice_tb_log::error("jice_ring_setup: Q_CR_CONS not written");
    d = drv.acc_data[n-1];
    if (!drv.acc_wr[n-1] || drv.acc_off[n-1] != a_ctrl || !d[QCTRL_ENABLE_BIT] ||
        d[QCTRL_WEIGHT_LSB+:4] != 4'(weight)) begin
      jice_tb_log::error($sformatf(
                         {
                           "jice_ring_setup: last access (write %0d) at %h data %h, not the ",
                           "write of Q_CTRL with ENABLE and weight %0d"
                         },
                         drv.acc_wr[n-1],
                         drv.acc_off[n-1],
                         d,
                         weight
                         ));
    end
  endfunction

  function void check_written(logic [31:0] wv[logic [11:0]], logic [11:0] off, logic [31:0] exp,
                              string name);
    logic [11:0] a;
    a = env.regs.qaddr(0, off);
    if (!wv.exists(a) || wv[a] != exp) begin
      jice_tb_log::error(
          $sformatf(
          "jice_ring_setup: %s written %h, expected %h", name, wv.exists(a) ? wv[a] : 32'hX, exp));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------------------
  virtual task post(int unsigned q, string label, bit fetch_only = 1'b0);
    if (q != 0) super.post(q, label, fetch_only);
    else post_q0(env.gen.build(env.gen.short_spec(0, 40, 200, label)), !fetch_only);
  endtask

  // Posts job j on queue 0 with jice_desc_post; done: it is to complete (else it is given up
  // by the next ring setup and must never be fetched).
  task post_q0(jice_job j, bit done);
    int unsigned     prod;
    int unsigned     cons;
    bit              ph;
    int              rc;
    longint unsigned a;
    desc_t           got;
    drv.ring(0, prod, cons, ph);
    if (prod != sw_prod) begin
      jice_tb_log::error($sformatf("jice_desc_post at entry %0d, expected %0d", prod, sw_prod));
    end
    a = cur_dr + 64'(64 * prod);
    foreach (j.alloc_lo[k]) env.axi.add_attr(j.id, j.alloc_lo[k], j.alloc_hi[k], 4'h0, 3'h0);
    if (done) begin
      env.sb.allow(j);
      jobs.push_back(j);
      q0_jobs.push_back(j);
      q0_cr_addr.push_back(m_cr_base[0] + 64'(16 * m_cr_idx[0]));
      q0_cr_ph.push_back(m_cr_phase[0]);
      model_post(0);
    end else begin
      dropped.push_back(j);
    end
    j.dr_idx         = prod;
    j.doorbell_start = env.ctl.cycle;
    drv.desc_post(0, j.desc, rc);
    j.submitted     = 1'b1;
    j.doorbell_done = env.ctl.cycle;
    if (rc != jice_drv_host::JICE_OK) begin
      jice_tb_log::error($sformatf("jice_desc_post of %s returned %0d", j.describe(), rc));
    end
    got = env.mem.read_desc(a);
    if (got != j.desc) begin
      jice_tb_log::error(
          $sformatf("jice_desc_post wrote at %h: %h; the job's descriptor is %h", a, got, j.desc));
    end
    sw_prod = (sw_prod + 1) % (1 << cur_dr_log2);
  endtask

  // One jice_cpl_poll of queue 0; got: it took a completion, which is checked.
  task poll_q0(output bit got);
    int unsigned     prod;
    int unsigned     cons;
    bit              ph;
    bit              eph;
    longint unsigned a;
    longint unsigned ea;
    cpl_t            dc;
    cpl_t            rec;
    jice_job         j;
    drv.ring(0, prod, cons, ph);
    drv.cpl_poll(0, got, dc);
    if (!got) return;
    if (q0_jobs.size() == 0) begin
      jice_tb_log::error($sformatf("jice_cpl_poll took entry %0d with no job outstanding", cons));
      return;
    end
    j   = q0_jobs.pop_front();
    ea  = q0_cr_addr.pop_front();
    eph = q0_cr_ph.pop_front();
    a   = cur_cr + 64'(16 * cons);
    n_taken++;
    if (a != ea || ph != eph) begin
      jice_tb_log::error($sformatf(
                         {
                           "jice_cpl_poll took the record at %h with PHASE %0d; the ring ",
                           "model: %h, %0d"
                         },
                         a,
                         ph,
                         ea,
                         eph
                         ));
    end
    rec      = drv.peek_cpl(a);
    dc.phase = rec.phase;
    dc.rsvd  = rec.rsvd;
    if (dc != rec) begin
      jice_tb_log::error($sformatf("jice_cpl_poll parsed %h from the record %h at %h", dc, rec, a));
    end
    finish_job(j, rec, eph);
  endtask

  function void finish_job(jice_job j, cpl_t rec, bit eph);
    j.cpl        = rec;
    j.completed  = 1'b1;
    j.done_cycle = env.ctl.cycle;
    void'(env.sb.check_job(j, rec, eph));
    env.axi.drop_attr(j.id);
    env.q[0].release_job(j);
  endfunction

  // Completion record writes of the driver's completion ring without their B response yet.
  function int unsigned cpl_b_pending_q0();
    int unsigned n;
    n = 0;
    foreach (env.axi.b_q[k]) begin
      if (env.axi.b_q[k].addr >= cur_cr && env.axi.b_q[k].addr < cur_cr + 64'(16 << cur_cr_log2))
        n++;
    end
    return n;
  endfunction

  // Queue 0: jice_cpl_poll until every job posted to complete has completed; error when none
  // is taken for 20,000 cycles.
  virtual task wait_queue(int unsigned q, string what, output bit ok);
    longint unsigned t_last;
    bit              got;
    int unsigned     prod;
    int unsigned     cons;
    bit              ph;
    if (q != 0) begin
      super.wait_queue(q, what, ok);
      return;
    end
    ok     = 1'b1;
    t_last = env.ctl.cycle;
    while (q0_jobs.size() > 0) begin
      poll_q0(got);
      if (got) begin
        t_last = env.ctl.cycle;
      end else if (env.ctl.cycle - t_last > 20_000) begin
        drv.ring(0, prod, cons, ph);
        jice_tb_log::error($sformatf(
                           {
                             "%s: %0d jobs of queue 0 not completed: jice_cpl_poll sees no ",
                             "PHASE %0d at entry %0d (%h) for 20000 cycles"
                           },
                           what,
                           q0_jobs.size(),
                           ph,
                           cons,
                           cur_cr + 64'(16 * cons)
                           ));
        ok = 1'b0;
        return;
      end else begin
        repeat (32) @(posedge env.ctl.clk);
      end
    end
    // The last record's B response, then CR_PROD and Q_JOBS.
    while (cpl_b_pending_q0() > 0) @(posedge env.ctl.clk);
    repeat (100) @(posedge env.ctl.clk);
    // The entry after the last completion holds no record: jice_cpl_poll must not take it
    // (a prepared entry below CR_PROD read on the ring's second lap, for example).
    poll_q0(got);
  endtask

  // ---------------------------------------------------------------------------------------
  // Cases H and I
  // ---------------------------------------------------------------------------------------
  virtual function string held_text();
    if (hold_mode == "inflight") return "in flight at the ring setup";
    return "posted on the disabled queue";
  endfunction

  virtual task q0_hold(string c, int unsigned n, output bit ok);
    if (hold_mode == "disabled") posted_disabled(c, n, ok);
    else if (hold_mode == "inflight") in_flight(c, ok);
    else begin
      jice_tb_log::error($sformatf("case %s: no jobs to hold with the driver", c));
      ok = 1'b0;
    end
  endtask

  // Case H: the queue disabled (Q_CTRL written by the bench: the driver has no call that only
  // disables), n jobs posted with jice_desc_post; none fetched.
  task posted_disabled(string c, int unsigned n, output bit ok);
    env.regs.wr(env.regs.qaddr(0, Q_CTRL), 32'h0);
    env.regs.wait_q_idle(0, 400_000, ok);
    for (int unsigned k = 0; k < n; k++) post(0, "posted on the disabled queue", 1'b1);
    repeat (settle) @(posedge env.ctl.clk);
    env.regs.rd_check(env.regs.qaddr(0, Q_DR_PROD), 32'(sw_prod), 32'hFFFF, $sformatf(
                      "case %s, jobs posted on the disabled queue: Q_DR_PROD", c));
    env.regs.rd_check(env.regs.qaddr(0, Q_DR_CONS), 32'(m_dr_idx[0]), 32'hFFFF, $sformatf(
                      "case %s, jobs posted on the disabled queue: Q_DR_CONS (none fetched)", c));
    jice_tb_log::info($sformatf(
                      {
                        "case %s: %0d descriptors posted on the disabled queue, DR_PROD %0d, ",
                        "DR_CONS %0d"
                      },
                      c,
                      n,
                      sw_prod,
                      m_dr_idx[0]
                      ));
  endtask

  // Case I: one job whose first payload read is held, posted and dispatched.
  task in_flight(string c, output bit ok);
    jice_job_spec           s;
    jice_job                j;
    logic            [31:0] v;
    longint unsigned        a;
    longint unsigned        t0;
    s = env.gen.short_spec(0, 40, 200, "in flight at the ring setup");
    if (s.dir == DIR_ENC) s.pld = jice_job_gen::rand_bytes(64);
    else env.gen.make_dec(s, jice_job_gen::rand_bytes(64));
    j    = env.gen.build(s);
    a    = jice_env::seg_addr(j.src_segs, 0);
    hold = env.axi.add_hold($sformatf("job %0d payload, held", j.id), a, a);
    post_q0(j, 1'b1);
    t0 = env.ctl.cycle;
    while (hold.hits == 0 && env.ctl.cycle - t0 < 100_000) @(posedge env.ctl.clk);
    repeat (100) @(posedge env.ctl.clk);
    env.regs.q_status(0, v);
    ok = (hold.hits > 0 && v[QSTAT_INFLIGHT_LSB+:6] == 1);
    if (!ok) begin
      jice_tb_log::error(
          $sformatf(
          "case %s: held job not in flight (payload reads %0d, Q_STATUS %h)", c, hold.hits, v));
    end
    n_flying = 1;
  endtask

  // Case I: the held read released once the driver has read Q_STATUS twice in its setup.
  task release_hold();
    int unsigned n;
    logic [11:0] a_stat;
    a_stat = env.regs.qaddr(0, Q_STATUS);
    while (!drv.busy) @(posedge env.ctl.clk);
    do begin
      @(posedge env.ctl.clk);
      n = 0;
      foreach (drv.acc_off[k]) if (!drv.acc_wr[k] && drv.acc_off[k] == a_stat) n++;
    end while (n < 2 && drv.busy);
    hold.holding = 1'b0;
  endtask

  // Case I, after the setup: the driver waited (Q_STATUS read without IDLE), the job's record
  // is in the old completion ring where the model puts it (the driver gave the ring up).
  task check_inflight();
    jice_job j;
    cpl_t    rec;
    if (n_busy_seen == 0) begin
      jice_tb_log::error("case I: the driver read no Q_STATUS without IDLE while the job ran");
    end
    jice_tb_log::info($sformatf(
                      "case I: jice_ring_setup read Q_STATUS %0d times without IDLE", n_busy_seen));
    env.axi.remove_rule(hold);
    hold = null;
    if (q0_jobs.size() != 1) begin
      jice_tb_log::error($sformatf("case I: %0d jobs outstanding at the setup", q0_jobs.size()));
      return;
    end
    j   = q0_jobs.pop_front();
    rec = env.mem.read_cpl(q0_cr_addr.pop_front());
    finish_job(j, rec, q0_cr_ph.pop_front());
  endtask

  // ---------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------
  virtual function string all_cases();
    return "ABCDEFHI";
  endfunction

  virtual task run_named(string c, int unsigned i);
    hold_mode = "";
    case (c)
      "A", "B", "C", "D", "E", "F": super.run_named(c, i);
      // 16-entry rings, 5 jobs; the queue disabled, 3 jobs posted (entries 5..7, not
      // fetched); both rings shrunk in place to 8 entries: DR_PROD back to 5, the three never
      // fetched; two jobs over their entries, then six more around both rings.
      "H": begin
        hold_mode = "disabled";
        run_case(c, i, 4, 4, 4, 4, 5, 3, 1'b1, 3, 1'b1, 3, 1'b1, 2, 6);
      end
      // 8-entry descriptor and 4-entry completion rings, 2 jobs, a third in flight; new 4-
      // and 2-entry rings at new bases once it has completed (DR_CONS 3, CR_PROD 3 mod 2).
      "I": begin
        hold_mode = "inflight";
        run_case(c, i, 3, 2, 3, 2, 2, 1, 1'b1, 2, 1'b1, 1, 1'b0, 1, 4);
      end
      default: jice_tb_log::error($sformatf("+CASES: no case %s with the driver", c));
    endcase
  endtask

  virtual task body();
    super.body();
    jice_tb_log::info(drv.summary());
    jice_tb_log::info($sformatf("driver: %0d completions taken by jice_cpl_poll", n_taken));
    if (n_taken == 0 || drv.n_to_mem == 0 || drv.n_to_host == 0) begin
      jice_tb_log::error(
          "the driver took no completion, or no memory passed between it and the engine");
    end
  endtask

endclass : jice_test_drv_ring
