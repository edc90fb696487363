// jice_test_cmac_err: errors, checks, flush and zeroize of AES-CMAC jobs ("Memory and record
//                     formats", "CMAC descriptor (ALG 1)", "During the job"; "AES-CMAC in
//                     the chain unit", "Ends of a CMAC chain").
// Function: 1. a read error on each beat: of the message of a generate, and of the message
//              and of the expected MAC of a verify whose source SG list puts the MAC in its own
//              segment (one job per beat index the field can occupy on the bus, buffers at
//              random byte alignments, a layout drawn again until the field has that beat),
//              and of the source SG list of a generate and of a verify (one job per list
//              beat); SLVERR and DECERR in turn; each ends RD_SLVERR or RD_DECERR with phase
//              PLD, ETAG or SG, BYTES 0 and nothing written, and the memory must have answered
//              the beat with the error;
//           2. every CMAC check at dispatch of the formats page, each alone: DESC_MALFORMED,
//              phase DISPATCH, no access to any buffer of the job; source SG lists that do not
//              add up to the source total (short, or with a trailing non-empty entry):
//              SG_MISMATCH, phase SG, nothing written;
//           3. usage violations both ways (a CMAC job on a GCM context, a GCM job on a CMAC
//              context) and the CMAC policy (ALLOW_ENC for generate, ALLOW_DEC for verify,
//              the queue's ALLOW_QUEUE bit): POLICY_DENIED, next to jobs of the same
//              contexts that the policy allows;
//           4. stop and flush of a queue with long CMAC jobs open (the read of one message
//              byte of its first job held by the memory until the flush is written): every
//              job in flight completes clean or ABORTED (phase NONE), the held one ABORTED,
//              the jobs never dispatched have no completion and an untouched MAC destination;
//              the queue runs CMAC jobs again after it;
//           5. zeroize of a CMAC context with jobs of it queued on every queue (the read of one
//              message byte held until the zeroize has been presented): each ends clean, or
//              CTX_INVALID with phase NONE and no MAC (in flight), or CTX_INVALID at dispatch;
//              jobs posted after the zeroize end CTX_INVALID;
//           throughout 3 to 5, GCM and CMAC jobs of other contexts on the other queues, each
//           checked clean: every error ends its own job only.
class jice_test_cmac_err extends jice_test_cmac_base;

  bit          gen_stop;
  int unsigned bg_gcm   [$];
  int unsigned bg_cmac;
  int unsigned n_bg;

  function new(string n, jice_env e);
    super.new(n, e);
    n_bg = 0;
  endfunction

  // Background jobs on every queue but qx (none excluded when qx < 0), GCM on the GCM
  // contexts of bg_gcm and CMAC on bg_cmac, until gen_stop.
  task background(int qx);
    int unsigned  qs[$];
    int unsigned  q;
    jice_job_spec s;
    for (int unsigned k = 0; k < cfg.num_queues; k++) if (int'(k) != qx) qs.push_back(k);
    while (!gen_stop) begin
      if (env.outstanding() < 24) begin
        q = qs[$urandom_range(qs.size()-1, 0)];
        if ($urandom_range(1, 0) == 0) begin
          s = env.gen.cmac_spec(
              q,
              bg_cmac,
              dir_e'($urandom_range(
                  1, 0
              )),
              $urandom_range(
                  300, 0
              ),
              $urandom_range(
                  16, 4)
          );
          s.label = "background cmac";
          void'(env.build_submit(s));
        end else begin
          env.gen.ctx_pool = bg_gcm;
          s = env.gen.rand_spec(q);
          env.gen.ctx_pool = {};
          s.label = "background gcm";
          void'(env.build_submit(s));
        end
        n_bg++;
        // Paced: one background job every few cycles at most.
        repeat (4) @(posedge env.ctl.clk);
      end else repeat (16) @(posedge env.ctl.clk);
    end
  endtask

  // The byte address of the first byte of field segment seg that lies in bus beat b of it.
  function longint unsigned beat_byte(sg_t seg, int unsigned b);
    longint unsigned first;
    first = seg.addr % 64'(cfg.axi_bytes);
    return (b == 0) ? seg.addr : seg.addr - first + 64'(b * cfg.axi_bytes);
  endfunction

  function int unsigned beats_of(sg_t seg);
    return int'(((seg.addr % 64'(cfg.axi_bytes)) + 64'(seg.len) + 64'(cfg.axi_bytes) - 1) /
                64'(cfg.axi_bytes));
  endfunction

  // A CMAC job of n message bytes and a MAC of tl bytes (verify: the MAC in its own SG
  // segment) whose source field fld (0 message, 1 MAC) spans at least min_beats bus beats;
  // null when 32 layouts drawn do not give it.
  function jice_job build_beats(dir_e d, int unsigned c, int unsigned n, int unsigned tl,
                                int unsigned fld, int unsigned min_beats);
    jice_job_spec s;
    jice_job      j;
    for (int k = 0; k < 32; k++) begin
      s = env.gen.cmac_spec(rand_q(), c, d, n, tl);
      if (d == DIR_DEC) s.src_seg_lens = '{n, tl};
      j = env.gen.build(s);
      if (fld < j.src_segs.size() && beats_of(j.src_segs[fld]) >= min_beats) return j;
    end
    return null;
  endfunction

  // 1. Read errors on each beat.
  task beat_errors(int unsigned c);
    jice_job            jobs [$];
    jice_job            j;
    jice_job_spec       s;
    logic         [1:0] resp;
    int unsigned        nb;
    int unsigned        n;
    int unsigned        tl;
    n  = 5 * cfg.axi_bytes + $urandom_range(cfg.axi_bytes - 1, 1);
    tl = $urandom_range(16, 4);
    // Message of a generate, contiguous; message and expected MAC of a verify whose SG list
    // puts the MAC in its own segment. Buffers at random byte alignments: beat b of a field
    // gets its error in a job whose field has more than b beats (a job is built again until
    // it has), so every beat index the field can have is hit.
    for (int di = 0; di < 2; di++) begin
      for (int unsigned fld = 0; fld < ((di == 0) ? 1 : 2); fld++) begin
        int unsigned flen;
        int unsigned bmax;
        phase_e      ph;
        flen = (fld == 0) ? n : tl;
        // The most beats flen bytes can span: starting at the last byte lane.
        bmax = (flen + 2 * cfg.axi_bytes - 2) / cfg.axi_bytes;
        ph   = (fld == 0) ? PH_PLD : PH_ETAG;
        for (int unsigned b = 0; b < bmax; b++) begin
          j = build_beats((di == 0) ? DIR_ENC : DIR_DEC, c, n, tl, fld, b + 1);
          if (j == null) begin
            jice_tb_log::info(
                $sformatf(
                "%s beat %0d of %0d bytes: no alignment drawn gives it", ph.name(), b, flen));
            continue;
          end
          resp = (b % 2 == di) ? AXI_SLVERR : AXI_DECERR;
          j.spec.label = $sformatf(
              "%s: %s read error, beat %0d of %0d",
              (di == 0) ? "generate" : "verify",
              (fld == 0) ? "message" : "expected-MAC",
              b,
              beats_of(
                  j.src_segs[fld]
              )
          );
          inject_at(j, ph, resp, beat_byte(j.src_segs[fld], b), j.spec.label);
          expect_err(j, resp, ph);
          jobs.push_back(j);
        end
      end
    end
    // The source SG list of a generate and of a verify: one job per list beat.
    for (int di = 0; di < 2; di++) begin
      for (int unsigned b = 0; b < 8; b++) begin
        s = env.gen.cmac_spec(rand_q(), c, (di == 0) ? DIR_ENC : DIR_DEC, 3 * 16 + 5, tl);
        s.src_sg_n = 3;
        s.zero_segs = 1'b0;
        j = env.gen.build(s);
        nb = (16 * j.src_segs.size() + cfg.axi_bytes - 1) / cfg.axi_bytes;
        if (b >= nb) break;
        resp = (b % 2 == 0) ? AXI_SLVERR : AXI_DECERR;
        j.spec.label =
            $sformatf("%s: SG list read error, beat %0d", (di == 0) ? "generate" : "verify", b);
        inject_at(j, PH_SG, resp, j.src_list + 64'(b * cfg.axi_bytes), j.spec.label);
        expect_err(j, resp, PH_SG);
        jobs.push_back(j);
      end
    end
    foreach (jobs[k]) begin
      env.submit(jobs[k]);
      n_cmac++;
    end
    env.wait_all();
    expect_answered(jobs);
    // The context still serves clean jobs.
    cmac_on(c, 4, "CMAC job after read errors");
    env.wait_all();
  endtask

  function void expect_err(jice_job j, logic [1:0] resp, phase_e ph);
    if (j.refs[0].status != jice_job_ref::rd_status(
            resp
        ) || j.refs[0].phase != ph || !j.refs[0].err_applied) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s predicted %s %s, intended %s",
                         j.describe(),
                         j.refs[0].status.name(),
                         j.refs[0].phase.name(),
                         ph.name()
                         ));
    end
  endfunction

  // 2. Every check at dispatch, alone.
  task desc_checks(int unsigned c);
    jice_job          j;
    jice_job          jobs[$];
    jice_axi_err_rule w   [$];
    jice_job_spec     s;
    string            what[$];
    for (int k = 0; k < 24; k++) begin
      s = env.gen.cmac_spec(rand_q(), c, (k % 2 == 0) ? DIR_ENC : DIR_DEC, 40, 8);
      if (k == 19 || k == 20) s.src_sg_n = 2;
      j = env.gen.build(s);
      case (k)
        0: j.desc.ctrl.iv_inline = 1'b1;
        1: j.desc.ctrl.aad_sg = 1'b1;
        2: j.desc.ctrl.dst_sg = 1'b1;
        3: j.desc.ctrl.iv_len = 7'd12;
        4: j.desc.aad_len = 32'd16;
        5: j.desc.sgcnt.aad_cnt = 10'd1;
        6: j.desc.sgcnt.dst_cnt = 10'd1;
        7: j.desc.iv_field[120] = 1'b1;
        8: j.desc.aad_ptr = j.desc.src_ptr;
        9: j.desc.ctrl.du_size = 2'd1;
        10: j.desc.ctrl.tag_len = 5'd3;
        11: j.desc.ctrl.tag_len = 5'd17;
        12: j.desc.dst_ptr = j.desc.src_ptr;  // verify with DSTPTR not zero
        13: j.desc.ctrl.rsvd23 = 1'b1;
        14: j.desc.sgcnt.rsvd = 2'd1;
        15: j.desc.pld_len[24] = 1'b1;
        16: j.desc.ctrl.ctx = 8'(cfg.num_ctx);
        17: j.desc.ctrl.src_sg = 1'b1;  // count 0, source total not zero
        18: j.desc.src_ptr[cfg.axi_addr_w] = 1'b1;
        19: j.desc.sgcnt.src_cnt = 10'd0;
        20: j.desc.src_ptr[63] = 1'b1;  // the list pointer above AXI_ADDR_W
        21: j.desc.ctrl.alg = 3'd5;
        22: j.desc.dst_ptr[cfg.axi_addr_w] = 1'b1;  // generate
        default: j.desc.ctrl.tag_len = 5'd0;
      endcase
      if (k == 12 && j.desc.ctrl.dir != DIR_DEC) j.desc.ctrl.dir = DIR_DEC;
      if (k == 16 && cfg.num_ctx >= 256) j.desc.ctrl.alg = 3'd6;  // no index above 255
      if (k == 22 && j.desc.ctrl.dir != DIR_ENC) j.desc.ctrl.dir = DIR_ENC;
      j.spec.label = $sformatf("check at dispatch %0d", k);
      env.gen.predict(j);
      expect_pred(j, ST_DESC_MALFORMED);
      if (j.refs[0].phase != PH_DISPATCH) begin
        jice_tb_log::error({"test construction: ", j.describe(), " not at DISPATCH"});
      end
      what.push_back(j.refs[0].reason);
      env.watch(j, w);
      env.submit(j);
      jobs.push_back(j);
      n_cmac++;
    end
    env.wait_all();
    foreach (w[k]) begin
      if (w[k].hits != 0) jice_tb_log::error({"malformed CMAC job accessed ", w[k].describe()});
      env.axi.remove_rule(w[k]);
    end
    // Source lists that do not add up: short by 3 bytes, or a trailing non-empty entry.
    for (int k = 0; k < 4; k++) begin
      int unsigned tot;
      s   = env.gen.cmac_spec(rand_q(), c, dir_e'(k % 2), 50, 8);
      tot = 50 + ((k % 2 == 1) ? 8 : 0);
      if (k < 2) s.src_seg_lens = '{20, tot - 23};
      else s.src_seg_lens = '{tot, 0, 5};
      void'(submit_cmac(
          s,
          ST_SG_MISMATCH,
          (k < 2) ? "short source list" : "source list with a trailing non-empty entry"
      ));
    end
    env.wait_all();
    foreach (what[k]) jice_tb_log::debug(1, {"checked: ", what[k]});
  endtask

  // 3. Usage and policy.
  task usage_checks(int unsigned c_cm, int unsigned c_g);
    int unsigned  c_ne;
    int unsigned  c_nd;
    int unsigned  c_nq;
    policy_t      p;
    jice_job_spec s;
    p = jice_ctx_table::allow_all();
    p.allow_enc = 1'b0;
    new_cmac(cfg.rand_ks(), c_ne, '0, p);
    p = jice_ctx_table::allow_all();
    p.allow_dec = 1'b0;
    new_cmac(cfg.rand_ks(), c_nd, '0, p);
    p = jice_ctx_table::allow_all();
    p.allow_queue[0] = 1'b0;
    new_cmac(cfg.rand_ks(), c_nq, '0, p);
    for (int r = 0; r < 2; r++) begin
      // A CMAC job on a GCM context; a GCM job on a CMAC context.
      s = env.gen.cmac_spec(rand_q(), c_g, dir_e'(r), 64, 16);
      void'(submit_cmac(s, ST_POLICY_DENIED, "CMAC job on a GCM context"));
      s = gcm_spec(c_cm, dir_e'(r), "GCM job on a CMAC context");
      s.qid = rand_q();
      void'(submit_cmac(s, ST_POLICY_DENIED, "GCM job on a CMAC context"));
      // The policy bits.
      void'(submit_cmac(
          env.gen.cmac_spec(
              rand_q(), c_ne, DIR_ENC, 48, 8
          ),
          ST_POLICY_DENIED,
          "generate without ALLOW_ENC"
      ));
      void'(submit_cmac(
          env.gen.cmac_spec(rand_q(), c_ne, DIR_DEC, 48, 8), ST_OK, "verify without ALLOW_ENC"
      ));
      void'(submit_cmac(
          env.gen.cmac_spec(
              rand_q(), c_nd, DIR_DEC, 48, 8
          ),
          ST_POLICY_DENIED,
          "verify without ALLOW_DEC"
      ));
      void'(submit_cmac(
          env.gen.cmac_spec(rand_q(), c_nd, DIR_ENC, 48, 8), ST_OK, "generate without ALLOW_DEC"
      ));
      void'(submit_cmac(
          env.gen.cmac_spec(
              0, c_nq, dir_e'(r), 48, 8
          ),
          ST_POLICY_DENIED,
          "CMAC job on a queue its policy leaves out"
      ));
      if (cfg.num_queues > 1) begin
        void'(submit_cmac(
            env.gen.cmac_spec(
                1, c_nq, dir_e'(r), 48, 8
            ),
            ST_OK,
            "CMAC job on a queue its policy allows"
        ));
      end
      // Jobs that the contexts serve, next to the refused ones.
      cmac_on(c_cm, 2, "CMAC job next to usage violations");
      gcm_on(c_g, 2, "GCM job next to usage violations");
    end
    wait_mine();  // background jobs run on
  endtask

  // 4. Stop and flush of a queue with CMAC jobs open.
  task flush_one(int unsigned qf, int unsigned c);
    jice_queue_seq    qs;
    jice_job_spec     s;
    jice_job          j;
    jice_job          held;
    jice_axi_err_rule hold;
    longint unsigned  a;
    int unsigned      p;
    int unsigned      dropped;
    qs = env.q[qf];
    for (int unsigned k = 0; k < 10; k++) begin
      s = env.gen.cmac_spec(qf, c, dir_e'(k % 2), 4096 + $urandom_range(4096, 0),
                            $urandom_range(16, 4));
      if (k % 3 == 1) s.src_sg_n = $urandom_range(4, 1);
      j = submit_cmac(s, ST_OK, "CMAC job on the flushed queue");
      if (k == 0) begin
        held = j;
        a = jice_env::seg_addr(j.src_segs, $urandom_range(s.pld.size() - 1, s.pld.size() / 4));
        hold = env.axi.add_hold($sformatf("job %0d message, held until the flush", j.id), a, a);
      end
    end
    stop_flush(qf, hold, "message");
    flush_records(qf, p);
    env.axi.remove_rule(hold);
    // Jobs never dispatched: no completion, the MAC destination untouched.
    dropped = flush_drop(qf, "MAC");
    expect_held_aborted(held);
    jice_tb_log::info($sformatf("queue %0d flushed: %0d CMAC jobs never dispatched", qf, dropped));
    qs.enable(1'b1);
    qs.resume();
    for (int unsigned k = 0; k < 4; k++) begin
      void'(submit_cmac(
          env.gen.cmac_spec(
              qf, c, dir_e'(k % 2), $urandom_range(300, 0), 16
          ),
          ST_OK,
          "CMAC job after the flush"
      ));
    end
    wait_mine();  // background jobs run on
  endtask

  // 5. Zeroize of a CMAC context with jobs of it queued.
  task zeroize_ctx(int unsigned cz);
    jice_job          jz     [$];
    jice_job          j;
    jice_job_spec     s;
    jice_axi_err_rule hold;
    jice_ctx_info_t   gone;
    longint unsigned  t0;
    longint unsigned  a;
    bit               done_z;
    int unsigned      n_ok;
    int unsigned      n_kill;
    int unsigned      n_disp;
    gone.valid = 1'b0;
    gone.key   = '0;
    gone.state = '0;
    gone.salt  = '0;
    for (int unsigned k = 0; k < 4 * cfg.num_queues && k < 16; k++) begin
      s = env.gen.cmac_spec(
          k % cfg.num_queues,
          cz,
          dir_e'(k % 2),
          (k < cfg.num_queues) ? 2048 + $urandom_range(
              2048, 0
          ) : $urandom_range(
              200, 0
          ),
          16
      );
      j = submit_cmac(s, ST_OK, "CMAC job of a context being zeroized");
      if (k == 0) begin
        a = jice_env::seg_addr(j.src_segs, s.pld.size() / 2);
        hold = env.axi.add_hold($sformatf("job %0d message, held over the zeroize", j.id), a, a);
      end
      jz.push_back(j);
    end
    t0 = env.ctl.cycle;
    while (hold.hits == 0 && env.ctl.cycle - t0 < 200_000) @(posedge env.ctl.clk);
    if (hold.hits == 0)
      jice_tb_log::error("the held message read of the zeroized context never came");
    // Every job of the context may now end killed in flight or refused at dispatch.
    foreach (jz[k]) begin
      if (jz[k].completed) continue;
      foreach (jz[k].refs[r]) jz[k].refs[r].allow_kill();
      // The second candidate's destination is the first's (the MAC at DSTPTR).
      env.gen.add_cand(jz[k], gone, -1);
    end
    done_z = 1'b0;
    fork
      begin
        env.zeroize(cz);
        done_z = 1'b1;
      end
    join_none
    repeat (2000) @(posedge env.ctl.clk);
    hold.holding = 1'b0;
    t0 = env.ctl.cycle;
    while (!done_z && env.ctl.cycle - t0 < 200_000) @(posedge env.ctl.clk);
    env.axi.remove_rule(hold);
    if (!done_z) jice_tb_log::error("zeroize of the CMAC context not answered");
    if (env.ctxs.get(cz).valid) jice_tb_log::error("the CMAC context is valid after its zeroize");
    // Jobs posted after the zeroize: CTX_INVALID at dispatch.
    for (int unsigned k = 0; k < 4; k++) begin
      void'(submit_cmac(
          env.gen.cmac_spec(
              rand_q(), cz, dir_e'(k % 2), 64, 16
          ),
          ST_CTX_INVALID,
          "CMAC job after its context's zeroize"
      ));
    end
    wait_mine();  // background jobs run on
    n_ok   = 0;
    n_kill = 0;
    n_disp = 0;
    foreach (jz[k]) begin
      if (!jz[k].completed) continue;
      if (jz[k].cpl.status == ST_OK || jz[k].cpl.status == ST_AUTH_FAIL) n_ok++;
      else if (jz[k].cpl.status == ST_CTX_INVALID && jz[k].cpl.err_phase == PH_NONE) n_kill++;
      else if (jz[k].cpl.status == ST_CTX_INVALID) n_disp++;
    end
    jice_tb_log::info($sformatf(
                      {
                        "zeroize of context %0d: %0d jobs clean, %0d killed in flight, %0d ",
                        "refused at dispatch"
                      },
                      cz,
                      n_ok,
                      n_kill,
                      n_disp
                      ));
    if (n_ok + n_kill + n_disp != jz.size()) begin
      jice_tb_log::error("a job of the zeroized context ended otherwise");
    end
  endtask

  virtual task body();
    int unsigned c_cm;
    int unsigned c_g;
    int unsigned cz;
    int unsigned qf;
    if (!require_cmac()) return;
    // Rings of 32 and 64 entries: the flushed queue takes all its jobs at once.
    bringup(2, 5, 6, 5, 6);
    keep_valid();
    env.ctxs.valid_list(bg_gcm);
    new_cmac(cfg.rand_ks(), bg_cmac);
    new_cmac(cfg.rand_ks(), c_cm);
    new_gcm(cfg.rand_ks(), c_g);
    env.phase_name = "cmac err: read errors on each beat";
    beat_errors(c_cm);
    env.phase_name = "cmac err: checks at dispatch";
    desc_checks(c_cm);
    env.phase_name = "cmac err: usage and policy";
    gen_stop = 1'b0;
    fork
      background(-1);
    join_none
    usage_checks(c_cm, c_g);
    gen_stop = 1'b1;
    env.wait_all();
    env.phase_name = "cmac err: flush";
    qf = rand_q();
    gen_stop = 1'b0;
    fork
      background(int'(qf));
    join_none
    env.axi.rd_lat = cfg.rd_lat + 30;
    flush_one(qf, c_cm);
    env.axi.rd_lat = cfg.rd_lat;
    gen_stop = 1'b1;
    env.wait_all();
    env.phase_name = "cmac err: zeroize";
    new_cmac(cfg.rand_ks(), cz);
    gen_stop = 1'b0;
    fork
      background(-1);
    join_none
    zeroize_ctx(cz);
    gen_stop = 1'b1;
    env.wait_all();
    expect_cmac_checked(n_cmac);
    jice_tb_log::info($sformatf("%0d CMAC jobs, %0d background jobs", n_cmac, n_bg));
  endtask

endclass : jice_test_cmac_err
