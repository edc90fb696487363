// jice_test_malformed: every descriptor check of the specification ("Memory and record
//                      formats", descriptor checks) ends its job with DESC_MALFORMED (phase
//                      DISPATCH) and no data access.
// Function: good jobs are built and one descriptor field is then broken per job: DU_SIZE
//           with ALG 0, ALG 2 (XTS) where XTS_EN is 0, ALG 1 (CMAC) where CMAC_EN is 0 (not
//           run where both are built), and 5..7 (reserved), ALG 3 or 4 on a GCM descriptor
//           (then it is an import descriptor and fails the first import check its GCM
//           fields break: DIR 0, an SG flag or the IV_INLINE flag, or TAG_LEN), ALG 1 on a
//           GCM descriptor
//           where CMAC_EN is 1 (then it is a CMAC descriptor and fails the first CMAC check
//           its GCM fields break: IV_INLINE, AAD_SG, DST_SG or IV_LEN), each
//           reserved bit of CTRL, SGCNT, AADLEN, PLDLEN and of the IV bytes 32..39 when the
//           IV is not inline, tag lengths not allowed, IV length 0 and above 64, an inline IV
//           above 16 bytes, a context at or above NUM_CTX (only where NUM_CTX < 256), an SG
//           flag with count 0 for each field, and each pointer in use with a bit at or above
//           AXI_ADDR_W. The model must give the intended check as the reason; watch rules
//           over every buffer of the job must see no read and no write. Jobs on a context
//           never installed end CTX_INVALID with no data access; jobs against a usage policy
//           end POLICY_DENIED. Near misses (pointer bits above AXI_ADDR_W in a pointer not in
//           use, an SG flag with count 0 on an empty field, IV bytes 32..39 set with an inline
//           IV) must complete normally. Each policy gets one job of 2..6 KiB of payload. No
//           AXI burst may fall outside every ring and job buffer the bench has registered:
//           a job's buffers are registered from its doorbell to its completion, so this
//           fails on a read issued after the completion of its job (a policy-denied job's
//           data is read, but before its completion). ALG 3 and 4 are algorithms of the
//           engine: a valid import under a KEK context completes OK and installs its target,
//           whose GCM jobs then run with the imported key.
class jice_test_malformed extends jice_test_base;

  jice_job          watched[$];
  jice_axi_err_rule rules  [$];

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  function jice_job_spec base_spec(int unsigned q);
    jice_job_spec s;
    s = env.gen.rand_spec(q);
    if (s.aad.size() == 0) s.aad = jice_job_gen::rand_bytes(1 + $urandom_range(60, 0));
    if (s.pld.size() == 0) begin
      if (s.dir == DIR_DEC)
        env.gen.make_dec(s, jice_job_gen::rand_bytes(1 + $urandom_range(90, 0)));
      else s.pld = jice_job_gen::rand_bytes(1 + $urandom_range(90, 0));
    end
    s.iv_inline = 1'b0;
    s.label = "malformed";
    return s;
  endfunction

  // Builds a job, applies the mutation, re-predicts and submits it with watch rules.
  task bad(int unsigned m, string reason, status_e st = ST_DESC_MALFORMED);
    jice_job_spec s;
    jice_job      j;
    int unsigned  q;
    int unsigned  b;
    q = $urandom_range(cfg.num_queues - 1, 0);
    s = base_spec(q);
    case (m)
      20, 21, 22: s.aad_sg_n = 2;
      23, 24, 25: s.src_sg_n = 2;
      26, 27, 28: s.dst_sg_n = 2;
      default: ;
    endcase
    if (m == 6) begin
      s.iv_inline = 1'b1;
      s.iv = jice_job_gen::rand_bytes(12);
    end
    j = env.gen.build(s);
    case (m)
      0: j.desc.ctrl.du_size = 2'($urandom_range(3, 1));
      1: begin  // an algorithm the configuration does not build: CMAC without CMAC_EN, XTS
        // without XTS_EN
        if (!cfg.cmac_en && !cfg.xts_en) j.desc.ctrl.alg = 3'($urandom_range(2, 1));
        else j.desc.ctrl.alg = cfg.cmac_en ? 3'(ALG_XTS) : 3'(ALG_CMAC);
      end
      14: begin  // CMAC_EN: a GCM descriptor with ALG 1 fails the first CMAC check it breaks
        j.desc.ctrl.alg = 3'(ALG_CMAC);
        if (j.desc.ctrl.iv_inline) reason = "CMAC: IV_INLINE set";
        else if (j.desc.ctrl.aad_sg) reason = "CMAC: AAD_SG set";
        else if (j.desc.ctrl.dst_sg) reason = "CMAC: DST_SG set";
        else reason = "CMAC: IV_LEN not zero";
      end
      12: j.desc.ctrl.alg = 3'($urandom_range(7, 5));
      13: begin  // a GCM descriptor with an import ALG: the first import check it breaks
        j.desc.ctrl.alg = 3'($urandom_range(4, 3));
        if (j.desc.ctrl.dir == DIR_ENC) reason = "import: DIR not 1";
        else if (j.desc.ctrl.iv_inline || j.desc.ctrl.aad_sg || j.desc.ctrl.src_sg ||
                 j.desc.ctrl.dst_sg)
          reason = "import: IV_INLINE or SG flag set";
        else reason = "import: TAG_LEN not zero";
      end
      2: j.desc.ctrl.rsvd23 = 1'b1;
      3: j.desc.sgcnt.rsvd = 2'($urandom_range(3, 1));
      4: j.desc.aad_len[31:24] = 8'($urandom_range(255, 1));
      5: j.desc.pld_len[31:24] = 8'($urandom_range(255, 1));
      6: begin  // inline IV above 16 bytes
        j.desc.ctrl.iv_len = 7'($urandom_range(64, 17));
      end
      7: j.desc.iv_field[127:64] = {32'($urandom), 32'($urandom)} | 64'h1;
      8: begin
        do b = $urandom_range(31, 0); while (tag_len_ok(5'(b)));
        j.desc.ctrl.tag_len = 5'(b);
      end
      9: j.desc.ctrl.iv_len = 7'd0;
      10: j.desc.ctrl.iv_len = 7'($urandom_range(127, 65));
      11: j.desc.ctrl.ctx = 8'($urandom_range(255, cfg.num_ctx));
      20: j.desc.sgcnt.aad_cnt = '0;
      23: j.desc.sgcnt.src_cnt = '0;
      26: j.desc.sgcnt.dst_cnt = '0;
      30: j.desc.iv_field[63:0] |= 64'h1 << $urandom_range(63, cfg.axi_addr_w);
      31: j.desc.aad_ptr |= 64'h1 << $urandom_range(63, cfg.axi_addr_w);
      32: j.desc.src_ptr |= 64'h1 << $urandom_range(63, cfg.axi_addr_w);
      33: j.desc.dst_ptr |= 64'h1 << $urandom_range(63, cfg.axi_addr_w);
      default: ;
    endcase
    env.gen.predict(j);
    if (j.refs[0].status != st || (reason != "" && j.refs[0].reason != reason)) begin
      jice_tb_log::error($sformatf(
                         "mutation %0d: the model gives %s (%s), expected %s (%s)",
                         m,
                         j.refs[0].status.name(),
                         j.refs[0].reason,
                         st.name(),
                         reason
                         ));
    end
    j.spec.label = $sformatf("malformed %0d: %s", m, reason);
    env.watch(j, rules);
    watched.push_back(j);
    env.submit(j);
  endtask

  // A job that must complete normally although a field looks odd.
  task near_miss(int unsigned m);
    jice_job_spec s;
    jice_job      j;
    s = env.gen.rand_spec();
    case (m)
      0: begin  // no AAD: AADPTR not in use
        s.aad = {};
        s.aad_sg_n = 0;
      end
      1: begin  // encryption without payload: SRCPTR not in use
        s.dir = DIR_ENC;
        s.pld = {};
        s.etag = {};
        s.src_sg_n = 0;
      end
      2: begin  // decryption without payload: DSTPTR not in use
        bytes_t none;
        env.gen.make_dec(s, none);
        s.dst_sg_n = 0;
      end
      3: begin  // inline IV: bytes 32..39 ignored
        s.iv = jice_job_gen::rand_bytes(12);
        s.iv_inline = 1'b1;
      end
      default: ;
    endcase
    j = env.gen.build(s);
    case (m)
      0: j.desc.aad_ptr = {32'($urandom), 32'($urandom)} | (64'h1 << 63);
      1: j.desc.src_ptr = {32'($urandom), 32'($urandom)} | (64'h1 << 63);
      2: j.desc.dst_ptr = {32'($urandom), 32'($urandom)} | (64'h1 << 63);
      3: j.desc.iv_field[127:64] = {32'($urandom), 32'($urandom)};
      default: ;
    endcase
    j.spec.label = $sformatf("near miss %0d", m);
    env.gen.predict(j);
    if (j.refs[0].status inside {ST_DESC_MALFORMED}) begin
      jice_tb_log::error(
          $sformatf("near miss %0d: the model gives DESC_MALFORMED (%s)", m, j.refs[0].reason));
    end
    env.submit(j);
  endtask

  // Jobs on a context never installed, and against each part of a usage policy.
  task ctx_and_policy();
    jice_job_spec s;
    jice_job      j;
    int unsigned  c;
    int unsigned  valid[$];
    policy_t      p;
    env.ctxs.valid_list(valid);
    c = cfg.num_ctx - 1;
    while (c > 0 && env.ctxs.get(c).valid) c--;
    for (int unsigned k = 0; k < 4; k++) begin
      s       = base_spec($urandom_range(cfg.num_queues - 1, 0));
      s.ctx   = c;
      s.label = "context never installed";
      j       = env.gen.build(s);
      if (j.refs[0].status != ST_CTX_INVALID) begin
        jice_tb_log::error($sformatf("%s: the model gives %s", j.describe(), j.refs[0].status.name()
                           ));
      end
      env.watch(j, rules);
      watched.push_back(j);
      env.submit(j);
    end
    // One context per policy restriction: no encryption, no decryption, no look-aside, and
    // queue 0 not allowed.
    for (int unsigned k = 0; k < 4; k++) begin
      int unsigned pc;
      pc = valid[k%valid.size()];
      p  = jice_ctx_table::allow_all();
      case (k)
        0: p.allow_enc = 1'b0;
        1: p.allow_dec = 1'b0;
        2: p.allow_la = 1'b0;
        default: p.allow_queue[0] = 1'b0;
      endcase
      env.wait_all();
      env.install_pol(pc, cfg.rand_ks(), jice_ctx_table::rand_key(), p);
      for (int unsigned n = 0; n < 3; n++) begin
        s     = env.gen.rand_spec((k == 3) ? 0 : -1);
        s.ctx = pc;
        if (k == 0) begin
          s.dir  = DIR_ENC;
          s.etag = {};
        end
        if (k == 1 && s.dir == DIR_ENC) env.gen.make_dec(s, s.pld);
        // One long job per policy: its reads outlast the NULL token by far, so a completion
        // written before the job's last read would come with reads after it.
        if (n == 0) begin
          if (s.dir == DIR_DEC)
            env.gen.make_dec(s, jice_job_gen::rand_bytes(2048 + $urandom_range(4096, 0)));
          else s.pld = jice_job_gen::rand_bytes(2048 + $urandom_range(4096, 0));
        end
        s.label = $sformatf("policy %0d", k);
        j = env.gen.build(s);
        if (j.refs[0].status != ST_POLICY_DENIED) begin
          jice_tb_log::error($sformatf(
                             "%s: the model gives %s", j.describe(), j.refs[0].status.name()));
        end
        env.submit(j);
      end
      env.wait_all();
      env.install(pc, cfg.rand_ks(), jice_ctx_table::rand_key());
    end
  endtask

  // A valid import (ALG 3 or 4) under a KEK on a free context into another free context,
  // then GCM jobs on the target with the imported key.
  task import_ok();
    jice_job_spec s;
    jice_job      j;
    int unsigned  kek;
    int unsigned  tgt;
    imp_attr_t    a;
    kek = 0;
    while (kek < cfg.num_ctx - 1 && env.ctxs.get(kek).valid) kek++;
    tgt = kek + 1;
    while (tgt < cfg.num_ctx - 1 && env.ctxs.get(tgt).valid) tgt++;
    env.install_kek(kek, cfg.rand_ks(), jice_ctx_table::rand_key());
    for (int unsigned k = 0; k < 2; k++) begin
      a = jice_import_ref::attr(tgt, cfg.rand_ks(), USE_GCM, jice_ctx_table::allow_all());
      s = env.gen.import_spec(
          $urandom_range(
              cfg.num_queues - 1, 0
          ),
          kek,
          (k == 0) ? ALG_KW_IMPORT : ALG_KWP_IMPORT,
          a,
          jice_ctx_table::rand_key()
      );
      s.label = "import, not malformed";
      j = env.gen.build(s);
      if (j.refs[0].status != ST_OK) begin
        jice_tb_log::error(
            $sformatf(
            "%s: the model gives %s (%s)", j.describe(), j.refs[0].status.name(), j.refs[0].reason
            ));
      end
      env.submit(j);
      env.wait_all();
      if (env.ctxs.get(tgt).key != s.exp_key) begin
        jice_tb_log::error($sformatf("%s: the target does not hold the imported key", j.describe()
                           ));
      end
      for (int unsigned n = 0; n < 2; n++) begin
        s     = env.gen.rand_spec();
        s.ctx = tgt;
        if (s.dir == DIR_DEC) env.gen.make_dec(s, jice_job_gen::rand_bytes($urandom_range(90, 0)));
        s.label = "GCM job on an imported key";
        void'(env.build_submit(s));
      end
      env.wait_all();
    end
  endtask

  virtual task body();
    longint unsigned stray0;
    stray0 = env.axi.n_attr_unknown;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    for (int unsigned r = 0; r < 2; r++) begin
      bad(0, "DU_SIZE not zero");
      if (!cfg.cmac_en || !cfg.xts_en) bad(1, "ALG not built");
      if (cfg.cmac_en) bad(14, "");
      bad(12, "ALG reserved");
      bad(13, "");
      bad(2, "CTRL reserved bit set");
      bad(3, "SGCNT reserved bit set");
      bad(4, "AADLEN reserved bit set");
      bad(5, "PLDLEN reserved bit set");
      bad(7, "IV bytes 32..39 not zero");
      bad(8, "TAG_LEN not allowed");
      bad(9, "IV_LEN 0 or above 64");
      bad(10, "IV_LEN 0 or above 64");
      bad(6, "inline IV above 16 bytes");
      if (cfg.num_ctx < 256) bad(11, "CTX out of range");
      bad(20, "AAD SG count 0");
      bad(23, "source SG count 0");
      bad(26, "destination SG count 0");
      if (cfg.axi_addr_w < 64) begin
        bad(30, "IV pointer above AXI_ADDR_W");
        bad(31, "AADPTR above AXI_ADDR_W");
        bad(32, "SRCPTR above AXI_ADDR_W");
        bad(33, "DSTPTR above AXI_ADDR_W");
      end
      for (int unsigned m = 0; m < 4; m++) near_miss(m);
      for (int unsigned k = 0; k < 6; k++) void'(env.build_submit(env.gen.rand_spec()));
    end
    if (cfg.num_ctx >= 256) begin
      jice_tb_log::info("CTX out of range not run: NUM_CTX = 256 covers every 8-bit index");
    end
    if (cfg.cmac_en && cfg.xts_en) begin
      jice_tb_log::info("ALG not built not run: the configuration builds CMAC and XTS");
    end
    env.wait_all();
    ctx_and_policy();
    env.wait_all();
    import_ok();
    env.wait_all();
    env.check_watched(rules);
    env.check_no_stray(stray0);
  endtask

endclass : jice_test_malformed
