// jice_test_il_errors: inline frames that fail a check ("Inline stream unit", "Errors and
//                      special frames"; the model's "Inline frame semantics").
// Function: every frame's egress bytes and last-beat status against jice_macsec_ref
//           (env.il_sb), with ingress gaps and egress backpressure, and after each group the
//           seven statistics counters and the attributes:
//           - contexts never installed, zeroized, and (NUM_CTX < 256) at or above NUM_CTX:
//             CTX_INVALID in both directions and every mode, also with PN 0 (the context check
//             ranks first); transmit frames shorter than the header (kept whole, then a zero
//             ICV); receive frames of 16 bytes or fewer (no egress byte); bypass frames pass;
//           - every policy bit: ALLOW_IL clear (both directions, also with PN 0), ALLOW_ENC
//             clear (transmit denied, receive passes), ALLOW_DEC clear (the reverse), ALLOW_LA
//             clear (inline passes); installs refused for key size 3 and for the sizes the
//             configuration lacks, after which the context keeps its key;
//           - receive runts: 1, 8 and 15 bytes (AUTH_FAIL, no egress byte), 16 random bytes
//             (AUTH_FAIL), a genuine 16-byte frame (an ICV over no byte: OK with no egress
//             byte) and a genuine 17-byte frame, a runt below the replay window (REPLAY);
//           - forged frames in every mode: a header byte, a ciphertext (or secure-data) byte
//             and an ICV byte changed (AUTH_FAIL, the decrypted payload still leaves);
//           - a transmit PN equal to and below the last one (PN_INVALID, zeroed egress);
//           - a receive runt below the replay window (REPLAY).
//           The zeroed egress of the checks before the crypto (header kept, the rest and the
//           transmit ICV zero) is the model's prediction the scoreboard compares exactly.
class jice_test_il_errors extends jice_test_il_base;

  int unsigned c_ok;
  int unsigned c_inv;
  int unsigned c_zero;
  int unsigned c_noil;
  int unsigned c_noenc;
  int unsigned c_nodec;
  int unsigned c_nola;
  int unsigned c_ks;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  function jice_il_frame one(int unsigned c, dir_e dir, ms_mode_e mode, logic [PN_W-1:0] pn,
                             status_e st, string name, int unsigned forge = 0);
    jice_il_frame f;
    f = env.il_seq.frame(c, dir, mode, $urandom_range(50, 0), rand_aad(), $urandom_range(90, 0), pn,
                         forge, name);
    intend(f, st);
    env.il_seq.submit(f);
    return f;
  endfunction

  // A frame of the given bytes (not a MACsec frame built by the sequence).
  function jice_il_frame raw(int unsigned c, dir_e dir, ms_mode_e mode, logic [PN_W-1:0] pn,
                             bytes_t b, status_e st, string name);
    jice_il_frame f;
    f = env.il_seq.build(b, jice_il_gen::sideband(c, pn, 20, mode, 0, dir), name);
    intend(f, st);
    env.il_seq.submit(f);
    return f;
  endfunction

  static function policy_t pol_without(int unsigned bit_idx);
    policy_t p;
    p = jice_ctx_table::allow_all();
    case (bit_idx)
      0: p.allow_enc = 1'b0;
      1: p.allow_dec = 1'b0;
      2: p.allow_la = 1'b0;
      default: p.allow_il = 1'b0;
    endcase
    return p;
  endfunction

  task group_ctx();
    int unsigned bad      [$];
    int unsigned short_len[$];
    short_len = '{1, 10, 19};
    env.phase_name = "il_errors: invalid contexts";
    bad = '{c_inv, c_zero};
    if (cfg.num_ctx < 256) bad.push_back($urandom_range(255, cfg.num_ctx));
    else jice_tb_log::info("no context index at or above NUM_CTX = 256: not run");
    foreach (bad[i]) begin
      for (int m = 1; m <= 3; m++) begin
        void'(one(bad[i], DIR_ENC, ms_mode_e'(m), 64'd5, ST_CTX_INVALID, "tx, invalid context"));
        void'(one(bad[i], DIR_DEC, ms_mode_e'(m), 64'd5, ST_CTX_INVALID, "rx, invalid context"));
      end
      void'(one(bad[i], DIR_ENC, MS_CONF, 64'd0, ST_CTX_INVALID, "tx, invalid context, PN 0"));
      void'(one(
          bad[i], DIR_DEC, MS_CONF, 64'h1_0000_0000, ST_CTX_INVALID, "rx, invalid context, PN 2^32"
      ));
      void'(one(bad[i], dir_e'(i % 2), MS_BYPASS, 64'd0, ST_OK, "bypass, invalid context"));
      foreach (short_len[k]) begin
        void'(raw(
            bad[i],
            DIR_ENC,
            MS_CONF,
            64'd9,
            jice_il_gen::rand_bytes(
                short_len[k]
            ),
            ST_CTX_INVALID,
            "tx shorter than the header, invalid context"
        ));
      end
      void'(raw(
          bad[i],
          DIR_DEC,
          MS_INTEGRITY,
          64'd9,
          jice_il_gen::rand_bytes(
              12
          ),
          ST_CTX_INVALID,
          "rx runt, invalid context"
      ));
    end
    phase_end("invalid contexts", '{c_ok});
  endtask

  task group_policy();
    key_size_e       ks;
    krsp_e           st;
    longint unsigned acc;
    env.phase_name = "il_errors: policy";
    for (int m = 1; m <= 3; m++) begin
      void'(one(c_noil, DIR_ENC, ms_mode_e'(m), 64'(10 + m), ST_POLICY_DENIED, "tx, no ALLOW_IL"));
      void'(one(c_noil, DIR_DEC, ms_mode_e'(m), 64'(10 + m), ST_POLICY_DENIED, "rx, no ALLOW_IL"));
      void'(one(
          c_noenc, DIR_ENC, ms_mode_e'(m), 64'(10 + m), ST_POLICY_DENIED, "tx, no ALLOW_ENC"
      ));
      void'(one(c_noenc, DIR_DEC, ms_mode_e'(m), 64'(10 + m), ST_OK, "rx, no ALLOW_ENC"));
      void'(one(
          c_nodec, DIR_DEC, ms_mode_e'(m), 64'(10 + m), ST_POLICY_DENIED, "rx, no ALLOW_DEC"
      ));
      void'(one(c_nodec, DIR_ENC, ms_mode_e'(m), 64'(10 + m), ST_OK, "tx, no ALLOW_DEC"));
      void'(one(c_nola, DIR_ENC, ms_mode_e'(m), 64'(10 + m), ST_OK, "tx, no ALLOW_LA"));
      void'(one(c_nola, DIR_DEC, ms_mode_e'(m), 64'(10 + m), ST_OK, "rx, no ALLOW_LA"));
    end
    void'(one(c_noil, DIR_ENC, MS_CONF, 64'd0, ST_POLICY_DENIED, "tx, no ALLOW_IL, PN 0"));
    void'(one(c_nodec, DIR_DEC, MS_CONF, '1, ST_POLICY_DENIED, "rx, no ALLOW_DEC, PN 2^64-1"));
    void'(one(c_noil, DIR_DEC, MS_BYPASS, 64'd0, ST_OK, "bypass, no ALLOW_IL"));
    phase_end("policy", '{c_noil, c_noenc, c_nodec, c_nola});
    // Key sizes: 3 and every size the configuration lacks are refused; the context keeps
    // its key (frames still pass under it).
    env.phase_name = "il_errors: key sizes";
    env.key.run_cmd(KCMD_INSTALL, c_ks, key_size_e'(2'd3), jice_ctx_table::rand_key(),
                    jice_ctx_table::allow_all(), st, acc);
    env.cov.sample_key(KCMD_INSTALL, st);
    for (int k = 0; k < 3; k++) begin
      ks = key_size_e'(k);
      if (cfg.ks_ok(ks)) continue;
      env.key.run_cmd(KCMD_INSTALL, c_ks, ks, jice_ctx_table::rand_key(),
                      jice_ctx_table::allow_all(), st, acc);
      env.cov.sample_key(KCMD_INSTALL, st);
      // A never-installed context given the size: invalid at the port.
      env.key.run_cmd(KCMD_INSTALL, c_inv, ks, jice_ctx_table::rand_key(),
                      jice_ctx_table::allow_all(), st, acc);
      env.cov.sample_key(KCMD_INSTALL, st);
      jice_tb_log::info($sformatf("install of %s refused; frames meet the old state", ks.name()));
    end
    for (int m = 1; m <= 3; m++) begin
      void'(one(c_ks, DIR_ENC, ms_mode_e'(m), 64'(20 + m), ST_OK, "tx after refused installs"));
      void'(one(c_ks, DIR_DEC, ms_mode_e'(m), 64'(20 + m), ST_OK, "rx after refused installs"));
      void'(one(
          c_inv, DIR_ENC, ms_mode_e'(m), 64'(20 + m), ST_CTX_INVALID, "tx after a refused install"
      ));
    end
    phase_end("key sizes", '{c_ks});
  endtask

  task group_runts();
    jice_ctx_info_t cx;
    il_sideband_t   sb;
    bytes_t         b;
    int unsigned    lens[$];
    jice_il_frame   f;
    env.phase_name = "il_errors: receive runts";
    env.il_seq.set_attrs(c_ok, {$urandom, $urandom}, 64'd0, '1, 64'd100, 32'd1000, 1'b1);
    lens = '{1, 8, 15, 16};
    foreach (lens[k]) begin
      void'(raw(
          c_ok,
          DIR_DEC,
          pick_mode(),
          64'd200,
          jice_il_gen::rand_bytes(
              lens[k]
          ),
          ST_AUTH_FAIL,
          "rx runt, random bytes"
      ));
    end
    // Genuine frames of 16 bytes (the ICV over an empty A and C) and of 17 bytes.
    cx = env.il_seq.ctx_info(c_ok);
    for (int n = 0; n < 2; n++) begin
      sb = jice_il_gen::sideband(c_ok, 64'(300 + n), 20, pick_mode(), 0, DIR_DEC);
      b  = env.il_seq.gen.protect(jice_il_gen::rand_bytes(n), sb, cx);
      f  = env.il_seq.build(b, sb, "genuine receive frame of 16 or 17 bytes");
      intend(f, ST_OK);
      env.il_seq.submit(f);
    end
    phase_end("receive runts", '{c_ok});
    // Below the window (window 0, next PN 302): REPLAY ranks above the short ICV.
    env.il_seq.set_attrs(c_ok, cx.state.sci, 64'd0, '1, 64'd302, 32'd0, 1'b1);
    void'(raw(
        c_ok,
        DIR_DEC,
        MS_CONF,
        64'd5,
        jice_il_gen::rand_bytes(
            9
        ),
        ST_REPLAY,
        "rx runt below the window"
    ));
    phase_end("receive runt below the window", '{c_ok});
  endtask

  task group_forged();
    int unsigned forge[$];
    env.phase_name = "il_errors: forged frames";
    env.il_seq.set_attrs(c_ok, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd1000, 1'b1);
    forge = '{jice_il_gen::FORGE_HDR, jice_il_gen::FORGE_DATA, jice_il_gen::FORGE_ICV};
    for (int m = 1; m <= 3; m++) begin
      foreach (forge[k]) begin
        jice_il_frame f;
        f = env.il_seq.frame(
            c_ok,
            DIR_DEC,
            ms_mode_e'(m),
            $urandom_range(
                30, 0
            ),
            rand_aad(),
            $urandom_range(
                200, 40
            ),
            64'(400 + 3 * m + k),
            forge[k],
            $sformatf(
                "forged (%0d) receive frame", forge[k])
        );
        intend(f, ST_AUTH_FAIL);
        env.il_seq.submit(f);
      end
      void'(one(c_ok, DIR_DEC, ms_mode_e'(m), 64'(500 + m), ST_OK, "genuine after forged"));
    end
    phase_end("forged frames", '{c_ok});
    // Transmit PN equal to and below the last one.
    env.phase_name = "il_errors: transmit PN";
    void'(one(c_ok, DIR_ENC, MS_CONF, 64'd50, ST_OK, "tx"));
    void'(one(c_ok, DIR_ENC, MS_CONF_OFS, 64'd50, ST_PN_INVALID, "tx, PN equal to the last"));
    void'(one(c_ok, DIR_ENC, MS_INTEGRITY, 64'd49, ST_PN_INVALID, "tx, PN below the last"));
    void'(one(c_ok, DIR_ENC, MS_CONF, 64'd51, ST_OK, "tx"));
    phase_end("transmit PN", '{c_ok});
  endtask

  virtual task body();
    int unsigned valid[$];
    env.phase_name = "il_errors: set-up";
    il_start();
    env.axis_s.ready_rate = 70;
    c_ok    = 1;
    c_inv   = 2;
    c_zero  = 3;
    c_noil  = 4;
    c_noenc = 5;
    c_nodec = 6;
    c_nola  = 7;
    c_ks    = 8;
    env.install(c_ok, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install(c_zero, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.il_seq.set_attrs(c_zero, {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd0, 1'b1);
    env.zeroize(c_zero);
    env.il_seq.zeroized(c_zero);
    env.install_pol(c_noil, cfg.rand_ks(), jice_ctx_table::rand_key(), pol_without(3));
    env.install_pol(c_noenc, cfg.rand_ks(), jice_ctx_table::rand_key(), pol_without(0));
    env.install_pol(c_nodec, cfg.rand_ks(), jice_ctx_table::rand_key(), pol_without(1));
    env.install_pol(c_nola, cfg.rand_ks(), jice_ctx_table::rand_key(), pol_without(2));
    env.install(c_ks, cfg.rand_ks(), jice_ctx_table::rand_key());
    valid = '{c_ok, c_noil, c_noenc, c_nodec, c_nola, c_ks};
    foreach (valid[i]) begin
      env.il_seq.set_attrs(valid[i], {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd64, 1'b1);
    end
    group_ctx();
    group_policy();
    group_runts();
    group_forged();
    il_expect(80);
    if (n_st(
            ST_CTX_INVALID
        ) == 0 || n_st(
            ST_POLICY_DENIED
        ) == 0 || n_st(
            ST_AUTH_FAIL
        ) == 0 || n_st(
            ST_PN_INVALID
        ) == 0 || n_st(
            ST_REPLAY
        ) == 0) begin
      jice_tb_log::error({"a failure status never occurred: ", env.il_sb.summary()});
    end
  endtask

endclass : jice_test_il_errors
