// jice_test_il_xpn: frames of contexts with extended packet numbers (GCM-AES-XPN) through the
//                   inline port: every frame of dv/tests/cases/macsec_xpn_vectors.txt (built
//                   and protected with scapy's MACsec layer by dv/tests/gen_macsec.py).
// Function: first every vector through the reference model alone, from the line's own
//           context with every key size allowed: egress, status, ICV, recovered PN, the PN
//           field after the frame and the PN threshold flag must be the file's. Then the
//           vectors of the configuration's key sizes in batches of up to 32 contexts
//           (slot_ctx() of jice_test_il_scapy), one context per vector: installed over the
//           key-load port with XPN, the line's SSCI and salt; attributes written through
//           the context attribute window; frames driven with random ingress gaps and egress
//           backpressure, each compared byte for byte, with the ICV and its last-beat status
//           and context, against the model and the file (the bench's prediction must also be
//           the file's); a transmit frame that passes is received back on its context with
//           the sideband PN[31:0] only (the recovery must give its PN, the clear frame must
//           come out). After each batch: the attributes read back (64-bit PNs) against the
//           model and the file's PN after the frame, CTX_STATUS VALID and XPN, the seven
//           statistics counters and the PN event FIFO. Vectors of a key size the
//           configuration lacks (AES-192 at body-controller) are checked at the model only
//           and counted in the log line. Fails unless every status of the file was flagged
//           as often as the file holds it, and unless at least one frame ran through the
//           port. +macsec_xpn_vectors=<path> selects another file.
class jice_test_il_xpn extends jice_test_il_scapy;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    jice_il_vectors v;
    string          path;
    int unsigned    batch;
    int unsigned    first;
    int unsigned    n_frames;
    int unsigned    n_back;
    int unsigned    n_skip;
    int unsigned    n_file   [int];
    int unsigned    run      [$];
    v = new();
    if (!$value$plusargs("macsec_xpn_vectors=%s", path)) begin
      path = "dv/tests/cases/macsec_xpn_vectors.txt";
    end
    if (!v.read(path, 1'b1)) return;
    n_frames = 0;
    n_back   = 0;
    n_skip   = 0;
    foreach (v.vec[k]) begin
      int st;
      model_check(v.vec[k]);
      if (!cfg.ks_ok(v.vec[k].ks)) begin
        n_skip++;
        continue;
      end
      run.push_back(k);
      st = int'(v.vec[k].status);
      if (n_file.exists(st)) n_file[st]++;
      else n_file[st] = 1;
    end
    if (run.size() == 0) begin
      jice_tb_log::error({"il_xpn: no vector of a key size the configuration has in ", path});
      return;
    end
    vector_port();
    batch = (cfg.num_ctx < MAX_BATCH) ? cfg.num_ctx : MAX_BATCH;
    first = 0;
    while (first < run.size()) begin
      int unsigned last;
      last = (first + batch < run.size()) ? first + batch : run.size();
      env.phase_name = $sformatf("il_xpn: vectors %0d..%0d of %0d", first + 1, last, run.size());
      run_xpn_batch(v, run, first, last, n_frames, n_back);
      first = last;
    end
    jice_tb_log::info($sformatf(
                      {
                        "il_xpn: %0d XPN vector frames and %0d round trips through the port; ",
                        "%0d vectors of a key size the configuration lacks checked at the ",
                        "model only; %0d vectors checked at the model; %s"
                      },
                      n_frames,
                      n_back,
                      n_skip,
                      v.vec.size(),
                      env.il_sb.summary()
                      ));
    env.il_expect_checked(n_frames + n_back);
    if (n_frames == 0) jice_tb_log::error("il_xpn: no frame ran through the port");
    if (env.il_sb.n_xpn < 64'(n_frames) + 64'(n_back)) begin
      jice_tb_log::error(
          $sformatf(
          "il_xpn: %0d frames checked as XPN frames, %0d sent", env.il_sb.n_xpn, n_frames + n_back
          ));
    end
    // Every frame is a vector or a round trip (OK): each status is flagged exactly as often
    // as the file's lines that ran hold it.
    foreach (n_file[st]) begin
      status_e         e;
      longint unsigned want;
      longint unsigned got;
      e    = status_e'(st);
      want = longint'(n_file[st]) + ((e == ST_OK) ? longint'(n_back) : 0);
      got  = env.il_sb.n_status.exists(st) ? env.il_sb.n_status[st] : 0;
      if (got != want) begin
        jice_tb_log::error($sformatf(
                           "il_xpn: %0d frames expected %s, %0d flagged so", want, e.name(), got));
      end
    end
    if (!n_file.exists(
            int'(ST_AUTH_FAIL)
        ) || !n_file.exists(
            int'(ST_REPLAY)
        ) || !n_file.exists(
            int'(ST_PN_INVALID)
        )) begin
      jice_tb_log::error("il_xpn: the vector file has no forged, replayed or PN-invalid frame");
    end
  endtask

  // The vector's own context (valid, its key, attributes, XPN with its SSCI and salt).
  static function jice_ctx_info_t vec_ctx(jice_il_vector x);
    jice_ctx_info_t vc;
    vc.valid          = 1'b1;
    vc.key            = jice_ctx_table::mask_key(jice_bytes::to_key(x.key), x.ks);
    vc.state          = x.ctx_state();
    vc.state.key_size = x.ks;
    vc.state.policy   = jice_ctx_table::allow_all();
    vc.state.has_key  = 1'b1;
    vc.state.xpn      = 1'b1;
    vc.salt           = x.salt_word();
    return vc;
  endfunction

  // The model's results for a vector against the file; what names the prediction. The ICV:
  // on transmit the egress's last 16 bytes, on receive the one the model computes, which a
  // frame that passes must have brought (the file's ICV is the received one).
  function void compare_model(jice_il_vector x, jice_macsec_ref m, string what);
    logic   [PN_W-1:0] pn_after;
    bytes_t            icv;
    bit                same_out;
    bit                same_icv;
    pn_after = (x.dir == DIR_ENC) ? m.state.tx_pn : m.state.rx_next_pn;
    if (x.dir == DIR_ENC) begin
      icv = jice_macsec_ref::slice(m.out, (m.out.size() > 16) ? m.out.size() - 16 : 0, 16);
    end else begin
      icv = (m.status == ST_OK) ? m.icv : x.icv;
    end
    same_out = jice_bytes::equal(m.out, x.egress);
    same_icv = jice_bytes::equal(icv, x.icv);
    if (same_out && same_icv && m.status == x.status && m.xpn && m.pn_full === x.rec_pn &&
        pn_after === x.state_pn && m.pn_event == x.pn_flag) begin
      return;
    end
    jice_tb_log::error($sformatf(
                       {
                         "%s: %s gives %s, egress %0d bytes (equal %0d), ICV %s, XPN %0d, ",
                         "PN %h, PN after %h, PN flag %0d; file %s, %0d bytes, ICV %s, PN %h, ",
                         "PN after %h, PN flag %0d (%s)"
                       },
                       x.describe(),
                       what,
                       m.status.name(),
                       m.out.size(),
                       same_out,
                       jice_bytes::to_hex(
                           icv
                       ),
                       m.xpn,
                       m.pn_full,
                       pn_after,
                       m.pn_event,
                       x.status.name(),
                       x.egress.size(),
                       jice_bytes::to_hex(
                           x.icv
                       ),
                       x.rec_pn,
                       x.state_pn,
                       x.pn_flag,
                       m.reason
                       ));
  endfunction

  // The model alone on a vector, every key size allowed (the file against the model in
  // every configuration).
  function void model_check(jice_il_vector x);
    jice_macsec_ref m;
    jice_eng_cfg_t  ecfg;
    ecfg         = cfg.eng();
    ecfg.ks_mask = '1;
    m            = new();
    m.process(x.ingress, x.sideband(0), vec_ctx(x), ecfg);
    compare_model(x, m, "the model");
  endfunction

  // Install of context c with XPN, the vector's key, SSCI and salt; DONE expected.
  task install_xpn(int unsigned c, jice_il_vector x);
    krsp_e           st;
    longint unsigned t;
    policy_t         pol;
    pol = jice_ctx_table::allow_all();
    env.key.run_cmd(KCMD_INSTALL, c, x.ks, jice_bytes::to_key(x.key), pol, st, t, 1'b1,
                    x.salt_word());
    env.cov.sample_key(KCMD_INSTALL, st);
    if (st != KRSP_DONE) begin
      jice_tb_log::error($sformatf("%s: XPN install of context %0d: %s", x.describe(), c, st.name()
                         ));
      return;
    end
    env.ctxs.installed(c, x.ks, jice_bytes::to_key(x.key), pol, 1'b1, x.salt_word());
  endtask

  task run_xpn_batch(jice_il_vectors v, int unsigned run[$], int unsigned first, int unsigned last,
                     inout int unsigned n_frames, inout int unsigned n_back);
    int unsigned          batch;
    int unsigned          c;
    jice_il_vector        x;
    jice_il_frame         f;
    jice_il_frame         b;
    il_sideband_t         s;
    ctx_state_t           got;
    logic          [31:0] cst;
    bit                   ok;
    batch = (cfg.num_ctx < MAX_BATCH) ? cfg.num_ctx : MAX_BATCH;
    for (int unsigned k = first; k < last; k++) begin
      x = v.vec[run[k]];
      c = slot_ctx(k - first, batch);
      install_xpn(c, x);
      env.il_seq.write_attrs(c, x.ctx_state());
    end
    for (int unsigned k = first; k < last; k++) begin
      x            = v.vec[run[k]];
      c            = slot_ctx(k - first, batch);
      s            = x.sideband(c);
      f            = env.il_seq.build(x.ingress, s, x.name);
      f.has_exp    = 1'b1;
      f.exp_out    = x.egress;
      f.exp_status = x.status;
      compare_model(x, f.pred[0], "the bench's prediction");
      env.il_seq.submit(f);
      n_frames++;
      // Round trip: the protected frame received back on its context, the sideband with
      // the SecTAG PN only; the line's receive state recovers the transmitted PN.
      if (x.dir == DIR_ENC && x.status == ST_OK) begin
        s.dir        = DIR_DEC;
        s.pn         = {{(PN_W - PN32_W) {1'b0}}, x.pn[PN32_W-1:0]};
        b            = env.il_seq.build(x.egress, s, {x.name, "-back"});
        b.has_exp    = 1'b1;
        b.exp_out    = x.ingress;
        b.exp_status = ST_OK;
        if (b.pred[0].status != ST_OK || b.pred[0].pn_full !== x.pn) begin
          jice_tb_log::error($sformatf(
                             "%s: received back, the model gives %s with PN %h, sent %h",
                             x.describe(),
                             b.pred[0].status.name(),
                             b.pred[0].pn_full,
                             x.pn
                             ));
        end
        env.il_seq.submit(b);
        n_back++;
      end
    end
    env.il_seq.wait_done();
    for (int unsigned k = first; k < last; k++) begin
      x = v.vec[run[k]];
      c = slot_ctx(k - first, batch);
      env.il_seq.read_attrs(c, got, cst);
      ok = env.il_seq.attrs_equal(c, got, {"after ", x.describe()});
      if (!cst[CTXST_VALID_BIT] || !cst[jice_il_seq::CTX_STATUS_XPN_BIT]) begin
        jice_tb_log::error($sformatf("%s: CTX_STATUS %h, VALID and XPN expected", x.describe(), cst
                           ));
      end
      check_state_pn(x, got);
    end
    env.il_sb.check_stats($sformatf("after XPN vectors %0d..%0d", first + 1, last));
    env.il_sb.check_pn_events($sformatf("after XPN vectors %0d..%0d", first + 1, last));
  endtask

endclass : jice_test_il_xpn
