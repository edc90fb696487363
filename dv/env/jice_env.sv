// jice_env: environment of the top-level bench.
// Function: builds and connects the agents (AXI4 memory, APB master, key-load driver,
//           AXI4-Stream master and slave), the sparse memory, the address allocator, the
//           context table, the job generator, the register and interrupt sequences, one
//           queue sequence per configured queue, the scoreboard and the coverage; starts them;
//           brings the engine out of reset; offers the operations the tests are written in
//           (install keys, set up queues, submit jobs, inject errors, wait, final checks) and
//           runs the watchdog: TEST FAILED after stall_cycles core cycles without progress
//           (an AXI, key-port or stream handshake, a completion, a checked frame, or an APB
//           transfer while no job is outstanding) or after max_cycles in all.
class jice_env;

  jice_tb_cfg            cfg;
  virtual jice_tb_ctl_if ctl;
  jice_mem_model         mem;
  jice_addr_alloc        alloc;
  jice_ctx_table         ctxs;
  jice_axi_mem_agent     axi;
  jice_apb_master        apb;
  jice_key_driver        key;
  jice_axis_master       axis_m;
  jice_axis_slave        axis_s;
  jice_reg_seq           regs;
  jice_irq_seq           irq;
  jice_scoreboard        sb;
  jice_coverage          cov;
  jice_job_gen           gen;
  jice_queue_seq         q              [$];
  jice_il_scoreboard     il_sb;
  jice_il_seq            il_seq;
  string                 phase_name;
  bit                    queues_running;
  longint unsigned       last_progress;

  function new(jice_tb_cfg c, virtual jice_tb_ctl_if ctl_i, virtual jice_tb_axi_if axi_i,
               virtual jice_tb_apb_if apb_i, virtual jice_tb_key_if key_i,
               virtual jice_tb_axis_if axis_in_i, virtual jice_tb_axis_if axis_out_i);
    cfg     = c;
    ctl     = ctl_i;
    mem     = new(8'h00);
    alloc   = new(c.axi_addr_w);
    ctxs    = new();
    axi     = new(c, axi_i, mem);
    apb     = new(apb_i, ctl_i);
    key     = new(c, key_i);
    axis_m  = new(c, axis_in_i);
    axis_s  = new(c, axis_out_i);
    regs    = new(c, apb, ctl_i);
    irq     = new(c, regs, ctl_i);
    cov     = new(c.lanes);
    sb      = new(c, mem, cov);
    sb.ctxs = ctxs;
    gen     = new(c, mem, alloc, ctxs);
    axi.obs = sb;
    il_sb   = new(c, ctl_i, axis_s, regs);
    il_seq  = new(c, ctl_i, regs, axis_m, axis_s, il_sb, ctxs);
    for (int unsigned k = 0; k < c.num_queues; k++) begin
      jice_queue_seq s;
      s = new(k, c, mem, regs, sb, alloc, axi, ctl_i);
      q.push_back(s);
      irq.queues.push_back(s);
    end
    phase_name     = "start";
    queues_running = 1'b0;
    last_progress  = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Start, reset, watchdog
  // ---------------------------------------------------------------------------------------
  task start();
    jice_tb_log::info({"configuration ", cfg.describe()});
    fork
      axi.run();
      apb.run();
      key.monitor();
      axis_m.monitor();
      axis_s.run();
      irq.run();
      il_seq.run();
      il_sb.run();
      watchdog();
    join_none
  endtask

  function int unsigned outstanding();
    int unsigned n;
    n = 0;
    foreach (q[k]) n += q[k].outstanding();
    return n;
  endfunction

  task watchdog();
    longint unsigned last_axi;
    longint unsigned last_key;
    longint unsigned last_chk;
    longint unsigned last_apb;
    longint unsigned last_il;
    longint unsigned il_now;
    forever begin
      @(posedge ctl.clk);
      il_now = axis_m.n_beats + axis_s.n_beats + il_sb.n_checked;
      if (axi.last_activity != last_axi || key.last_activity != last_key ||
          sb.n_checked != last_chk || il_now != last_il ||
          (outstanding() == 0 && apb.n_xfers != last_apb)) begin
        last_progress = ctl.cycle;
      end
      last_il  = il_now;
      last_axi = axi.last_activity;
      last_key = key.last_activity;
      last_chk = sb.n_checked;
      last_apb = apb.n_xfers;
      if (ctl.rst_n === 1'b1 && $isunknown(ctl.irq)) begin
        jice_tb_log::error("irq_o unknown out of reset");
      end
      if (ctl.cycle - last_progress > cfg.stall_cycles) begin
        fail_now($sformatf(
                 "watchdog: no progress for %0d cycles in %s (%0d jobs outstanding)",
                 cfg.stall_cycles,
                 phase_name,
                 outstanding()
                 ));
      end
      if (ctl.cycle > cfg.max_cycles) begin
        fail_now($sformatf(
                 "watchdog: overall limit of %0d cycles reached in %s", cfg.max_cycles, phase_name
                 ));
      end
    end
  endtask

  function void fail_now(string why);
    jice_tb_log::info(sb.summary());
    if (il_seq.used) begin
      jice_tb_log::info(il_sb.summary());
      if (il_sb.exp.size() > 0) jice_tb_log::info({"  oldest frame: ", il_sb.exp[0].describe()});
    end
    foreach (q[k]) begin
      if (q[k].outstanding() > 0) begin
        jice_tb_log::info($sformatf(
                          "queue %0d: %0d pending, %0d in flight, next completion %0d",
                          k,
                          q[k].pending.size(),
                          q[k].inflight.size(),
                          q[k].cr_idx
                          ));
        if (q[k].inflight.size() > 0) jice_tb_log::info({"  head: ", q[k].inflight[0].describe()});
      end
    end
    $display("TEST FAILED: %s", why);
    $fatal(1, why);
  endfunction

  // Both resets released (APB first), then the context store's reset initialization waited
  // for.
  task power_up();
    phase_name = "power-up";
    // tb_top asserts both resets at time 0.
    repeat (4) @(posedge ctl.pclk);
    @(negedge ctl.pclk);
    ctl.presetn = 1'b1;
    repeat (20) @(posedge ctl.clk);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    repeat (10) @(posedge ctl.clk);
    regs.wait_key_idle(200_000);
    // CFG2 as the engine reports it, for the log; the bench's algorithm flags are the
    // configuration's parameters (top_regs compares CFG2 with them).
    begin
      logic [31:0] v;
      regs.rd(REG_CFG2, v);
      jice_tb_log::info($sformatf(
                        "CFG2 %h: CMAC_EN %0d (configuration %0d)",
                        v,
                        v[jice_reg_pkg::CFG2_CMAC_EN_BIT],
                        cfg.cmac_en
                        ));
    end
  endtask

  // Core reset in the middle of whatever runs. Every job of the bench is dropped; contexts
  // become invalid; queues must be set up again. With hold_apb the APB is held for the reset
  // (no transfer in progress); without it a transfer the caller started may cross the reset.
  task core_reset(int unsigned cycles, bit hold_apb = 1'b1);
    foreach (q[k]) q[k].quiesce();
    irq.active = 1'b0;
    while (irq.busy) @(posedge ctl.clk);
    if (hold_apb) apb.lock.get(1);
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    repeat (cycles) @(posedge ctl.clk);
    foreach (q[k]) begin
      q[k].reset_state();
      q[k].configured = 1'b0;
    end
    sb.clear_allowed();
    sb.clear_rings();
    ctxs.clear();
    // Inline: frames in flight are lost, the attributes, counters and PN events cleared.
    il_seq.pending = {};
    il_seq.clear();
    il_sb.clear();
    axis_s.flush_partial();
    axi.rules = {};
    axi.clear_attr();
    @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    if (hold_apb) apb.lock.put(1);
    foreach (q[k]) q[k].resume();
    repeat (10) @(posedge ctl.clk);
    regs.wait_key_idle(200_000);
  endtask

  // ---------------------------------------------------------------------------------------
  // Keys
  // ---------------------------------------------------------------------------------------
  task install(int unsigned c, key_size_e ks, logic [255:0] k);
    install_pol(c, ks, k, jice_ctx_table::allow_all());
  endtask

  // xpn and salt: an install with extended packet numbers and its SSCI and salt (an install
  // with xpn clear stores a zero salt word, whatever salt carries).
  // usage: the context's usage (a key-encryption key for key import: USE_KEK; USE_XTS with
  // Key2 in key2).
  task install_pol(int unsigned c, key_size_e ks, logic [255:0] k, policy_t pol, bit xpn = 1'b0,
                   ctx_salt_t salt = '0, usage_e usage = USE_GCM, logic [255:0] key2 = '0);
    krsp_e st;
    longint unsigned t;
    key.run_cmd(KCMD_INSTALL, c, ks, k, pol, st, t, xpn, salt, usage, key2);
    cov.sample_key(KCMD_INSTALL, st);
    if (st == KRSP_DONE) ctxs.installed(c, ks, k, pol, xpn, salt, usage, key2);
  endtask

  // An XTS context: Key1 k1 (the key) and Key2 k2 of one size; the key-load port's response
  // is checked against the specification (BAD_KEY2 for Key1 = Key2, BAD_USAGE for AES-192
  // or without XTS_EN), and the table changes only on DONE. Returns the response.
  task install_xts(int unsigned c, key_size_e ks, logic [255:0] k1, logic [255:0] k2,
                   output krsp_e st, input policy_t pol = jice_ctx_table::allow_all());
    longint unsigned t;
    key.run_cmd(KCMD_INSTALL, c, ks, k1, pol, st, t, 1'b0, '0, USE_XTS, k2);
    cov.sample_key(KCMD_INSTALL, st);
    if (st == KRSP_DONE) ctxs.installed(c, ks, k1, pol, 1'b0, '0, USE_XTS, k2);
  endtask

  // A key-encryption key (usage KEK), every use allowed.
  task install_kek(int unsigned c, key_size_e ks, logic [255:0] k);
    install_pol(c, ks, k, jice_ctx_table::allow_all(), 1'b0, '0, USE_KEK);
  endtask

  // An install with extended packet numbers, every use allowed.
  task install_xpn(int unsigned c, key_size_e ks, logic [255:0] k, ctx_salt_t salt);
    install_pol(c, ks, k, jice_ctx_table::allow_all(), 1'b1, salt);
  endtask

  task zeroize(int unsigned c);
    krsp_e st;
    longint unsigned t;
    key.run_cmd(KCMD_ZEROIZE, c, KS_128, '0, '0, st, t);
    cov.sample_key(KCMD_ZEROIZE, st);
    if (st == KRSP_DONE) ctxs.zeroized(c);
  endtask

  task zeroize_all();
    krsp_e st;
    longint unsigned t;
    key.run_cmd(KCMD_ZEROIZE_ALL, 0, KS_128, '0, '0, st, t);
    cov.sample_key(KCMD_ZEROIZE_ALL, st);
    if (st == KRSP_DONE) ctxs.clear();
  endtask

  // Installs random keys on n contexts (indices spread over NUM_CTX), every key size of the
  // configuration in turn.
  task install_random(int unsigned n);
    int unsigned c;
    key_size_e   sizes[$];
    for (int k = 0; k < 3; k++) if (cfg.ks_ok(key_size_e'(k))) sizes.push_back(key_size_e'(k));
    for (int unsigned k = 0; k < n && k < cfg.num_ctx; k++) begin
      c = (n >= cfg.num_ctx) ? k : (k * (cfg.num_ctx / n) + $urandom_range(cfg.num_ctx / n - 1, 0));
      install(c, sizes[k%sizes.size()], jice_ctx_table::rand_key());
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Queues and jobs
  // ---------------------------------------------------------------------------------------
  // Sets up every queue: random ring sizes between the given log2 bounds, random weights,
  // AxPROT and AxCACHE; then starts the queue sequences and enables the engine.
  task setup_queues(int unsigned dr_min = 3, int unsigned dr_max = 6, int unsigned cr_min = 2,
                    int unsigned cr_max = 6);
    foreach (q[k]) begin
      q[k].setup($urandom_range(dr_max, dr_min), $urandom_range(cr_max, cr_min), $urandom_range(
                 15, 0), 3'($urandom), 4'($urandom));
    end
    start_queues();
  endtask

  // Starts the queue sequences (once).
  task run_queues();
    if (!queues_running) begin
      foreach (q[k]) q[k].run();
      queues_running = 1'b1;
    end
  endtask

  // Starts the queue sequences (once) and enables the engine.
  task start_queues();
    run_queues();
    regs.engine_enable(1'b1);
  endtask

  // Enables interrupts of every source and starts the handler.
  task irq_on();
    irq.set_enable(irq.all_sources());
    irq.active = 1'b1;
  endtask

  function void submit(jice_job j);
    sb.allow(j);
    q[j.qid()].pending.push_back(j);
  endfunction

  function jice_job build_submit(jice_job_spec s);
    jice_job j;
    j = gen.build(s);
    submit(j);
    return j;
  endfunction

  // Waits until every submitted job has its completion checked; error after max_cycles.
  task wait_all(longint unsigned max_cycles = 2_000_000);
    longint unsigned t0;
    t0 = ctl.cycle;
    while (outstanding() > 0) begin
      if (ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf(
                           "%0d jobs not completed after %0d cycles", outstanding(), max_cycles));
        return;
      end
      repeat (16) @(posedge ctl.clk);
    end
  endtask

  // Address of byte o of a field along its segments.
  static function longint unsigned seg_addr(sg_t segs[$], int unsigned o);
    int unsigned base;
    base = 0;
    foreach (segs[k]) begin
      if (o < base + segs[k].len) return segs[k].addr + 64'(o - base);
      base += segs[k].len;
    end
    return 0;
  endfunction

  // Injects a bus error into one phase of a job before its submission and re-predicts it.
  // which: for AAD/payload errors the byte offset in the field (-1: random); ignored
  // otherwise. Returns 0 when the phase has no access in the job.
  function bit inject(jice_job j, phase_e ph, logic [1:0] resp, int which = -1);
    int unsigned     n;
    int unsigned     o;
    longint unsigned a;
    longint unsigned lists_lo[$];
    longint unsigned lists_hi[$];
    int unsigned     pick;
    j.inj = '{ph, resp};
    case (ph)
      PH_DESC, PH_CPL_WR: ;  // placed by the queue sequence at submission
      PH_SG: begin
        if (j.desc.ctrl.aad_sg && j.desc.aad_len != 0) begin
          lists_lo.push_back(j.aad_list);
          lists_hi.push_back(j.aad_list + 64'(16 * j.aad_segs.size()) - 1);
        end
        if (j.desc.ctrl.src_sg && j.src_segs.size() > 0 && jice_job_ref::src_bytes(
                j.desc
            ) != 0) begin
          lists_lo.push_back(j.src_list);
          lists_hi.push_back(j.src_list + 64'(16 * j.src_segs.size()) - 1);
        end
        if (j.desc.ctrl.dst_sg && j.dst_segs.size() > 0 && jice_job_ref::dst_bytes(
                j.desc
            ) != 0) begin
          lists_lo.push_back(j.dst_list);
          lists_hi.push_back(j.dst_list + 64'(16 * j.dst_segs.size()) - 1);
        end
        if (lists_lo.size() == 0) return 1'b0;
        pick = $urandom_range(lists_lo.size() - 1, 0);
        j.rule = axi.add_rule($sformatf("job %0d SG list", j.id), 1'b0, lists_lo[pick],
                              lists_hi[pick], resp, 1);
      end
      PH_IV: begin
        if (j.desc.ctrl.iv_inline) return 1'b0;
        j.rule = axi.add_rule(
            $sformatf(
                "job %0d IV", j.id
            ),
            1'b0,
            j.iv_addr,
            j.iv_addr + 64'(j.desc.ctrl.iv_len) - 1,
            resp,
            1
        );
      end
      PH_AAD, PH_PLD: begin
        n = (ph == PH_AAD) ? int'(j.desc.aad_len[23:0]) : int'(j.desc.pld_len[23:0]);
        if (n == 0) return 1'b0;
        if (which < 0) o = $urandom_range(n - 1, 0);
        else o = (which >= int'(n)) ? n - 1 : which;
        if (ph == PH_AAD) a = seg_addr(j.aad_segs, o);
        else a = seg_addr(j.src_segs, o);
        j.rule =
            axi.add_rule($sformatf("job %0d %s byte %0d", j.id, ph.name(), o), 1'b0, a, a, resp, 1);
      end
      PH_ETAG: begin
        if (j.spec.dir != DIR_DEC || jice_job_ref::is_xts_desc(j.desc)) return 1'b0;
        o = int'(j.desc.pld_len[23:0]) + int'(j.desc.ctrl.tag_len) - 1;
        a = seg_addr(j.src_segs, o);
        j.rule = axi.add_rule($sformatf("job %0d expected tag", j.id), 1'b0, a, a, resp, 1);
      end
      PH_DATA_WR: begin
        if (j.desc.pld_len[23:0] == 0 || j.spec.is_cmac()) return 1'b0;
        a = seg_addr(j.dst_segs, 0);
        j.rule = axi.add_rule($sformatf("job %0d data write", j.id), 1'b1, a, a, resp, 1);
      end
      PH_BLOB: begin
        // which: the byte of the blob whose beat fails (-1: random).
        n = int'(j.desc.pld_len[23:0]);
        if (!jice_job_ref::is_import(j.desc) || n == 0) return 1'b0;
        if (which < 0) o = $urandom_range(n - 1, 0);
        else o = (which >= int'(n)) ? n - 1 : which;
        a = j.desc.src_ptr + 64'(o);
        j.rule = axi.add_rule($sformatf("job %0d blob byte %0d", j.id, o), 1'b0, a, a, resp, 1);
      end
      PH_TAG_WR: begin
        if (j.spec.dir != DIR_ENC || jice_job_ref::is_xts_desc(j.desc)) return 1'b0;
        // A CMAC job's destination holds the MAC only.
        a = seg_addr(j.dst_segs, j.spec.is_cmac() ? 0 : int'(j.desc.pld_len[23:0]));
        j.rule = axi.add_rule($sformatf("job %0d tag write", j.id), 1'b1, a, a, resp, 1);
      end
      default: return 1'b0;
    endcase
    gen.predict(j);
    return 1'b1;
  endfunction

  // Watch rules (no error) over every buffer of a job, reads and (when writes is set)
  // writes; for "no data access" checks (the first_hit_cycle of a read rule gives the first
  // read of its buffer).
  function void watch(jice_job j, ref jice_axi_err_rule w[$], input bit writes = 1'b1);
    foreach (j.alloc_lo[k]) begin
      w.push_back(axi.add_rule(
                  $sformatf(
                      "job %0d buffer %0d read", j.id, k
                  ),
                  1'b0,
                  j.alloc_lo[k],
                  j.alloc_hi[k],
                  AXI_OKAY,
                  0
                  ));
      if (writes) begin
        w.push_back(axi.add_rule(
                    $sformatf(
                        "job %0d buffer %0d write", j.id, k
                    ),
                    1'b1,
                    j.alloc_lo[k],
                    j.alloc_hi[k],
                    AXI_OKAY,
                    0
                    ));
      end
    end
  endfunction

  // The rules of watch() once their jobs have ended: an error for each one that saw an
  // access; every one removed.
  function void check_watched(jice_axi_err_rule w[$]);
    foreach (w[k]) begin
      if (w[k].hits != 0) begin
        jice_tb_log::error(
            $sformatf(
            "rule %s: %0d accesses to a job that must make none", w[k].describe(), w[k].hits));
      end
      axi.remove_rule(w[k]);
    end
  endfunction

  // An error when a burst fell outside every ring and job buffer the bench has registered
  // since the agent's count of such bursts read stray0.
  function void check_no_stray(longint unsigned stray0);
    if (axi.n_attr_unknown != stray0) begin
      jice_tb_log::error($sformatf(
                         "%0d AXI bursts outside every ring and job buffer (+verbose=1 lists them)",
                         axi.n_attr_unknown - stray0
                         ));
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------------------
  task final_checks();
    logic [31:0] v;
    phase_name = "final checks";
    wait_all();
    if (il_seq.used) il_seq.wait_done();
    // Let the last B responses, CR_PROD updates and coalescing timers settle.
    repeat (200) @(posedge ctl.clk);
    begin
      int unsigned t;
      t = 0;
      foreach (q[k]) if (q[k].coal_timer > t && q[k].coal_timer < 100_000) t = q[k].coal_timer;
      if (t > 0) repeat (t + 100) @(posedge ctl.clk);
    end
    while (irq.busy) @(posedge ctl.clk);
    foreach (q[k]) q[k].quiesce();
    foreach (q[k])
      if (q[k].cr_idx != q[k].cr_cons_written && q[k].configured) q[k].update_cr_cons();
    foreach (q[k]) q[k].check_final();
    regs.rd(REG_STATUS, v);
    if (!v[STATUS_IDLE_BIT])
      jice_tb_log::error($sformatf("STATUS %h: engine not idle at the end", v));
    if (v[STATUS_HALTED_LSB+:8] != 0)
      jice_tb_log::error($sformatf("STATUS %h: queue halted at the end", v));
    if (!axi.idle()) jice_tb_log::error("AXI transactions outstanding at the end");
    if (irq.active) check_irq_counts();
    if (il_seq.used) il_final_checks();
    jice_tb_log::info(sb.summary());
    jice_tb_log::info($sformatf(
                      "AXI: AxCACHE and AxPROT checked on %0d bursts, %0d outside every region",
                      axi.n_attr_checked,
                      axi.n_attr_unknown
                      ));
    jice_tb_log::info($sformatf(
                      {
                        "AXI: %0d AR, %0d R, %0d AW, %0d W, %0d B; %0d APB transfers; %0d key ",
                        "commands"
                      },
                      axi.n_ar,
                      axi.n_r,
                      axi.n_aw,
                      axi.n_w,
                      axi.n_b,
                      apb.n_xfers,
                      key.n_cmds
                      ));
  endtask

  // Inline port at the end of a test that used it: every submitted frame sent and checked
  // and no egress frame left over, then the statistics counters, the PN event FIFO and the
  // attributes of every context the bench knows, read back over APB.
  task il_final_checks();
    bit ok;
    il_seq.wait_done();
    repeat (100) @(posedge ctl.clk);
    if (axis_s.frames.size() > 0 || axis_s.cur.beats() > 0) begin
      jice_tb_log::error($sformatf(
                         "inline egress: %0d frames and %0d beats left over at the end",
                         axis_s.frames.size(),
                         axis_s.cur.beats()
                         ));
    end
    il_sb.check_stats("at the end");
    il_sb.check_pn_events("at the end");
    foreach (il_seq.attrs[c]) il_seq.check_attrs(c, "at the end", ok);
    jice_tb_log::info(il_sb.summary());
  endtask

  // Fails unless at least n inline frames were checked (an inline test that compared nothing
  // must not pass).
  function void il_expect_checked(int unsigned n);
    if (il_sb.n_checked < longint'(n)) begin
      jice_tb_log::error($sformatf("inline: %0d frames checked, %0d expected", il_sb.n_checked, n));
    end
  endfunction

  // Coalesced interrupts per queue: none without an IRQ-flagged completion; at least one when
  // the count threshold was reached or a timer runs; never more than such completions.
  function void check_irq_counts();
    int unsigned th;
    foreach (q[k]) begin
      if (!q[k].configured) continue;
      th = (q[k].coal_cnt == 0) ? 1 : q[k].coal_cnt;
      if (q[k].n_irq_cpl == 0 && q[k].n_irq != 0) begin
        jice_tb_log::error(
            $sformatf(
            "queue %0d: %0d completion interrupts with no IRQ-flagged completion", k, q[k].n_irq));
      end
      if ((q[k].n_irq_cpl >= longint'(th) || (q[k].coal_timer != 0 && q[k].n_irq_cpl > 0)) &&
          q[k].n_irq == 0) begin
        jice_tb_log::error($sformatf(
                           {
                             "queue %0d: %0d IRQ-flagged completions (count %0d, timer %0d) and ",
                             "no interrupt"
                           },
                           k,
                           q[k].n_irq_cpl,
                           q[k].coal_cnt,
                           q[k].coal_timer
                           ));
      end
      if (q[k].n_irq > q[k].n_irq_cpl) begin
        jice_tb_log::error($sformatf(
                           "queue %0d: %0d interrupts for %0d IRQ-flagged completions",
                           k,
                           q[k].n_irq,
                           q[k].n_irq_cpl
                           ));
      end
    end
  endfunction

endclass : jice_env
