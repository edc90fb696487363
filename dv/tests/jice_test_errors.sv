// jice_test_errors: AXI SLVERR and DECERR at every job phase, one at a time, among good jobs.
// Function: for each phase (SG list, IV, AAD, payload, expected tag, data write, tag write)
//           and each response, one job with the error among good jobs on its queue and on the
//           others: the job's status and phase and its written output as the reference model
//           predicts, the injected error used, the later jobs correct (engine still ready).
//           Descriptor read errors and completion write errors halt only their queue: the
//           halt status and phase, the halt interrupt, DR_CONS stopped at the failed
//           descriptor (descriptor error) or CR_PROD frozen at the failed entry (completion
//           error), the other queues completing meanwhile; then software recovery and restart
//           (ENABLE low, then high) and the rest of the queue's jobs correct. After all
//           errors: random jobs, then tiny jobs back to back on one queue (both accumulator
//           slots in turn), all correct. The read error on the last beat of a job is
//           jice_test_err_last_beat.
class jice_test_errors extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // A spec on queue q with an access in phase ph.
  function jice_job_spec victim_spec(int unsigned q, phase_e ph);
    jice_job_spec s;
    bytes_t       pt;
    int unsigned  n;
    s = env.gen.rand_spec(q);
    n = 16 + $urandom_range(400, 0);
    case (ph)
      PH_SG: begin
        s.aad = jice_job_gen::rand_bytes(20 + $urandom_range(100, 0));
        s.aad_sg_n = $urandom_range(4, 1);
        s.src_sg_n = $urandom_range(4, 1);
        s.dst_sg_n = $urandom_range(4, 1);
        pt = jice_job_gen::rand_bytes(n);
      end
      PH_IV: begin
        s.iv_inline = 1'b0;
        pt = jice_job_gen::rand_bytes(n);
      end
      PH_AAD: begin
        s.aad = jice_job_gen::rand_bytes(1 + $urandom_range(300, 0));
        pt = jice_job_gen::rand_bytes(n);
      end
      PH_ETAG: begin
        pt = jice_job_gen::rand_bytes($urandom_range(300, 0));
        s.src_sg_n = 0;
      end
      PH_DATA_WR: pt = jice_job_gen::rand_bytes(600 + $urandom_range(400, 0));
      default: pt = jice_job_gen::rand_bytes(n);
    endcase
    if (ph == PH_ETAG || (ph inside {PH_PLD, PH_DATA_WR} && $urandom_range(1, 0) == 1)) begin
      env.gen.make_dec(s, pt);
    end else begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end
    if (ph == PH_ETAG) begin
      // The expected tag in a segment of its own, so that no payload byte shares its beat.
      s.src_seg_lens = {};
      s.src_seg_lens.push_back(s.pld.size());
      s.src_seg_lens.push_back(s.tag_len);
    end
    if (ph == PH_DATA_WR) begin
      s.dst_sg_n     = 0;
      s.dst_seg_lens = {};
    end
    s.label = $sformatf("error victim %s", ph.name());
    return s;
  endfunction

  task good_jobs(int unsigned n, int q = -1);
    for (int unsigned k = 0; k < n; k++) begin
      void'(env.build_submit(env.gen.rand_spec(q)));
    end
  endtask

  task check_used(jice_job j);
    if (j.rule == null) return;
    if (j.rule.hits == 0) begin
      jice_tb_log::error($sformatf(
                         "%s: injected %s never reached the bus", j.describe(), j.rule.describe()));
    end
  endtask

  // One error among good jobs; phases with no halt.
  task one_error(phase_e ph, logic [1:0] resp);
    jice_job     j;
    int unsigned q;
    q = $urandom_range(cfg.num_queues - 1, 0);
    good_jobs(3, q);
    good_jobs(4);
    j = env.gen.build(victim_spec(q, ph));
    if (!env.inject(j, ph, resp)) begin
      jice_tb_log::error($sformatf("%s: no access in phase %s", j.describe(), ph.name()));
    end
    if (j.refs[0].status == ST_OK || j.refs[0].phase != ph) begin
      jice_tb_log::error($sformatf(
                         "%s: prediction %s phase %s for an error in %s",
                         j.describe(),
                         j.refs[0].status.name(),
                         j.refs[0].phase.name(),
                         ph.name()
                         ));
    end
    env.submit(j);
    good_jobs(3, q);
    good_jobs(4);
    env.wait_all();
    check_used(j);
  endtask

  task wait_halted(int unsigned q, output logic [31:0] st);
    longint unsigned t0;
    t0 = env.ctl.cycle;
    forever begin
      env.regs.q_status(q, st);
      if (st[QSTAT_HALTED_BIT]) return;
      if (env.ctl.cycle - t0 > 200_000) begin
        jice_tb_log::error($sformatf("queue %0d not halted after the injected error", q));
        return;
      end
      repeat (40) @(posedge env.ctl.clk);
    end
  endtask

  // Waits until the queues other than q have nothing outstanding.
  task wait_others(int unsigned q);
    longint unsigned t0;
    int unsigned     n;
    t0 = env.ctl.cycle;
    forever begin
      n = 0;
      foreach (env.q[k]) if (k != q) n += env.q[k].outstanding();
      if (n == 0) return;
      if (env.ctl.cycle - t0 > 1_000_000) begin
        jice_tb_log::error($sformatf("other queues not done while queue %0d is halted", q));
        return;
      end
      repeat (32) @(posedge env.ctl.clk);
    end
  endtask

  task check_halt(int unsigned q, logic [31:0] st, status_e hs, phase_e hp);
    logic [31:0] v;
    if (st[QSTAT_HALT_STAT_LSB+:8] != 8'(hs) || st[QSTAT_HALT_PHASE_LSB+:4] != 4'(hp)) begin
      jice_tb_log::error($sformatf(
                         "queue %0d halted with status %0d phase %0d, expected %s %s",
                         q,
                         st[QSTAT_HALT_STAT_LSB+:8],
                         st[QSTAT_HALT_PHASE_LSB+:4],
                         hs.name(),
                         hp.name()
                         ));
    end
    env.regs.rd(REG_STATUS, v);
    if (!v[STATUS_HALTED_LSB+q]) begin
      jice_tb_log::error($sformatf("STATUS %h does not show queue %0d halted", v, q));
    end
  endtask

  task restart(int unsigned q);
    logic [31:0] st;
    longint unsigned t0;
    env.q[q].enable(1'b0);
    t0 = env.ctl.cycle;
    forever begin
      env.regs.q_status(q, st);
      if (!st[QSTAT_HALTED_BIT]) break;
      if (env.ctl.cycle - t0 > 100_000) begin
        jice_tb_log::error($sformatf("queue %0d still halted with ENABLE low", q));
        break;
      end
      repeat (40) @(posedge env.ctl.clk);
    end
    env.q[q].enable(1'b1);
  endtask

  // Descriptor read error: the queue halts before the job; after the restart the descriptor
  // is fetched again and the job runs clean.
  task desc_error(logic [1:0] resp);
    jice_job                j;
    jice_job_ref            r;
    int unsigned            q;
    logic            [31:0] st;
    logic            [31:0] v;
    longint unsigned        halts;
    bit                     ok;
    q = $urandom_range(cfg.num_queues - 1, 0);
    halts = env.q[q].n_halt_irq;
    good_jobs(2, q);
    j = env.gen.build(env.gen.rand_spec(q));
    r = new();
    r.predict(j.desc, q, j.cands[0], cfg.eng(), env.mem, '{PH_DESC, resp});
    j.inj = '{PH_DESC, resp};  // placed by the queue sequence; the prediction stays clean
    env.submit(j);
    good_jobs(3, q);
    good_jobs(6);
    wait_halted(q, st);
    check_halt(q, st, r.halt_status, r.halt_phase);
    wait_others(q);
    env.regs.wait_q_idle(q, 200_000, ok);
    env.regs.rd(env.regs.qaddr(q, Q_DR_CONS), v);
    if (v[15:0] != 16'(j.dr_idx)) begin
      jice_tb_log::error(
          $sformatf("queue %0d halted on descriptor %0d with DR_CONS %0d", q, j.dr_idx, v[15:0]));
    end
    repeat (200) @(posedge env.ctl.clk);
    if (env.q[q].n_halt_irq == halts) begin
      jice_tb_log::error($sformatf("queue %0d: no halt interrupt", q));
    end
    restart(q);
    env.wait_all();
    check_used(j);
  endtask

  // Completion write error: the queue halts after the job; the records of the jobs in
  // flight behind it are read by software, the entries cleared, and the queue restarted.
  task cpl_error(logic [1:0] resp);
    jice_job                j;
    jice_job                k;
    int unsigned            q;
    logic            [31:0] st;
    logic            [31:0] v;
    longint unsigned        halts;
    int unsigned            idx;
    int unsigned            n_after;
    bit                     ph;
    bit                     ok;
    jice_queue_seq          qs;
    q = $urandom_range(cfg.num_queues - 1, 0);
    qs = env.q[q];
    halts = qs.n_halt_irq;
    good_jobs(2, q);
    j = env.gen.build(env.gen.rand_spec(q));
    void'(env.inject(j, PH_CPL_WR, resp));
    env.submit(j);
    good_jobs(4, q);
    good_jobs(6);
    wait_halted(q, st);
    check_halt(q, st, j.refs[0].halt_status, j.refs[0].halt_phase);
    wait_others(q);
    env.regs.wait_q_idle(q, 200_000, ok);
    repeat (200) @(posedge env.ctl.clk);
    if (qs.n_halt_irq == halts) jice_tb_log::error($sformatf("queue %0d: no halt interrupt", q));
    // Software recovery: the poller waits at the failed entry.
    qs.quiesce();
    while (qs.inflight.size() > 0 && qs.inflight[0] != j) begin
      if (!qs.take_one()) break;
    end
    if (qs.inflight.size() == 0 || qs.inflight[0] != j) begin
      jice_tb_log::error($sformatf("queue %0d: %s not at the head after the halt", q, j.describe()
                         ));
      qs.resume();
      return;
    end
    env.regs.rd(env.regs.qaddr(q, Q_CR_PROD), v);
    if (v[15:0] != 16'(qs.cr_idx)) begin
      jice_tb_log::error($sformatf(
                         "queue %0d: CR_PROD %0d after a completion write error at entry %0d",
                         q,
                         v[15:0],
                         qs.cr_idx
                         ));
    end
    void'(qs.inflight.pop_front());
    void'(env.sb.check_job(j, '0, qs.cr_phase, 1'b0));
    env.axi.remove_rule(j.rule);
    qs.release_job(j);
    // Records written behind the failed one, in flight at the halt: checked, then cleared.
    idx     = (qs.cr_idx + 1) & qs.cr_mask();
    ph      = (idx == 0) ? ~qs.cr_phase : qs.cr_phase;
    n_after = 0;
    while (qs.inflight.size() > 0 && (env.mem.read_byte(
        qs.cr_addr(idx) + 11
    ) >> 7) == 8'(ph)) begin
      k = qs.inflight.pop_front();
      void'(env.sb.check_job(k, env.mem.read_cpl(qs.cr_addr(idx)), ph));
      qs.release_job(k);
      n_after++;
      idx = (idx + 1) & qs.cr_mask();
      if (idx == 0) ph = ~ph;
    end
    // Cleared as software leaves a consumed entry: its phase bit the one before the lap the
    // poller expects there (an all-zero entry would look written on an even lap).
    idx = qs.cr_idx;
    ph  = qs.cr_phase;
    for (int unsigned e = 0; e <= n_after; e++) begin
      cpl_t blank;
      blank       = '0;
      blank.phase = ~ph;
      env.mem.write_cpl(qs.cr_addr(idx), blank);
      idx = (idx + 1) & qs.cr_mask();
      if (idx == 0) ph = ~ph;
    end
    jice_tb_log::info($sformatf(
                      "queue %0d: completion write error, %0d completions behind it", q, n_after));
    // The failed entry and the ones behind it are written again after the restart.
    qs.cr_seq_next -= 1 + n_after;
    foreach (qs.inflight[i]) qs.inflight[i].cr_seq -= 1 + n_after;
    foreach (qs.pending[i]) qs.pending[i].cr_seq -= 1 + n_after;
    check_used(j);
    restart(q);
    qs.resume();
    env.wait_all();
  endtask

  virtual task body();
    phase_e       phases[$];
    logic   [1:0] resps [2];
    resps  = '{AXI_SLVERR, AXI_DECERR};
    phases = '{PH_SG, PH_IV, PH_AAD, PH_PLD, PH_ETAG, PH_DATA_WR, PH_TAG_WR};
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 4, 6, 4, 6);
    foreach (phases[p]) begin
      foreach (resps[r]) begin
        env.phase_name = $sformatf("errors: %s %0d", phases[p].name(), resps[r]);
        one_error(phases[p], resps[r]);
      end
    end
    foreach (resps[r]) begin
      env.phase_name = $sformatf("errors: descriptor read %0d", resps[r]);
      desc_error(resps[r]);
      env.phase_name = $sformatf("errors: completion write %0d", resps[r]);
      cpl_error(resps[r]);
    end
    env.phase_name = "errors: good jobs after the errors";
    good_jobs(40);
    env.wait_all();
    // Tiny jobs back to back on one queue: both accumulator slots of the look-aside channel
    // in turn, which a slot left busy by an error would stall or corrupt.
    env.phase_name = "errors: back-to-back tiny jobs after the errors";
    tiny_jobs(24);
    env.wait_all();
  endtask

  task tiny_jobs(int unsigned n);
    jice_job_spec s;
    int unsigned  q;
    q = $urandom_range(cfg.num_queues - 1, 0);
    for (int unsigned k = 0; k < n; k++) begin
      s = env.gen.rand_spec(q);
      s.aad = jice_job_gen::rand_bytes((k % 3 == 0) ? 0 : $urandom_range(20, 1));
      if (s.dir == DIR_DEC) env.gen.make_dec(s, jice_job_gen::rand_bytes((k % 2) * 16));
      else s.pld = jice_job_gen::rand_bytes((k % 2) * $urandom_range(16, 1));
      s.label = "tiny, after the errors";
      void'(env.build_submit(s));
    end
  endtask

endclass : jice_test_errors
