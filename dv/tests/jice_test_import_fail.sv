// jice_test_import_fail: key imports that must fail, and the target they leave untouched
//                        ("Memory and record formats", "Key import descriptor", the import
//                        checks and the statuses UNWRAP_FAIL, DESC_MALFORMED,
//                        CTX_INVALID, POLICY_DENIED; "Context usage"; "Key-load port").
// Function: a target context holding an old GCM key, KEKs of every configured size:
//             1. corrupted blobs, UNWRAP_FAIL: the model's KW and KWP wraps of random keys
//                (every configured key size, and KWP with XPN) with one bit flipped at
//                random in A and in each R word (every semiblock of the blob); KWP blobs
//                whose length indicator or pad bytes are wrong, built with W of the model
//                (padding bytes not zero, a plaintext 8 bytes longer than the attributes'
//                under its own length, a shorter plaintext padded with zeros, so that only
//                the length rule of the engine refuses it); and every corrupted-blob case of
//                dv/tests/cases/keywrap_vectors.txt whose length is an import blob length
//                of the configuration (one bit per semiblock, another KEK, the other mode,
//                bad padding, the length indicator too long, too short, zero, the ICV2);
//                after each batch, GCM jobs on the target must still run with its old key;
//             2. DESC_MALFORMED and no access to the blob or any other buffer (watch rules):
//                blob lengths 8 and 1 byte off every table length of each usage row, and
//                zero; every import check of the specification, one at a time (DIR 0, each
//                flag, TAG_LEN, IV_LEN, SGCNT, AADLEN, AADPTR, DSTPTR, each reserved field,
//                TGT_CTX equal to CTX and out of range, KEY_SIZE unsupported, USAGE CMAC
//                (without CMAC_EN; with it, usage CMAC with XPN) and XTS (without XTS_EN;
//                with it, usage XTS with XPN), XTS
//                with AES-192, XPN with usage KEK, SSCI without XPN, XPN with KW, BLOB_PTR
//                above AXI_ADDR_W); with CMAC_EN the blob lengths also of the CMAC row;
//             3. CTX_INVALID: an import under a context never installed, no blob read;
//             4. usage both ways, POLICY_DENIED: an import under a GCM context (no blob
//                read), GCM jobs on a KEK context; a KEK whose policy lacks ALLOW_LA,
//                ALLOW_DEC or the queue's bit;
//             5. the key-load port: INSTALL with usage CMAC (without CMAC_EN; with it,
//                usage CMAC with XPN) or XTS (without XTS_EN; with it, XTS with XPN),
//                XTS with AES-192, or XPN with usage KEK is answered BAD_USAGE and leaves
//                the context as it was (its GCM jobs still run with its key).
//           Every import's completion is checked by the scoreboard (status, phase, BYTES 0,
//           no write); the target's table entry must not change.
class jice_test_import_fail extends jice_test_import_base;

  jice_axi_err_rule rules    [$];
  int unsigned      tgt;
  jice_ctx_info_t   tgt_old;
  imp_attr_t        attr_rows[$];  // the configuration's attribute rows into the target

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // The target still holds its old key; GCM jobs on it run with it.
  task target_kept(string what);
    env.wait_all();
    if (env.ctxs.get(tgt).key != tgt_old.key || !env.ctxs.get(tgt).valid) begin
      jice_tb_log::error({what, ": the target's table entry changed"});
    end
    gcm_on(tgt, 2, {"GCM job on the target after ", what});
    env.wait_all();
  endtask

  // A failing import with watch rules over every buffer of the job (no access allowed).
  function jice_job submit_watched(jice_job_spec s, status_e intended, string label);
    jice_job j;
    s.label = label;
    j = env.gen.build(s);
    expect_pred(j, intended);
    env.watch(j, rules);
    env.submit(j);
    n_imports++;
    return j;
  endfunction

  // A KWP blob of S = ICV2 || [plen]32 || P || pad (pad bytes given), wrapped with W.
  function bytes_t kwp_raw(int unsigned kek, bytes_t p, int unsigned plen, bytes_t pad);
    bytes_t         sb;
    bytes_t         c;
    jice_ctx_info_t k;
    k = env.ctxs.get(kek);
    for (int i = 3; i >= 0; i--) sb.push_back(8'(jice_keywrap_ref::icv2() >> (8 * i)));
    for (int i = 3; i >= 0; i--) sb.push_back(8'(plen >> (8 * i)));
    sb = {sb, p, pad};
    void'(jice_keywrap_ref::wrap_w(k.key, k.state.key_size, sb, c));
    return c;
  endfunction

  // 1. Corrupted blobs.
  task corrupted(int unsigned kek);
    key_size_e    ks_l[$];
    jice_job_spec s;
    imp_attr_t    a;
    bytes_t       b;
    bytes_t       p;
    bytes_t       pad;
    int unsigned  nk;
    sizes(ks_l);
    foreach (ks_l[i]) begin
      for (int m = 0; m < 3; m++) begin
        alg_e alg;
        alg = (m == 0) ? ALG_KW_IMPORT : ALG_KWP_IMPORT;
        a = attr(tgt, ks_l[i], USE_GCM, m == 2, (m == 2) ? $urandom : 32'h0);
        s = env.gen.import_spec(rand_q(), kek, alg, a, jice_ctx_table::rand_key(),
                                {$urandom, $urandom, $urandom});
        for (int unsigned sbk = 0; sbk < s.blob.size() / 8; sbk++) begin
          jice_job_spec s2;
          int unsigned  fb;
          s2 = env.gen.import_blob(rand_q(), kek, alg, a, s.blob);
          fb = 8 * sbk + $urandom_range(7, 0);
          s2.blob[fb] = s2.blob[fb] ^ 8'(1 << $urandom_range(7, 0));
          void'(submit_import(s2, ST_UNWRAP_FAIL, $sformatf("semiblock %0d flipped", sbk)));
        end
      end
    end
    target_kept("blobs with a bit flipped");
    // KWP length indicator and padding, built with W under the KEK.
    foreach (ks_l[i]) begin
      nk = jice_import_ref::key_bytes(ks_l[i]);
      // XPN: P = nk + 12, 4 pad bytes; one of them not zero.
      a = attr(tgt, ks_l[i], USE_GCM, 1'b1, $urandom);
      p = jice_job_gen::rand_bytes(nk + 12);
      pad = '{8'h00, 8'h00, 8'h00, 8'h00};
      pad[$urandom_range(3, 0)] = 8'($urandom_range(255, 1));
      void'(submit_import(
          env.gen.import_blob(
              rand_q(), kek, ALG_KWP_IMPORT, a, kwp_raw(kek, p, nk + 12, pad)
          ),
          ST_UNWRAP_FAIL,
          "KWP pad byte not zero"
      ));
      // The same with zero pad but a length indicator 1..4 below P (pad check passes where
      // the bytes are zero), and above P within the padded length.
      pad = '{8'h00, 8'h00, 8'h00, 8'h00};
      for (int d = -4; d <= 4; d++) begin
        if (d == 0) continue;
        b = p;
        if (d < 0) for (int z = 0; z < -d; z++) b[nk+11-z] = 8'h00;
        void'(submit_import(
            env.gen.import_blob(
                rand_q(), kek, ALG_KWP_IMPORT, a, kwp_raw(kek, b, nk + 12 + d, pad)
            ),
            ST_UNWRAP_FAIL,
            $sformatf(
                "KWP length indicator P %s %0d", (d < 0) ? "-" : "+", (d < 0) ? -d : d)
        ));
      end
      // No XPN: P = nk; KWP of a plaintext 8 bytes longer (its own length) does not fit
      // the blob length; a plaintext 1..7 bytes shorter padded with zeros has the blob
      // length of P and passes KWP-AD, but its length is not P.
      a = attr(tgt, ks_l[i], USE_GCM);
      for (int unsigned short = 1; short < 8; short += 3) begin
        jice_job_spec s3;
        s3 = env.gen.import_blob(rand_q(), kek, ALG_KWP_IMPORT, a, '{});
        p  = jice_job_gen::rand_bytes(nk - short);
        void'(jice_keywrap_ref::kwp_ae(
            env.ctxs.get(kek).key, env.ctxs.get(kek).state.key_size, p, s3.blob
        ));
        void'(submit_import(
            s3, ST_UNWRAP_FAIL, $sformatf("KWP of %0d bytes for a %0d-byte key", nk - short, nk)
        ));
      end
    end
    target_kept("KWP length and padding failures");
  endtask

  // The kind of a corrupted vector case: its name after the last '.', digits dropped
  // ("flip", "cut", "add", "kek", "mode", "pad", "len-long", ...).
  static function string fail_kind(string n);
    string t;
    int    d;
    d = -1;
    for (int i = 0; i < n.len(); i++) if (n[i] == ".") d = i;
    t = "";
    for (int i = d + 1; i < n.len(); i++) if (!(n[i] inside {["0" : "9"]})) t = {t, n.substr(i, i)};
    return t;
  endfunction

  // The corrupted blobs of the vector file, under their own KEK: up to three cases of each
  // kind whose blob length is an import length of the configuration.
  task corrupted_vectors();
    int unsigned kek;
    imp_attr_t   rows    [$];
    int unsigned n;
    int unsigned per_kind[string];
    string       kind;
    kek = take_ctx();
    n   = 0;
    for (int k = 0; k < kwv.size(); k++) begin
      if (kwv.pass[k] || !cfg.ks_ok(kwv.kek_ks[k])) continue;
      kind = fail_kind(kwv.name[k]);
      if (per_kind.exists(kind) && per_kind[kind] >= 3) continue;
      rows = {};
      foreach (attr_rows[r]) begin
        int unsigned len;
        // A blob length of 0 is the model's "not allowed" (XPN by KW), no import length.
        len = jice_import_ref::blob_len(kwv.alg[k], attr_rows[r]);
        if (len != 0 && len == kwv.blob[k].size()) rows.push_back(attr_rows[r]);
      end
      if (rows.size() == 0) continue;
      if (per_kind.exists(kind)) per_kind[kind]++;
      else per_kind[kind] = 1;
      begin
        jice_job j;
        import_vec(k, rand_q(), kek, rows[$urandom_range(rows.size()-1, 0)], j, "corrupted vector");
      end
      n++;
      // One KEK install per case: wait for the import before the next install.
      env.wait_all();
    end
    jice_tb_log::info($sformatf("%0d corrupted vector blobs imported (%0d kinds)", n, per_kind.num()
                      ));
    if (n < 16 || per_kind.num() < 6) begin
      jice_tb_log::error($sformatf(
                         "only %0d corrupted vector blobs of %0d kinds usable", n, per_kind.num()));
    end
    target_kept("corrupted vector blobs");
  endtask

  // Attribute rows of the configuration into the target (usage GCM, KEK, XPN).
  function void make_rows();
    key_size_e ks_l[$];
    sizes(ks_l);
    attr_rows = {};
    foreach (ks_l[i]) begin
      attr_rows.push_back(attr(tgt, ks_l[i], USE_GCM));
      attr_rows.push_back(attr(tgt, ks_l[i], USE_KEK));
      attr_rows.push_back(attr(tgt, ks_l[i], USE_GCM, 1'b1, $urandom));
      if (cfg.cmac_en) attr_rows.push_back(attr(tgt, ks_l[i], USE_CMAC));
    end
  endfunction

  // 2. Blob lengths and every import check.
  task malformed(int unsigned kek);
    jice_job_spec s;
    jice_job      j;
    int unsigned  len;
    int           offs[$];
    offs = '{-8, -1, 1, 8};
    foreach (attr_rows[r]) begin
      for (int m = 0; m < 2; m++) begin
        alg_e alg;
        alg = (m == 0) ? ALG_KW_IMPORT : ALG_KWP_IMPORT;
        len = jice_import_ref::blob_len(alg, attr_rows[r]);
        if (len == 0) begin
          // XPN with KW: every length is wrong; the KWP length is the natural mistake.
          len = jice_import_ref::blob_len(ALG_KWP_IMPORT, attr_rows[r]);
          s = env.gen.import_blob(rand_q(), kek, alg, attr_rows[r], jice_job_gen::rand_bytes(len));
          void'(submit_watched(s, ST_DESC_MALFORMED, "XPN by KW"));
          continue;
        end
        foreach (offs[o]) begin
          s = env.gen.import_blob(rand_q(), kek, alg, attr_rows[r],
                                  jice_job_gen::rand_bytes(len + offs[o]));
          void'(submit_watched(s, ST_DESC_MALFORMED, $sformatf("blob length %0d", len + offs[o])));
        end
      end
    end
    s = env.gen.import_blob(rand_q(), kek, ALG_KW_IMPORT, attr_rows[0], '{});
    void'(submit_watched(s, ST_DESC_MALFORMED, "empty blob"));
    // Every import check, one at a time, on a valid KW import of a GCM key.
    for (int unsigned m = 0; m < 26; m++) begin
      s = env.gen.import_spec(rand_q(), kek, ALG_KW_IMPORT, attr_rows[0],
                              jice_ctx_table::rand_key());
      j = env.gen.build(s);
      if (!mutate(j, m)) continue;
      env.gen.predict(j);
      j.spec.label = $sformatf("import check %0d: %s", m, j.refs[0].reason);
      if (j.refs[0].status != ST_DESC_MALFORMED) begin
        jice_tb_log::error($sformatf(
                           "test construction: import check %0d predicted %s (%s)",
                           m,
                           j.refs[0].status.name(),
                           j.refs[0].reason
                           ));
      end
      env.watch(j, rules);
      env.submit(j);
      n_imports++;
    end
    target_kept("malformed imports");
  endtask

  // Breaks one field of an import descriptor; 0 when the check cannot be made in this
  // configuration.
  function bit mutate(jice_job j, int unsigned m);
    imp_attr_t a;
    a = imp_attr_t'(j.desc.iv_field);
    case (m)
      0: j.desc.ctrl.dir = DIR_ENC;
      1: j.desc.ctrl.iv_inline = 1'b1;
      2: j.desc.ctrl.aad_sg = 1'b1;
      3: j.desc.ctrl.src_sg = 1'b1;
      4: j.desc.ctrl.dst_sg = 1'b1;
      5: j.desc.ctrl.tag_len = 5'(jice_job_gen::rand_tag_len());
      6: j.desc.ctrl.iv_len = 7'($urandom_range(64, 1));
      7: j.desc.sgcnt = desc_sgcnt_t'(32'h1 << $urandom_range(31, 0));
      8: j.desc.aad_len = 32'h1 << $urandom_range(31, 0);
      9: j.desc.aad_ptr = 64'h1 << $urandom_range(cfg.axi_addr_w - 1, 4);
      10: j.desc.dst_ptr = 64'h1 << $urandom_range(cfg.axi_addr_w - 1, 4);
      11: j.desc.ctrl.rsvd23 = 1'b1;
      12: j.desc.ctrl.du_size = 2'($urandom_range(3, 1));
      13: a.rsvd = 3'($urandom_range(7, 1));
      14: a.rsvd_hi = 64'h1 << $urandom_range(63, 0);
      15: j.desc.pld_len[31:24] = 8'($urandom_range(255, 1));
      16: a.tgt_ctx = j.desc.ctrl.ctx;
      17: begin
        if (cfg.num_ctx >= 256) return 1'b0;
        a.tgt_ctx = CTX_W'($urandom_range(255, cfg.num_ctx));
      end
      18: begin
        a.key_size = 2'd3;
      end
      19: begin
        if (cfg.ks_mask[KS_MASK_192]) return 1'b0;
        a.key_size = KS_192;  // the blob is 24 bytes: AES-192 alone is the fault here
        j.desc.pld_len = 32'd32;
      end
      20: begin  // usage CMAC: not built, or (CMAC_EN) with XPN, which only GCM takes
        a.usage = USE_CMAC;
        if (cfg.cmac_en) a.xpn = 1'b1;
      end
      21: begin  // usage XTS: not built, or (XTS_EN) with XPN, which only GCM takes
        a.usage = USE_XTS;
        if (cfg.xts_en) a.xpn = 1'b1;
      end
      22: begin  // XTS with AES-192 (the blob length of an XTS-AES-192 pair has no row)
        if (!cfg.ks_mask[KS_MASK_192]) return 1'b0;
        a.usage    = USE_XTS;
        a.key_size = KS_192;
      end
      23: begin
        a.usage = USE_KEK;
        a.xpn   = 1'b1;
      end
      24: a.ssci = 32'h1 << $urandom_range(31, 0);
      25: begin
        if (cfg.axi_addr_w >= 64) return 1'b0;
        j.desc.src_ptr |= 64'h1 << $urandom_range(63, cfg.axi_addr_w);
      end
      default: return 1'b0;
    endcase
    j.desc.iv_field = BLK_W'(a);
    return 1'b1;
  endfunction

  // 3, 4: the KEK context: never installed, of usage GCM, with a policy that denies.
  task ctx_and_usage(int unsigned kek);
    jice_job_spec s;
    jice_job      j;
    int unsigned  c;
    int unsigned  g;
    policy_t      p;
    c = take_ctx();
    s = env.gen.import_spec(rand_q(), kek, ALG_KWP_IMPORT, attr_rows[0],
                            jice_ctx_table::rand_key());
    s.ctx = c;  // a context never installed
    void'(submit_watched(s, ST_CTX_INVALID, "import under a context never installed"));
    new_gcm(cfg.rand_ks(), g);
    for (int m = 0; m < 2; m++) begin
      s = env.gen.import_spec(
          rand_q(),
          kek,
          (m == 0) ? ALG_KW_IMPORT : ALG_KWP_IMPORT,
          attr_rows[0],
          jice_ctx_table::rand_key()
      );
      s.ctx = g;  // a GCM context as the KEK
      void'(submit_watched(s, ST_POLICY_DENIED, "import under a GCM context"));
    end
    // GCM jobs on a KEK context.
    for (int unsigned k = 0; k < 4; k++) begin
      jice_job_spec gs;
      gs = gcm_spec(g, (k % 2 == 0) ? DIR_ENC : DIR_DEC, "GCM job on a KEK context");
      gs.ctx = kek;
      j = env.gen.build(gs);
      if (j.refs[0].status != ST_POLICY_DENIED || j.refs[0].reason != "context usage not GCM") begin
        jice_tb_log::error($sformatf(
                           "test construction: %s predicted %s (%s)",
                           j.describe(),
                           j.refs[0].status.name(),
                           j.refs[0].reason
                           ));
      end
      env.submit(j);
      n_gcm++;
    end
    env.wait_all();
    // KEK policies that deny: no ALLOW_LA, no ALLOW_DEC, the queue not allowed.
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned pk;
      pk = take_ctx();
      p  = jice_ctx_table::allow_all();
      case (k)
        0: p.allow_la = 1'b0;
        1: p.allow_dec = 1'b0;
        default: p.allow_queue[0] = 1'b0;
      endcase
      env.install_pol(pk, cfg.rand_ks(), jice_ctx_table::rand_key(), p, 1'b0, '0, USE_KEK);
      s = env.gen.import_spec((k == 2) ? 0 : rand_q(), pk, ALG_KW_IMPORT, attr_rows[0],
                              jice_ctx_table::rand_key());
      void'(submit_watched(s, ST_POLICY_DENIED, $sformatf("KEK policy %0d", k)));
      // Without ALLOW_ENC the KEK still imports (an unwrap is a decryption).
      if (k == 2) begin
        p = jice_ctx_table::allow_all();
        p.allow_enc = 1'b0;
        p.allow_il = 1'b0;
        env.wait_all();
        env.install_pol(pk, cfg.rand_ks(), jice_ctx_table::rand_key(), p, 1'b0, '0, USE_KEK);
        s = env.gen.import_spec(
            0,
            pk,
            ALG_KW_IMPORT,
            attr(
                take_ctx(), cfg.rand_ks(), USE_GCM
            ),
            jice_ctx_table::rand_key()
        );
        void'(submit_import(s, ST_OK, "KEK without ALLOW_ENC and ALLOW_IL"));
      end
    end
    target_kept("context and usage failures");
  endtask

  // 5. Key-load installs with a usage the configuration refuses.
  task bad_usage();
    int unsigned             c;
    krsp_e                   st;
    longint unsigned         t;
    logic            [255:0] k2;
    new_gcm(cfg.rand_ks(), c);
    k2 = jice_ctx_table::rand_key();
    // Usage CMAC: refused without CMAC_EN; with it only together with XPN (GCM only).
    env.key.run_cmd(KCMD_INSTALL, c, KS_128, k2, jice_ctx_table::allow_all(), st, t, cfg.cmac_en,
                    cfg.cmac_en ? jice_ctx_table::rand_salt() : '0, USE_CMAC);
    if (st != KRSP_BAD_USAGE) begin
      jice_tb_log::error($sformatf(
                         "CMAC install%s answered %s", cfg.cmac_en ? " with XPN" : "", st.name()));
    end
    // Usage XTS: refused without XTS_EN; with it only together with XPN (GCM only).
    env.key.run_cmd(KCMD_INSTALL, c, KS_256, k2, jice_ctx_table::allow_all(), st, t, cfg.xts_en,
                    cfg.xts_en ? jice_ctx_table::rand_salt() : '0, USE_XTS);
    if (st != KRSP_BAD_USAGE) begin
      jice_tb_log::error($sformatf(
                         "XTS install%s answered %s", cfg.xts_en ? " with XPN" : "", st.name()));
    end
    if (cfg.ks_ok(KS_192)) begin
      env.key.run_cmd(KCMD_INSTALL, c, KS_192, k2, jice_ctx_table::allow_all(), st, t, 1'b0, '0,
                      USE_XTS);
      if (st != KRSP_BAD_USAGE) begin
        jice_tb_log::error($sformatf("XTS-AES-192 install answered %s", st.name()));
      end
    end
    env.key.run_cmd(KCMD_INSTALL, c, KS_128, k2, jice_ctx_table::allow_all(), st, t, 1'b1,
                    jice_ctx_table::rand_salt(), USE_KEK);
    if (st != KRSP_BAD_USAGE) begin
      jice_tb_log::error($sformatf("KEK install with XPN answered %s", st.name()));
    end
    // The context is as it was: its GCM jobs run with its key.
    gcm_on(c, 4, "GCM job after installs answered BAD_USAGE");
    env.wait_all();
  endtask

  virtual task body();
    int unsigned     kek;
    key_size_e       ks_l   [$];
    longint unsigned stray0;
    read_vectors();
    bringup(2);
    keep_valid();
    stray0 = env.axi.n_attr_unknown;
    sizes(ks_l);
    new_gcm(cfg.rand_ks(), tgt);
    tgt_old = env.ctxs.get(tgt);
    make_rows();
    env.phase_name = "import fail: corrupted blobs";
    foreach (ks_l[i]) begin
      new_kek(ks_l[i], kek);
      corrupted(kek);
    end
    env.phase_name = "import fail: corrupted vector blobs";
    corrupted_vectors();
    env.phase_name = "import fail: malformed";
    malformed(kek);
    env.phase_name = "import fail: context and usage";
    ctx_and_usage(kek);
    env.phase_name = "import fail: key-load usage";
    bad_usage();
    env.wait_all();
    env.check_watched(rules);
    env.check_no_stray(stray0);
    if (env.sb.n_imported != 1) begin
      jice_tb_log::error($sformatf("%0d imports installed a target, 1 expected", env.sb.n_imported
                         ));
    end
    expect_checked(n_imports + n_gcm);
    jice_tb_log::info($sformatf("%0d failing imports checked, %0d GCM jobs", n_imports, n_gcm));
  endtask

endclass : jice_test_import_fail
