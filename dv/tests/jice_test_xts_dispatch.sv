// jice_test_xts_dispatch: the XTS descriptor checks and the XTS install, in every
//                         configuration.
// Function: where XTS_EN is 1 (zonal-gateway): XTS descriptors built good and then broken
//           in one field each end with DESC_MALFORMED (phase DISPATCH) and make no data
//           access (specification, "Memory and record formats", "XTS descriptor (ALG 2)",
//           XTS checks at dispatch): DU_SIZE 3; PLDLEN 0 .. 15 (each unit size); a last
//           512-byte or 4 KiB unit of 1 .. 15 bytes; IV_INLINE clear; AAD_SG set; TAG_LEN,
//           AADLEN, SGCNT[9:0] or AADPTR not zero; IV_LEN not 16; a reserved bit of CTRL,
//           SGCNT, AADLEN or PLDLEN. The model must predict DESC_MALFORMED for each (test
//           construction), the scoreboard checks the completion, watch rules over the
//           job's buffers must see no access. Near misses (PLDLEN 16, a last unit of exactly
//           16 bytes) complete OK. Where XTS_EN is 0 (body-controller): a well-formed XTS
//           descriptor ends DESC_MALFORMED with no data access, and an XTS INSTALL is
//           answered BAD_USAGE and leaves the context as it was (a GCM context keeps
//           serving its GCM jobs, an invalid one stays invalid).
class jice_test_xts_dispatch extends jice_test_base;

  jice_job          watched[$];
  jice_axi_err_rule rules  [$];
  jice_test_xts     x;
  int unsigned      n_bad;

  function new(string n, jice_env e);
    super.new(n, e);
    x     = new(n, e);
    n_bad = 0;
  endfunction

  // An XTS spec on context c (valid or not) with n payload bytes in units du.
  function jice_job_spec spec_on(int unsigned c, int unsigned n, du_size_e du);
    jice_job_spec s;
    s = env.gen.xts_spec(
        $urandom_range(
            cfg.num_queues - 1, 0
        ),
        c,
        ($urandom_range(
            1, 0
        ) == 1) ? DIR_DEC : DIR_ENC,
        jice_job_gen::rand_bytes(
            n
        ),
        jice_job_gen::rand_tweak(),
        du
    );
    if ($urandom_range(3, 0) == 0) s.src_sg_n = $urandom_range(3, 1);
    if ($urandom_range(3, 0) == 0) s.dst_sg_n = $urandom_range(3, 1);
    return s;
  endfunction

  // Builds the spec's job, applies mutation m to its descriptor, re-predicts, checks the
  // prediction (st) and submits it with watch rules when st is DESC_MALFORMED.
  task one(jice_job_spec s, int unsigned m, string what, status_e st = ST_DESC_MALFORMED);
    jice_job j;
    j = env.gen.build(s);
    case (m)
      1: j.desc.ctrl.du_size = 2'd3;
      2: j.desc.ctrl.iv_inline = 1'b0;
      3: j.desc.ctrl.aad_sg = 1'b1;
      4: j.desc.ctrl.tag_len = 5'($urandom_range(16, 1));
      5: j.desc.aad_len[23:0] = 24'($urandom_range(4096, 1));
      6: j.desc.sgcnt.aad_cnt = 10'($urandom_range(1023, 1));
      7: j.desc.aad_ptr = 64'($urandom_range(32'h7fff_fff0, 16));
      8: begin
        do j.desc.ctrl.iv_len = 7'($urandom_range(127, 0)); while (j.desc.ctrl.iv_len == 7'd16);
      end
      9: j.desc.ctrl.rsvd23 = 1'b1;
      10: j.desc.sgcnt.rsvd = 2'($urandom_range(3, 1));
      11: j.desc.aad_len[31:24] = 8'($urandom_range(255, 1));
      12: j.desc.pld_len[31:24] = 8'($urandom_range(255, 1));
      default: ;  // the spec's own fields (PLDLEN, DU_SIZE) break the rule, or none
    endcase
    env.gen.predict(j);
    if (j.refs[0].status != st) begin
      jice_tb_log::error($sformatf(
                         "test construction: %s: the model gives %s (%s), expected %s",
                         what,
                         j.refs[0].status.name(),
                         j.refs[0].reason,
                         st.name()
                         ));
    end
    j.spec.label = $sformatf("xts dispatch: %s", what);
    if (st == ST_DESC_MALFORMED) begin
      env.watch(j, rules);
      watched.push_back(j);
      n_bad++;
    end
    env.submit(j);
  endtask

  task checks_built(int unsigned c);
    du_size_e    du;
    int unsigned u;
    for (int unsigned r = 0; r < 2; r++) begin
      du = du_size_e'(r % 3);
      one(spec_on(c, $urandom_range(600, 16), du), 1, "DU_SIZE 3");
      for (int unsigned d = 0; d < 3; d++) begin
        one(spec_on(c, $urandom_range(15, 0), du_size_e'(d)), 0, "PLDLEN below 16");
      end
      for (int unsigned d = 1; d < 3; d++) begin
        u = (d == 1) ? 512 : 4096;
        one(spec_on(c, u * $urandom_range(2, 1) + $urandom_range(15, 1), du_size_e'(d)), 0,
            "last data unit below 16 bytes");
        one(spec_on(c, u * $urandom_range(2, 1) + 16, du_size_e'(d)), 0,
            "near miss: last data unit of 16 bytes", ST_OK);
      end
      one(spec_on(c, 16, du), 0, "near miss: PLDLEN 16", ST_OK);
      one(spec_on(c, $urandom_range(300, 16), du), 2, "IV_INLINE clear");
      one(spec_on(c, $urandom_range(300, 16), du), 3, "AAD_SG set");
      one(spec_on(c, $urandom_range(300, 16), du), 4, "TAG_LEN not zero");
      one(spec_on(c, $urandom_range(300, 16), du), 5, "AADLEN not zero");
      one(spec_on(c, $urandom_range(300, 16), du), 6, "SGCNT[9:0] not zero");
      one(spec_on(c, $urandom_range(300, 16), du), 7, "AADPTR not zero");
      one(spec_on(c, $urandom_range(300, 16), du), 8, "IV_LEN not 16");
      one(spec_on(c, $urandom_range(300, 16), du), 9, "CTRL reserved bit set");
      one(spec_on(c, $urandom_range(300, 16), du), 10, "SGCNT reserved bit set");
      one(spec_on(c, $urandom_range(300, 16), du), 11, "AADLEN reserved bit set");
      one(spec_on(c, $urandom_range(300, 16), du), 12, "PLDLEN reserved bit set");
    end
  endtask

  // XTS_EN = 0: an XTS descriptor is an algorithm the configuration lacks; an XTS INSTALL
  // is BAD_USAGE and changes nothing.
  task checks_not_built();
    int unsigned            vl   [$];
    int unsigned            cg;
    int unsigned            cu;
    krsp_e                  st;
    logic           [255:0] k1;
    logic           [255:0] k2;
    jice_ctx_info_t         prev;
    key_size_e              ks;
    env.ctxs.valid_list(vl);
    cg = vl[0];
    cu = 0;
    while (cu < cfg.num_ctx && env.ctxs.get(cu).valid) cu++;
    for (int unsigned k = 0; k < 6; k++) begin
      one(spec_on(cg, $urandom_range(700, 16), du_size_e'(k % 3)), 0,
          "XTS descriptor without XTS_EN");
    end
    env.wait_all();
    foreach (vl[k]) begin
      if (k > 1) break;
      prev = env.ctxs.get(vl[k]);
      ks   = cfg.rand_ks();
      jice_test_xts::rand_pair(ks, k1, k2);
      env.install_xts(vl[k], ks, k1, k2, st);
      if (st != KRSP_BAD_USAGE) begin
        jice_tb_log::error($sformatf(
                           "XTS install without XTS_EN on context %0d: %s", vl[k], st.name()));
      end
      if (env.ctxs.get(vl[k]).key != prev.key || !env.ctxs.get(vl[k]).valid) begin
        jice_tb_log::error("the context table changed on BAD_USAGE");
      end
    end
    if (cu < cfg.num_ctx) begin
      ks = cfg.rand_ks();
      jice_test_xts::rand_pair(ks, k1, k2);
      env.install_xts(cu, ks, k1, k2, st);
      if (st != KRSP_BAD_USAGE) begin
        jice_tb_log::error($sformatf("XTS install without XTS_EN on context %0d: %s", cu, st.name()
                           ));
      end
    end
    // The GCM contexts still serve their jobs with their keys (checked against the model).
    for (int unsigned k = 0; k < 8; k++) void'(env.build_submit(env.gen.rand_spec()));
  endtask

  virtual task body();
    longint unsigned stray0;
    stray0 = env.axi.n_attr_unknown;
    if (cfg.xts_en) begin
      x.xts_bringup(2);
      if (x.xts_ctx.size() == 0) return;
      env.gen.max_pld = 1024;
      checks_built(x.xts_ctx[0]);
      for (int unsigned k = 0; k < 6; k++) void'(env.build_submit(env.gen.rand_xts_spec()));
    end else begin
      bringup((cfg.num_ctx < 8) ? cfg.num_ctx / 2 : 4);
      checks_not_built();
    end
    env.wait_all();
    env.check_watched(rules);
    foreach (watched[k]) begin
      if (!watched[k].completed || watched[k].cpl.status != ST_DESC_MALFORMED) begin
        jice_tb_log::error({watched[k].describe(), ": not completed with DESC_MALFORMED"});
      end
    end
    env.check_no_stray(stray0);
    if (n_bad == 0) jice_tb_log::error("no XTS descriptor check ran");
    jice_tb_log::info($sformatf(
                      "%0d XTS descriptors ended DESC_MALFORMED (XTS_EN %0d)", n_bad, cfg.xts_en));
  endtask

endclass : jice_test_xts_dispatch
