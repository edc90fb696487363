// jice_test_il_usage: inline frames and the context usage ("Memory and record formats",
//                     "Context usage"; "Inline stream unit", "Check stage and frame table";
//                     "Registers", "The context's usage in CTX_STATUS").
// Function: only a context of usage GCM serves inline frames. Frames of both directions and
//           every protection mode on two KEK contexts whose policy allows inline frames (one
//           installed over the key-load port with usage KEK, one made a KEK by a key import
//           that replaced its GCM key), mixed with good frames on GCM contexts (one of them
//           a key import's GCM target), with ingress gaps and egress backpressure, then
//           back to back at one beat per cycle:
//           - each KEK frame ends POLICY_DENIED on its last beat, its header kept, every later
//             byte zero and on transmit a zero ICV: the scoreboard compares it with the model
//             and with this test's own expectation written from that rule; the same frame
//             under a GCM context of the same key would pass (the model, usage set to GCM,
//             must give OK: so the usage alone refuses it), and its egress is not the one
//             that frame would give (no ciphertext, plaintext or ICV under the KEK leaves);
//           - the usage check ranks after CTX_INVALID and above the PN checks: PN 0, a
//             transmit PN not above the last one and a receive PN below the replay window on
//             a KEK context end POLICY_DENIED; bypass frames pass unchanged with no check;
//           - a refused frame changes no state (last transmitted PN, next PN read back) and
//             counts in IL_DROP (statistics against the model);
//           - the KEK contexts reinstalled with usage GCM and the same key: the very frames
//             that were refused (the same bytes and sideband words) pass; a context
//             reinstalled with usage KEK refuses frames again;
//           - CTX_STATUS after READ, the whole word from the context table: USAGE [9:8] 3 for a
//             KEK installed over the key-load port and for an imported KEK, 0 for a GCM
//             install, a GCM import target and after a reinstall with usage GCM, 0 (and VALID
//             0) after a zeroize of a KEK; bits [15:10] and [3:2] zero throughout.
class jice_test_il_usage extends jice_test_il_base;

  // CTX_STATUS fields ("Registers", "Context attribute window" and "The context's usage in
  // CTX_STATUS"), written here from the specification.
  localparam int unsigned ST_VALID_BIT = 0;
  localparam int unsigned ST_PENDING_BIT = 1;
  localparam int unsigned ST_KS_LSB = 4;
  localparam int unsigned ST_XPN_BIT = 6;
  localparam int unsigned ST_RX_EXH_BIT = 7;
  localparam int unsigned ST_USAGE_LSB = 8;
  localparam int unsigned ST_POLICY_LSB = 16;
  localparam int unsigned USAGE_GCM = 0;  // usage_e codes of "Context usage"
  localparam int unsigned USAGE_KEK = 3;

  int unsigned g1;  // GCM, key-load install
  int unsigned g2;  // GCM, key import target
  int unsigned k1;  // KEK, key-load install (also the KEK of the imports)
  int unsigned t1;  // GCM install, then a KEK by a key import
  int unsigned k2;  // KEK, zeroized
  jice_il_frame refused[$];
  jice_macsec_ref shadow[$];  // each refused frame under a GCM context of the same key
  logic [PN_W-1:0] kek_pn[int unsigned];  // next PN of a refused frame, per context
  int unsigned n_refused;
  int unsigned n_good;
  int unsigned n_bypass;
  int unsigned n_status_reads;

  function new(string n, jice_env e);
    super.new(n, e);
    n_refused      = 0;
    n_good         = 0;
    n_bypass       = 0;
    n_status_reads = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Expectations written from the specification
  // ---------------------------------------------------------------------------------------
  // CTX_STATUS of context c as the context table gives it: a valid context VALID, key size,
  // XPN, RX_EXH, USAGE and policy; an invalid one (never installed or zeroized) VALID 0 and
  // USAGE 0 (its other fields are not checked here). PENDING is 0 (no command in progress),
  // bits [3:2] and [15:10] are zero.
  function void status_exp(int unsigned c, output logic [31:0] exp, output logic [31:0] m);
    jice_ctx_info_t x;
    x = env.ctxs.get(c);
    exp = '0;
    m = (32'h1 << ST_VALID_BIT) | (32'h1 << ST_PENDING_BIT) | (32'h3 << 2) |
        (32'h3 << ST_USAGE_LSB) | (32'h3F << 10);
    if (x.valid) begin
      exp[ST_VALID_BIT]      = 1'b1;
      exp[ST_KS_LSB+:2]      = 2'(x.state.key_size);
      exp[ST_XPN_BIT]        = x.state.xpn;
      exp[ST_RX_EXH_BIT]     = env.ctxs.rx_exh(c);
      exp[ST_USAGE_LSB+:2]   = 2'(x.state.usage);
      exp[ST_POLICY_LSB+:16] = 16'(x.state.policy);
      m                      = '1;
    end
  endfunction

  // CTX_STATUS of c after a READ against the table, and its USAGE against the value the test
  // is written for (so a table that lost the usage cannot make the check pass).
  task check_status(int unsigned c, int unsigned usage, string what);
    logic [31:0] v;
    logic [31:0] exp;
    logic [31:0] m;
    env.il_seq.win_lock.get(1);
    env.regs.ctx_status(c, v);
    env.il_seq.win_lock.put(1);
    n_status_reads++;
    status_exp(c, exp, m);
    if (exp[ST_USAGE_LSB+:2] !== 2'(usage)) begin
      jice_tb_log::error($sformatf(
                         "test construction: context %0d %s: the table's usage is %0d, not %0d",
                         c,
                         what,
                         exp[ST_USAGE_LSB+:2],
                         usage
                         ));
    end
    if ((v & m) !== (exp & m)) begin
      jice_tb_log::error($sformatf(
                         "context %0d %s: CTX_STATUS %h, expected %h (mask %h; USAGE [9:8] %0d)",
                         c,
                         what,
                         v,
                         exp,
                         m,
                         usage
                         ));
    end else begin
      jice_tb_log::info(
          $sformatf("context %0d %s: CTX_STATUS %h (USAGE %0d)", c, what, v, v[ST_USAGE_LSB+:2]));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------
  // A frame on context c that the usage refuses: the model must give POLICY_DENIED, the
  // model with the usage set to GCM must give under_gcm (OK: only the usage refuses the
  // frame; a PN status: the usage check ranks above that PN check), and the scoreboard also
  // compares it with jice_il_gen::zeroed_egress().
  function jice_il_frame deny(int unsigned c, dir_e dir, ms_mode_e mode, logic [PN_W-1:0] pn,
                              string name, status_e under_gcm = ST_OK, int unsigned sec = 0);
    jice_il_frame   f;
    jice_ctx_info_t cx;
    jice_macsec_ref s;
    if (sec == 0) sec = $urandom_range(120, 8);
    cx = env.il_seq.ctx_info(c);
    f = env.il_seq.frame(c, dir, mode, $urandom_range(40, 0), rand_aad(), sec, pn,
                         jice_il_gen::FORGE_NONE, name);
    intend(f, ST_POLICY_DENIED);
    f.has_exp    = 1'b1;
    f.exp_out    = jice_il_gen::zeroed_egress(f.ingress, f.sb);
    f.exp_status = ST_POLICY_DENIED;
    cx.state.usage = USE_GCM;
    s = new();
    s.process(f.ingress, f.sb, cx, cfg.eng());
    if (s.status != under_gcm) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s under usage GCM gives %s (%s), not %s",
                         f.describe(),
                         s.status.name(),
                         s.reason,
                         under_gcm.name()
                         ));
    end
    refused.push_back(f);
    shadow.push_back(s);
    n_refused++;
    return f;
  endfunction

  // A frame that passes (GCM context, or bypass): the model must give OK.
  function jice_il_frame good(int unsigned c, dir_e dir, ms_mode_e mode, logic [PN_W-1:0] pn,
                              string name);
    jice_il_frame f;
    f = env.il_seq.frame(
        c,
        dir,
        mode,
        $urandom_range(
            40, 0
        ),
        rand_aad(),
        $urandom_range(
            120, 1
        ),
        pn,
        jice_il_gen::FORGE_NONE,
        name
    );
    intend(f, ST_OK);
    if (mode == MS_BYPASS) n_bypass++;
    else n_good++;
    return f;
  endfunction

  // The next PN a frame of c in direction d passes with: above the last transmitted PN, or
  // the receive next PN.
  function logic [PN_W-1:0] pn_of(int unsigned c, dir_e d);
    return (d == DIR_ENC) ? env.il_seq.next_tx_pn(c) : env.il_seq.attr(c).rx_next_pn;
  endfunction

  // PNs of the frames a KEK context refuses, rising from above its last transmitted PN and
  // its next PN: refused frames move neither, and resent in order after a reinstall with
  // usage GCM each of them passes (transmit PN above the last, receive PN at or above next PN).
  function logic [PN_W-1:0] kek_pn_next(int unsigned c);
    logic [PN_W-1:0] a;
    a = env.il_seq.attr(c).tx_pn;
    if (env.il_seq.attr(c).rx_next_pn > a) a = env.il_seq.attr(c).rx_next_pn;
    a = a + PN_W'(1);
    if (kek_pn.exists(c) && kek_pn[c] > a) a = kek_pn[c];
    kek_pn[c] = a + PN_W'(1);
    return a;
  endfunction

  // One round of mixed frames: on each KEK context of kek[] both directions in every mode
  // (refused), a good frame of a GCM context between any two of them.
  function void mixed_round(int unsigned kek[$], int unsigned gcm[$], string what,
                            ref jice_il_frame fs[$]);
    dir_e        d;
    int unsigned g;
    g = 0;
    for (int m = 1; m <= 3; m++) begin
      for (int dd = 0; dd < 2; dd++) begin
        d = dir_e'(dd);
        foreach (kek[i]) begin
          fs.push_back(deny(
                       kek[i],
                       d,
                       ms_mode_e'(m),
                       kek_pn_next(
                           kek[i]
                       ),
                       $sformatf(
                           "%s, %s KEK frame", what, (d == DIR_ENC) ? "tx" : "rx")
                       ));
          fs.push_back(good(
                       gcm[g%gcm.size()],
                       d,
                       ms_mode_e'(m),
                       pn_of(
                           gcm[g%gcm.size()], d
                       ),
                       $sformatf(
                           "%s, GCM frame", what)
                       ));
          g++;
        end
      end
    end
  endfunction

  // Every refused frame after its check: checked, and its egress is not what the frame gives
  // under a GCM context of the same key (the scoreboard has compared it exactly).
  function void check_refused(string what);
    int unsigned n;
    n = 0;
    foreach (refused[i]) begin
      if (!refused[i].checked) begin
        jice_tb_log::error({what, ": refused frame not checked: ", refused[i].describe()});
        continue;
      end
      if (shadow[i].status == ST_OK && jice_bytes::equal(
              refused[i].egress.data, shadow[i].out
          )) begin
        jice_tb_log::error(
            {what, ": the egress of ", refused[i].describe(), " is the one it gives under usage GCM"
            });
      end
      n++;
    end
    jice_tb_log::info($sformatf("%s: %0d refused frames checked", what, n));
    refused = {};
    shadow  = {};
  endfunction

  // An import of a random key of size ks into context tgt with usage u under KEK k1; the
  // model must predict OK.
  task import_to(int unsigned tgt, key_size_e ks, usage_e u, output jice_job j);
    jice_job_spec s;
    s = env.gen.import_spec(
        $urandom_range(
            cfg.num_queues - 1, 0
        ),
        k1,
        ($urandom_range(
            1, 0
        ) == 1) ? ALG_KWP_IMPORT : ALG_KW_IMPORT,
        jice_import_ref::attr(
            tgt, ks, u, jice_ctx_table::allow_all()
        ),
        jice_ctx_table::rand_key()
    );
    s.label = $sformatf("import into context %0d, usage %s", tgt, u.name());
    j = env.gen.build(s);
    if (j.refs[0].status != ST_OK) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s predicted %s (%s)",
                         j.describe(),
                         j.refs[0].status.name(),
                         j.refs[0].reason
                         ));
    end
    env.submit(j);
  endtask

  // After its completion the table holds the import's target with the attributes' usage.
  function void expect_imported(jice_job j, usage_e u);
    jice_ctx_info_t x;
    x = env.ctxs.get(j.refs[0].target());
    if (!j.completed || j.matched < 0 || !x.valid || x.key != j.spec.exp_key ||
        x.state.usage != u) begin
      jice_tb_log::error({j.describe(), ": the import did not install its target"});
    end
  endfunction

  // A reinstall of c over the key-load port with its present key and size and usage u.
  task reinstall(int unsigned c, usage_e u);
    jice_ctx_info_t x;
    x = env.ctxs.get(c);
    env.install_pol(c, x.state.key_size, x.key, jice_ctx_table::allow_all(), 1'b0, '0, u);
    if (!env.ctxs.get(c).valid || env.ctxs.get(c).state.usage != u) begin
      jice_tb_log::error($sformatf("reinstall of context %0d with usage %s refused", c, u.name()));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------------------
  task setup();
    jice_job ji;
    jice_job jg;
    env.phase_name = "il_usage: set-up";
    env.irq_on();
    env.setup_queues();
    il_start();
    env.axis_s.ready_rate = 70;
    g1 = 1;
    g2 = 2;
    k1 = 3;
    t1 = 4;
    k2 = 5;
    env.install(g1, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install_kek(k1, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install(t1, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install_kek(k2, cfg.rand_ks(), jice_ctx_table::rand_key());
    if (env.ctxs.get(k1).state.usage != USE_KEK || env.ctxs.get(k2).state.usage != USE_KEK) begin
      jice_tb_log::error("KEK install over the key-load port not answered DONE");
    end
    env.il_seq.set_attrs(g1, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd64, 1'b1);
    env.il_seq.set_attrs(k1, {$urandom, $urandom}, 64'd100, '1, 64'd100, 32'd16, 1'b1);
    env.il_seq.set_attrs(t1, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd64, 1'b1);
    env.il_seq.set_attrs(k2, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b0);
    check_status(g1, USAGE_GCM, "GCM install");
    check_status(k1, USAGE_KEK, "KEK install");
    check_status(k2, USAGE_KEK, "KEK install");
    // t1 passes frames while it holds a GCM key.
    env.phase_name = "il_usage: GCM context before the import";
    for (int k = 0; k < 4; k++) begin
      env.il_seq.submit(
          good(
          t1, dir_e'(k % 2), pick_mode(), pn_of(t1, dir_e'(k % 2)), "GCM frame before the import"));
    end
    phase_end("GCM context before the import", '{t1});
    // Imports: t1 becomes a KEK (its GCM key replaced), g2 a GCM context.
    env.phase_name = "il_usage: imports";
    import_to(t1, cfg.rand_ks(), USE_KEK, ji);
    import_to(g2, cfg.rand_ks(), USE_GCM, jg);
    env.wait_all();
    expect_imported(ji, USE_KEK);
    expect_imported(jg, USE_GCM);
    env.il_seq.set_attrs(g2, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd64, 1'b1);
    check_status(t1, USAGE_KEK, "KEK by import");
    check_status(g2, USAGE_GCM, "GCM by import");
  endtask

  // Refused frames on both KEK contexts, mixed with good frames, with random gaps; then the
  // rank of the usage check against the PN checks, and bypass.
  task phase_refuse();
    jice_il_frame fs[$];
    env.phase_name = "il_usage: KEK contexts refuse frames";
    mixed_round('{k1, t1}, '{g1, g2}, "gaps", fs);
    submit_all(fs);
    phase_end("KEK contexts refuse frames", '{g1, g2, k1, t1});
    check_refused("gaps");
    env.phase_name = "il_usage: rank of the usage check";
    fs = {};
    // k1: last transmitted PN 100 and next PN 100 (window 16, replay on), so each of these
    // would fail a PN check on a GCM context; the usage check ranks above.
    fs.push_back(deny(k1, DIR_ENC, MS_CONF, 64'd0, "tx PN 0 on a KEK", ST_PN_INVALID));
    fs.push_back(deny(
                 k1,
                 DIR_ENC,
                 MS_CONF_OFS,
                 env.il_seq.attr(
                     k1
                 ).tx_pn,
                 "tx PN equal to the last on a KEK",
                 ST_PN_INVALID
                 ));
    fs.push_back(deny(
                 k1, DIR_ENC, MS_INTEGRITY, 64'h1_0000_0000, "tx PN 2^32 on a KEK", ST_PN_INVALID));
    fs.push_back(deny(k1, DIR_DEC, MS_CONF, 64'd0, "rx PN 0 on a KEK", ST_PN_INVALID));
    fs.push_back(deny(k1, DIR_DEC, MS_CONF, 64'd20, "rx PN below the window on a KEK", ST_REPLAY));
    fs.push_back(good(k1, DIR_ENC, MS_BYPASS, 64'd0, "bypass on a KEK"));
    fs.push_back(good(t1, DIR_DEC, MS_BYPASS, 64'd7, "bypass on an imported KEK"));
    fs.push_back(good(g1, DIR_ENC, MS_CONF, pn_of(g1, DIR_ENC), "GCM frame after them"));
    submit_all(fs);
    phase_end("rank of the usage check", '{g1, k1, t1});
    check_refused("rank of the usage check");
  endtask

  // Back to back at one beat per cycle, refused and good frames alternating.
  task phase_burst();
    jice_il_frame fs[$];
    env.phase_name = "il_usage: back to back";
    mixed_round('{k1, t1}, '{g1, g2}, "back to back", fs);
    foreach (fs[i]) fs[i].gap = 0;
    env.axis_s.ready_rate = 100;
    burst(fs);
    phase_end("back to back", '{g1, g2, k1, t1});
    env.axis_s.ready_rate = 70;
    check_refused("back to back");
  endtask

  // Reinstalled with usage GCM and the same key: the refused frames, resent unchanged, pass.
  task phase_gcm_again();
    jice_il_frame fs[$];
    jice_il_frame again[$];
    jice_il_frame f;
    env.phase_name = "il_usage: reinstalled with usage GCM";
    // Refused frames first, kept to be resent.
    mixed_round('{k1, t1}, '{g1}, "before the reinstall", fs);
    submit_all(fs);
    phase_end("before the reinstall", '{g1, k1, t1});
    foreach (refused[i]) again.push_back(refused[i]);
    check_refused("before the reinstall");
    reinstall(k1, USE_GCM);
    reinstall(t1, USE_GCM);
    check_status(k1, USAGE_GCM, "reinstalled with usage GCM");
    check_status(t1, USAGE_GCM, "reinstalled with usage GCM");
    // The refused frames changed no state, so the same bytes and sideband words pass now.
    fs = {};
    foreach (again[i]) begin
      f = env.il_seq.build(
          again[i].ingress,
          again[i].sb,
          {
            again[i].name, ", resent after the reinstall with usage GCM"
          }
      );
      intend(f, ST_OK);
      if (jice_bytes::equal(f.pred[0].out, again[i].egress.data)) begin
        jice_tb_log::error({"test construction: ", f.describe(), " would leave as refused"});
      end
      fs.push_back(f);
      n_good++;
    end
    for (int k = 0; k < 6; k++) begin
      fs.push_back(good(
                   (k % 2 == 0) ? k1 : t1,
                   dir_e'(k % 2),
                   pick_mode(),
                   pn_of(
                       (k % 2 == 0) ? k1 : t1, dir_e'(k % 2)
                   ),
                   "GCM again"
                   ));
    end
    submit_all(fs);
    phase_end("reinstalled with usage GCM", '{g1, k1, t1});
    // k1 a KEK again: refused again.
    env.phase_name = "il_usage: reinstalled with usage KEK";
    reinstall(k1, USE_KEK);
    check_status(k1, USAGE_KEK, "reinstalled with usage KEK");
    fs = {};
    for (int k = 0; k < 4; k++) begin
      fs.push_back(deny(k1, dir_e'(k % 2), pick_mode(), kek_pn_next(k1), "KEK again"));
      fs.push_back(
          good(t1, dir_e'(k % 2), pick_mode(), pn_of(t1, dir_e'(k % 2)), "GCM frame beside it"));
    end
    submit_all(fs);
    phase_end("reinstalled with usage KEK", '{k1, t1});
    check_refused("reinstalled with usage KEK");
  endtask

  // A KEK zeroized: USAGE 0 and VALID 0; its frames end CTX_INVALID.
  task phase_zeroize();
    jice_il_frame f;
    env.phase_name = "il_usage: zeroize of a KEK";
    check_status(k2, USAGE_KEK, "before the zeroize");
    env.zeroize(k2);
    env.il_seq.zeroized(k2);
    check_status(k2, USAGE_GCM, "after the zeroize");
    for (int k = 0; k < 2; k++) begin
      f = env.il_seq.frame(
          k2,
          dir_e'(k),
          MS_CONF,
          0,
          28,
          40,
          64'd5,
          jice_il_gen::FORGE_NONE,
          "frame on a zeroized KEK"
      );
      intend(f, ST_CTX_INVALID);
      env.il_seq.submit(f);
    end
    phase_end("zeroize of a KEK", '{k2});
  endtask

  virtual task body();
    setup();
    phase_refuse();
    phase_burst();
    phase_gcm_again();
    phase_zeroize();
    il_expect(n_refused + n_good + n_bypass);
    if (n_st(ST_POLICY_DENIED) != 64'(n_refused)) begin
      jice_tb_log::error($sformatf(
                         "%0d frames ended POLICY_DENIED, %0d were refused by their usage",
                         n_st(
                             ST_POLICY_DENIED
                         ),
                         n_refused
                         ));
    end
    jice_tb_log::info($sformatf(
                      "il_usage: %0d refused by usage, %0d good, %0d bypass, %0d status reads",
                      n_refused,
                      n_good,
                      n_bypass,
                      n_status_reads
                      ));
  endtask

endclass : jice_test_il_usage
