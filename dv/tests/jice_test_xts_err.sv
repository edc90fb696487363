// jice_test_xts_err: AES-XTS errors, abort, zeroize and key refusal through jice_top.
// Function: needs a configuration with XTS_EN (cfg.xts_en): without it the test fails at
//           once, never skips. XTS contexts installed over the key-load port; then:
//           - Key1 = Key2: an XTS INSTALL whose Key2 equals its key (on an installed XTS
//             context, on a context never installed, and an AES-128 pair equal over the key
//             size with different bits below it) is refused with BAD_KEY2 (the key driver
//             checks every response against the specification) and changes nothing: the
//             jobs that follow use the old pair, or end CTX_INVALID; XTS-AES-192 is refused
//             (BAD_USAGE where AES-192 is built, else BAD_KEY_SIZE);
//           - read and write errors at each phase an XTS job has (source SG list, payload
//             beats: the first byte, a byte of the last unit's stealing pair, the last byte,
//             a random byte; the data write), SLVERR and DECERR, each job checked against the
//             model; an error of a phase XTS has no access in (IV, expected tag, tag write)
//             must not be injectable;
//           - zeroize of an XTS context with jobs of it in flight (one per queue, slow reads,
//             the zeroize issued once two are dispatched and running), jobs submitted during
//             its drain and after its response: by the read DMA's record of each job's
//             dispatch (cycle, status), a job dispatched with its pair ends with it (drain
//             interlock), one dispatched CTX_INVALID ends so and never at a take before the
//             zeroize could clear the valid flag; per queue never the pair after a
//             CTX_INVALID; at least one job in flight at the acceptance; then a new pair works;
//           - stop and flush of a queue (jice_test_flush) with long XTS jobs of several data
//             units, the read of one payload byte held in the middle of the first job until
//             the flush, so that it is aborted mid-unit, on two queues, with GCM jobs on the
//             other queues.
class jice_test_xts_err extends jice_test_flush;

  jice_test_xts x;  // the XTS set-up of top_xts (contexts, sizes, pairs)

  function new(string n, jice_env e);
    super.new(n, e);
    x = new(n, e);
  endfunction

  // The flushed queue's long jobs: XTS, 4..8 KiB, every unit size, both directions.
  virtual function jice_job_spec flush_spec(int unsigned qf);
    jice_job_spec s;
    du_size_e     du;
    du = du_size_e'($urandom_range(2, 0));
    s = env.gen.xts_spec(
        qf,
        x.xts_ctx[$urandom_range(
            x.xts_ctx.size()-1, 0
        )],
        dir_e'($urandom_range(
            1, 0
        )),
        jice_job_gen::rand_bytes(
            4096 + $urandom_range(4096, 0)
        ),
        jice_job_gen::rand_tweak(),
        du
    );
    if (du == DU_512 && (s.pld.size() % 512) != 0 && (s.pld.size() % 512) < 16) begin
      s.pld = jice_job_gen::rand_bytes(s.pld.size() + 16);
    end
    if (du == DU_4K && (s.pld.size() % 4096) != 0 && (s.pld.size() % 4096) < 16) begin
      s.pld = jice_job_gen::rand_bytes(s.pld.size() + 16);
    end
    s.label = "flushed queue, xts";
    return s;
  endfunction

  // Key1 = Key2 and XTS-AES-192 refused; nothing changed.
  task key_refusal();
    krsp_e                  st;
    logic           [255:0] k;
    int unsigned            c;
    int unsigned            spare;
    jice_ctx_info_t         prev;
    jice_job_spec           s;
    jice_job                j;
    c    = x.xts_ctx[0];
    prev = env.ctxs.get(c);
    k    = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), prev.state.key_size);
    env.install_xts(c, prev.state.key_size, k, k, st);
    if (st != KRSP_BAD_KEY2)
      jice_tb_log::error($sformatf("Key1 = Key2 on context %0d: %s", c, st.name()));
    if (cfg.ks_ok(KS_128)) begin
      env.install_xts(c, KS_128, k, {k[255:128], ~k[127:0]}, st);
      if (st != KRSP_BAD_KEY2) begin
        jice_tb_log::error($sformatf("AES-128 pair equal over the key size: %s", st.name()));
      end
    end
    env.install_xts(c, KS_192, k, ~k, st);
    if (st != (cfg.ks_ok(KS_192) ? KRSP_BAD_USAGE : KRSP_BAD_KEY_SIZE)) begin
      jice_tb_log::error($sformatf("XTS-AES-192 install: %s", st.name()));
    end
    if (env.ctxs.get(c).key != prev.key || env.ctxs.get(c).key2 != prev.key2) begin
      jice_tb_log::error("bench: the context table changed on a refused install");
    end
    // The old pair still serves the context.
    for (int unsigned k2 = 0; k2 < 6; k2++) begin
      s       = env.gen.rand_xts_spec();
      s.ctx   = c;
      s.label = "after a refused XTS install";
      j       = env.build_submit(s);
    end
    // A context never installed stays invalid.
    spare = cfg.num_ctx;
    do spare--; while (spare > 0 && env.ctxs.get(spare).valid);
    env.install_xts(spare, KS_256, k, k, st);
    if (st != (cfg.ks_ok(KS_256) ? KRSP_BAD_KEY2 : KRSP_BAD_KEY_SIZE)) begin
      jice_tb_log::error($sformatf("Key1 = Key2 on a context never installed: %s", st.name()));
    end
    for (int unsigned k2 = 0; k2 < 3; k2++) begin
      s       = env.gen.rand_xts_spec();
      s.ctx   = spare;
      s.label = "on a context refused its XTS install";
      j       = env.gen.build(s);
      if (j.refs[0].status != ST_CTX_INVALID) begin
        jice_tb_log::error($sformatf("%s: the model gives %s", j.describe(), j.refs[0].status.name()
                           ));
      end
      env.submit(j);
    end
    env.wait_all();
  endtask

  // An XTS job with one injected bus error of phase ph.
  task err_job(phase_e ph, logic [1:0] resp, int which);
    jice_job_spec s;
    jice_job      j;
    s = env.gen.rand_xts_spec();
    if (ph == PH_SG) begin
      if ($urandom_range(1, 0) == 1) s.src_sg_n = $urandom_range(5, 1);
      else s.dst_sg_n = $urandom_range(5, 1);
    end
    s.label = $sformatf("xts %s error", ph.name());
    j = env.gen.build(s);
    if (!env.inject(j, ph, resp, which)) begin
      jice_tb_log::error($sformatf("%s: no %s access to fail", j.describe(), ph.name()));
    end
    env.submit(j);
  endtask

  task errors();
    jice_job_spec s;
    jice_job      j;
    int unsigned  n;
    int           which;
    phase_e       none  [3];
    none = '{PH_IV, PH_ETAG, PH_TAG_WR};
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 4; k++) begin
        err_job(PH_SG, (r == 0) ? AXI_SLVERR : AXI_DECERR, -1);
        err_job(PH_DATA_WR, (r == 0) ? AXI_SLVERR : AXI_DECERR, -1);
      end
      for (int k = 0; k < 8; k++) begin
        // Payload: first byte, stealing pair, last byte, random.
        s = env.gen.rand_xts_spec();
        n = s.pld.size();
        case (k % 4)
          0: which = 0;
          1: which = (n >= 32) ? int'(16 * (n / 16) - 16 + $urandom_range(15, 0)) : int'(n - 1);
          2: which = int'(n - 1);
          default: which = -1;
        endcase
        s.label = "xts payload error";
        j = env.gen.build(s);
        if (!env.inject(j, PH_PLD, (r == 0) ? AXI_SLVERR : AXI_DECERR, which)) begin
          jice_tb_log::error($sformatf("%s: no payload access to fail", j.describe()));
        end
        env.submit(j);
      end
    end
    foreach (none[k]) begin
      s = env.gen.rand_xts_spec();
      j = env.gen.build(s);
      if (env.inject(j, none[k], AXI_SLVERR)) begin
        jice_tb_log::error(
            $sformatf("%s: a %s error was injected into an XTS job", j.describe(), none[k].name()));
      end
      j.inj = '{PH_NONE, AXI_OKAY};
      env.gen.predict(j);
      env.submit(j);
    end
    env.wait_all();
  endtask

  // Index of the read DMA's record of job j (the first with its destination pointer taken
  // since its doorbell; a freed buffer may serve a later job), or -1.
  function int disp_of(jice_job j);
    logic [63:0] m;
    m = (cfg.axi_addr_w >= 64) ? '1 : ((64'h1 << cfg.axi_addr_w) - 64'h1);
    foreach (jice_probe::rj_dst[k]) begin
      if (jice_probe::rj_cyc[k] >= j.doorbell_start &&
          (jice_probe::rj_dst[k] & m) == (j.desc.dst_ptr & m))
        return k;
    end
    return -1;
  endfunction

  // Jobs of l dispatched (taken by the read DMA) with status OK and not yet completed.
  function int unsigned n_in_flight(jice_job l[$]);
    int unsigned n;
    int          d;
    n = 0;
    foreach (l[k]) begin
      if (!l[k].submitted || l[k].completed) continue;
      d = disp_of(l[k]);
      if (d >= 0 && jice_probe::rj_st[d] == ST_OK) n++;
    end
    return n;
  endfunction

  // Zeroize of XTS context c with jobs of it in flight, queued and submitted during its
  // drain ("Drain interlock" of the context store; "End of an XTS chain" of the XTS unit):
  // a job dispatched before the zeroize cleared the context's valid flag completes with its
  // pair (the drain waits for it); a job dispatched after ends CTX_INVALID at dispatch.
  // Wave A, one long job per queue, is zeroized once at least two of its jobs are dispatched
  // and still running (slow reads keep them so); wave B is submitted during the zeroize,
  // wave C after its response. The read DMA's job port gives each job's dispatch cycle and
  // status; the scheduler takes a job at least 6 cycles before the read DMA ("Latency and
  // throughput" of the scheduler) and gives CTX_INVALID to takes from 3 cycles after the
  // zeroize's acceptance (check cycle, valid flop, take flag).
  task zeroize_queued();
    int unsigned             c;
    jice_ctx_info_t          inv;
    jice_job                 jl          [$];
    jice_job                 wa          [$];
    jice_job_spec            s;
    krsp_e                   st;
    logic            [255:0] k1;
    logic            [255:0] k2;
    bit                      inv_seen    [int unsigned];
    int unsigned             n_old;
    int unsigned             n_fly;
    int unsigned             n_inv_drain;
    int unsigned             rd_lat0;
    int unsigned             nb;
    int                      d;
    longint unsigned         t0;
    longint unsigned         acc;
    longint unsigned         rsp;
    longint unsigned         r;
    string                   w;
    status_e                 ds;
    status_e                 es;
    phase_e                  ep;
    c              = x.xts_ctx[x.xts_ctx.size()-1];
    inv            = env.ctxs.get(cfg.num_ctx);  // a context the table spare holds: invalid, zero
    rd_lat0        = env.axi.rd_lat;
    env.axi.rd_lat = cfg.rd_lat + 200;
    jice_probe::clear();
    jice_probe::rd_on = 1'b1;
    for (int unsigned k = 0; k < cfg.num_queues; k++) begin
      s       = env.gen.rand_xts_spec(k);
      s.ctx   = c;
      s.label = "in flight at a zeroize";
      wa.push_back(env.build_submit(s));
    end
    jl = wa;
    t0 = env.ctl.cycle;
    while (n_in_flight(wa) < 2 && env.ctl.cycle - t0 < 50_000) @(posedge env.ctl.clk);
    foreach (jl[k]) if (!jl[k].completed) env.gen.add_cand(jl[k], inv, -1);
    env.gen.extra_cand[c] = inv;
    env.gen.extra_tag[c] = -1;
    nb = 0;
    fork
      env.key.run_cmd(KCMD_ZEROIZE, c, KS_128, '0, '0, st, acc);
      begin
        // Wave B: while the zeroize waits for its drain.
        repeat (4) @(posedge env.ctl.clk);
        for (int unsigned k = 0; k < cfg.num_queues; k++) begin
          s       = env.gen.rand_xts_spec(k);
          s.ctx   = c;
          s.label = "submitted during a zeroize";
          jl.push_back(env.build_submit(s));
          nb++;
        end
      end
    join
    rsp = env.ctl.cycle;
    env.cov.sample_key(KCMD_ZEROIZE, st);
    if (st == KRSP_DONE) env.ctxs.zeroized(c);
    else jice_tb_log::error($sformatf("zeroize of XTS context %0d: %s", c, st.name()));
    env.gen.extra_cand.delete(c);
    env.gen.extra_tag.delete(c);
    x.xts_ctx.delete(x.xts_ctx.size() - 1);
    env.gen.xts_pool = x.xts_ctx;
    // Wave C, after the response: CTX_INVALID.
    for (int unsigned k = 0; k < 4; k++) begin
      s       = env.gen.rand_xts_spec();
      s.ctx   = c;
      s.label = "after a zeroize";
      jl.push_back(env.build_submit(s));
    end
    env.wait_all();
    env.axi.rd_lat = rd_lat0;
    jice_probe::rd_on = 1'b0;
    jice_tb_log::info(
        $sformatf(
        "zeroize of XTS context %0d: accepted in cycle %0d, response in cycle %0d", c, acc, rsp));
    // Each job's end against the rule, by its dispatch.
    n_old       = 0;
    n_fly       = 0;
    n_inv_drain = 0;
    foreach (jl[k]) begin
      if (!jl[k].completed) continue;
      d = disp_of(jl[k]);
      if (d < 0) begin
        jice_tb_log::error($sformatf("%s: no dispatch to the read DMA recorded", jl[k].describe()));
        continue;
      end
      r = jice_probe::rj_cyc[d];
      ds = jice_probe::rj_st[d];
      es = jl[k].cpl.status;
      ep = jl[k].cpl.err_phase;
      w = $sformatf(
          "%s: dispatched in cycle %0d (zeroize accepted %0d, response %0d) with %s",
          jl[k].describe(),
          r,
          acc,
          rsp,
          ds.name()
      );
      w = $sformatf("%s, ended %s phase %s", w, es.name(), ep.name());
      jice_tb_log::info(w);
      if (jice_probe::rj_st[d] == ST_OK) begin
        if (jl[k].cpl.status != ST_OK || jl[k].matched != 0) begin
          jice_tb_log::error(
              {w, ": dispatched with its pair, must complete with it (drain interlock)"});
        end
        if (r > rsp)
          jice_tb_log::error({w, ": dispatched with its pair after the zeroize response"});
        if (r < acc && jl[k].done_cycle > acc) n_fly++;
      end else if (jice_probe::rj_st[d] == ST_CTX_INVALID) begin
        if (jl[k].cpl.status != ST_CTX_INVALID) begin
          jice_tb_log::error({w, ": CTX_INVALID at dispatch, must end CTX_INVALID"});
        end
        if (r < acc + 9) begin
          jice_tb_log::error(
              {w, ": CTX_INVALID for a take before the zeroize cleared the valid flag"});
        end
        if (r < rsp) n_inv_drain++;
      end else begin
        jice_tb_log::error({w, ": unexpected status at dispatch"});
      end
    end
    // Per queue, never the pair after a CTX_INVALID.
    foreach (jl[k]) begin
      if (!jl[k].completed) continue;
      if (jl[k].cpl.status == ST_CTX_INVALID) inv_seen[jl[k].spec.qid] = 1'b1;
      else if (inv_seen.exists(jl[k].spec.qid)) begin
        jice_tb_log::error($sformatf(
                           "%s: ended %s after a CTX_INVALID of its queue",
                           jl[k].describe(),
                           status_e'(jl[k].cpl.status)
                           ));
      end else n_old++;
    end
    // The case this checks must have been created.
    if (n_fly == 0) begin
      jice_tb_log::error({
                         "zeroize with XTS jobs queued: no job dispatched with its pair ",
                         "before the zeroize and still in flight at it"
                         });
    end
    if (n_old == 0)
      jice_tb_log::error("zeroize with XTS jobs queued: no job drained with its pair");
    jice_tb_log::info($sformatf(
                      {
                        "zeroize of XTS context %0d: %0d jobs drained with the pair (%0d in ",
                        "flight at the acceptance), %0d CTX_INVALID at a dispatch during the ",
                        "drain, of %0d"
                      },
                      c,
                      n_old,
                      n_fly,
                      n_inv_drain,
                      jl.size()
                      ));
    if (jice_probe::zero_lat.size() > 0) begin
      jice_tb_log::info($sformatf(
                        "zeroize acceptance to its ZERO operation: %0d cycles",
                        jice_probe::zero_lat[jice_probe::zero_lat.size()-1]
                        ));
    end
    // A new pair on the context.
    x.rand_pair(env.ctxs.get(x.xts_ctx[0]).state.key_size, k1, k2);
    env.install_xts(c, env.ctxs.get(x.xts_ctx[0]).state.key_size, k1, k2, st);
    if (st == KRSP_DONE) begin
      x.xts_ctx.push_back(c);
      env.gen.xts_pool = x.xts_ctx;
      for (int unsigned k = 0; k < 4; k++) begin
        s       = env.gen.rand_xts_spec();
        s.ctx   = c;
        s.label = "after a re-install";
        void'(env.build_submit(s));
      end
    end else begin
      jice_tb_log::error($sformatf("XTS re-install of context %0d: %s", c, st.name()));
    end
    env.wait_all();
  endtask

  virtual task body();
    if (!x.need_xts()) return;
    x.xts_bringup(4);
    if (x.xts_ctx.size() < 2) begin
      jice_tb_log::error("fewer than two XTS contexts installed");
      return;
    end
    env.gen.max_pld = 2048;
    env.phase_name  = "xts_err: key refusal";
    key_refusal();
    env.phase_name = "xts_err: bus errors";
    errors();
    env.phase_name = "xts_err: zeroize with jobs queued";
    zeroize_queued();
    env.phase_name = "xts_err: flush";
    flush_rounds();
  endtask

endclass : jice_test_xts_err
