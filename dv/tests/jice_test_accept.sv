// jice_test_accept: the acceptance run of the requirement: 10,000 random look-aside jobs
//                   (+JOBS=N to change) across all queues, key sizes, IV lengths 1..64, AAD
//                   and payload 0..9 KiB and every tag length, matched against the reference
//                   model. Longer than the CI budget: run by the acceptance suite.
// Function: a random share of the decryptions (+FORGE_PCT=P percent, default 10) is forged
//           after the model encrypted them: one bit of the expected tag, of the ciphertext
//           or of the AAD flipped; the model must predict AUTH_FAIL for each, and the count of
//           AUTH_FAIL completions must equal the count of forged jobs.
//           At most 96 jobs outstanding; per job the queue, key size, IV length, tag length,
//           direction, SG use and AAD and payload lengths are counted, and reported at the
//           end. With at least MIN_SPAN jobs the test fails unless the jobs spanned every
//           queue, every configured key size, every IV length 1..64, every tag length, both
//           directions, SG lists on each field, and AAD and payload from 0 to over 8 KiB.
//           AES-CMAC jobs (+CMAC_JOBS=M, default a quarter of the GCM jobs where the
//           configuration builds CMAC, 0 where it does not) are spread evenly among the GCM
//           jobs, on CMAC contexts of every configured key size (GCM jobs keep to the GCM
//           contexts): either direction, MAC lengths 4..16, messages of 0..9 KiB around block
//           boundaries, SG sources, a tenth of the verifies with a wrong MAC or message (the
//           model must predict AUTH_FAIL for exactly those, and they count with the forged
//           decryptions). Every CMAC job must be checked by the scoreboard; with at least
//           MIN_CMAC_SPAN CMAC jobs the test fails unless they spanned every configured key
//           size in both directions, every MAC length 4..16, the empty message and one over
//           8 KiB, an SG source and a failing verify. Asked for CMAC jobs where the
//           configuration builds none, the test fails.
//           AES-XTS jobs (+XTS_JOBS=M, default a quarter of the GCM jobs where the
//           configuration builds XTS, 0 where it does not) are spread evenly among the GCM
//           jobs on four XTS contexts (jice_xts_mix; GCM jobs keep to the GCM contexts); each
//           must be predicted OK and checked by the scoreboard, and with at least
//           MIN_XTS_SPAN of them the test fails unless they spanned both XTS key sizes in
//           both directions, every DU_SIZE, single and multi-unit payloads, a short last
//           unit, every residue modulo 16, an SG list and a payload over 8 KiB. Asked for XTS
//           jobs where the configuration builds none, the test fails.
class jice_test_accept extends jice_test_base;

  localparam int unsigned MIN_SPAN = 2000;
  localparam int unsigned IV_MAX = 64;
  localparam int unsigned BIG = 8192;
  localparam int unsigned MIN_CMAC_SPAN = 500;
  localparam int unsigned MIN_XTS_SPAN = 500;

  int unsigned n_queue[int unsigned];
  int unsigned n_ks[int unsigned];
  int unsigned n_iv[int unsigned];
  int unsigned n_tag[int unsigned];
  int unsigned n_dir[int unsigned];
  int unsigned n_sg                                                   [3];
  int unsigned n_empty;
  int unsigned max_aad_n;
  int unsigned max_pld_n;
  int unsigned n_forged;
  // CMAC jobs
  int unsigned n_cm;
  int unsigned n_cm_ks_dir[int unsigned];  // key size x 2 + direction
  int unsigned n_cm_tl[int unsigned];
  int unsigned n_cm_sg;
  int unsigned n_cm_empty;
  int unsigned n_cm_fail;
  int unsigned max_cm_n;
  jice_xts_mix xmix;  // the XTS jobs of the mix (XTS_EN)

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  static function void count(ref int unsigned m[int unsigned], input int unsigned k);
    if (m.exists(k)) m[k]++;
    else m[k] = 1;
  endfunction

  function void record(jice_job j);
    jice_job_spec s;
    s = j.spec;
    count(n_queue, s.qid);
    count(n_ks, int'(j.cands[0].state.key_size));
    count(n_iv, s.iv.size());
    count(n_tag, s.tag_len);
    count(n_dir, int'(s.dir));
    if (j.desc.ctrl.aad_sg) n_sg[0]++;
    if (j.desc.ctrl.src_sg) n_sg[1]++;
    if (j.desc.ctrl.dst_sg) n_sg[2]++;
    if (s.aad.size() == 0 && s.pld.size() == 0) n_empty++;
    if (s.aad.size() > max_aad_n) max_aad_n = s.aad.size();
    if (s.pld.size() > max_pld_n) max_pld_n = s.pld.size();
  endfunction

  function void record_cmac(jice_job j);
    jice_job_spec s;
    s = j.spec;
    n_cm++;
    count(n_cm_ks_dir, 2 * int'(j.cands[0].state.key_size) + int'(s.dir));
    count(n_cm_tl, s.tag_len);
    if (j.desc.ctrl.src_sg) n_cm_sg++;
    if (s.pld.size() == 0) n_cm_empty++;
    if (s.pld.size() > max_cm_n) max_cm_n = s.pld.size();
  endfunction

  // A CMAC job: a verify whose expected MAC is not the model's MAC of its message under the
  // context's key must be predicted AUTH_FAIL (counted as forged), every other one OK.
  function void intend_cmac(jice_job j);
    jice_ctx_info_t x;
    bit             bad;
    x = j.cands[0];
    bad = (j.spec.dir == DIR_DEC) && !jice_bytes::equal(
        j.spec.etag, jice_cmac_ref::mac(x.key, x.state.key_size, j.spec.pld, j.spec.tag_len));
    if (bad) begin
      n_forged++;
      n_cm_fail++;
    end
    if (j.refs[0].status != (bad ? ST_AUTH_FAIL : ST_OK)) begin
      jice_tb_log::error(
          $sformatf("%s: the reference model predicts %s", j.describe(), j.refs[0].status.name()));
    end
  endfunction

  function void check_cmac_span(int unsigned m);
    string miss;
    miss = "";
    for (int k = 0; k < 3; k++) begin
      if (cfg.ks_ok(
              key_size_e'(k)
          ) && !(n_cm_ks_dir.exists(
              2 * k
          ) && n_cm_ks_dir.exists(
              2 * k + 1
          )))
        miss = {miss, " key size x direction"};
    end
    for (int unsigned k = 4; k <= 16; k++) begin
      if (!n_cm_tl.exists(k)) miss = {miss, $sformatf(" MAC length %0d", k)};
    end
    if (n_cm_sg == 0) miss = {miss, " SG source"};
    if (n_cm_empty == 0) miss = {miss, " empty message"};
    if (n_cm_fail == 0) miss = {miss, " failing verify"};
    if (max_cm_n < BIG) miss = {miss, " message over 8 KiB"};
    jice_tb_log::info($sformatf(
                      {
                        "CMAC span: %0d jobs, %0d key size x direction pairs, %0d MAC lengths, ",
                        "%0d SG sources, %0d empty, %0d failing verifies, largest message %0d bytes"
                      },
                      n_cm,
                      n_cm_ks_dir.size(),
                      n_cm_tl.size(),
                      n_cm_sg,
                      n_cm_empty,
                      n_cm_fail,
                      max_cm_n
                      ));
    if (m >= MIN_CMAC_SPAN && miss != "") begin
      jice_tb_log::error({"the acceptance CMAC jobs did not span:", miss});
    end
  endfunction

  // Flips one bit of the expected tag, the ciphertext or the AAD of a decryption (the tag when
  // the chosen field is empty).
  static function void forge(jice_job_spec s);
    int unsigned f;
    int unsigned k;
    f = $urandom_range(2, 0);
    if (f == 1 && s.pld.size() == 0) f = 0;
    if (f == 2 && s.aad.size() == 0) f = 0;
    case (f)
      1: begin
        k = $urandom_range(s.pld.size() - 1, 0);
        s.pld[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      2: begin
        k = $urandom_range(s.aad.size() - 1, 0);
        s.aad[k] ^= 8'(1 << $urandom_range(7, 0));
      end
      default: begin
        k = $urandom_range(s.etag.size() - 1, 0);
        s.etag[k] ^= 8'(1 << $urandom_range(7, 0));
      end
    endcase
    s.label = {s.label, ", forged"};
  endfunction

  function void check_span(int unsigned n);
    string miss;
    miss = "";
    for (int unsigned k = 0; k < cfg.num_queues; k++) begin
      if (!n_queue.exists(k)) miss = {miss, " queue"};
    end
    for (int k = 0; k < 3; k++) begin
      if (cfg.ks_ok(key_size_e'(k)) && !n_ks.exists(k)) miss = {miss, " key size"};
    end
    for (int unsigned k = 1; k <= IV_MAX; k++) begin
      if (!n_iv.exists(k)) miss = {miss, $sformatf(" IV length %0d", k)};
    end
    for (int unsigned k = 0; k < 7; k++) begin
      if (!n_tag.exists(jice_job_gen::TAG_LENS[k])) miss = {miss, " tag length"};
    end
    if (n_dir.size() < 2) miss = {miss, " direction"};
    foreach (n_sg[k]) if (n_sg[k] == 0) miss = {miss, " SG list"};
    if (n_empty == 0) miss = {miss, " empty job"};
    // n_forged also counts the failing CMAC verifies (n_cm_fail).
    if (n_forged == n_cm_fail) miss = {miss, " forged decryption"};
    if (max_aad_n < BIG || max_pld_n < BIG) miss = {miss, " AAD or payload over 8 KiB"};
    jice_tb_log::info($sformatf(
                      {
                        "acceptance span: %0d jobs, %0d queues, %0d key sizes, %0d IV lengths, ",
                        "%0d tag lengths, %0d directions, SG lists %0d/%0d/%0d, %0d empty, ",
                        "%0d forged, largest AAD %0d and payload %0d bytes"
                      },
                      n,
                      n_queue.size(),
                      n_ks.size(),
                      n_iv.size(),
                      n_tag.size(),
                      n_dir.size(),
                      n_sg[0],
                      n_sg[1],
                      n_sg[2],
                      n_empty,
                      n_forged - n_cm_fail,
                      max_aad_n,
                      max_pld_n
                      ));
    if (n >= MIN_SPAN && miss != "") begin
      jice_tb_log::error({"the acceptance jobs did not span:", miss});
    end
  endfunction

  virtual task body();
    int unsigned     n;
    int unsigned     forge_pct;
    jice_job         j;
    jice_job_spec    s;
    bit              forged;
    longint unsigned n_auth;
    int unsigned     m;
    int unsigned     n_gcm_ctx;
    int unsigned     gcm_ctx   [$];
    int unsigned     cm_ctx    [$];
    key_size_e       ks;
    int unsigned     k_cm;
    int unsigned     m_x;
    int unsigned     k_x;
    n = cfg.jobs_given ? cfg.jobs : 10_000;
    if (!$value$plusargs("FORGE_PCT=%d", forge_pct)) forge_pct = 10;
    if (!$value$plusargs("CMAC_JOBS=%d", m)) m = cfg.cmac_en ? n / 4 : 0;
    if (m > 0 && !cfg.cmac_en) begin
      jice_tb_log::error(
          $sformatf("%0d CMAC jobs asked for, but %s builds no AES-CMAC (CMAC_EN 0)", m, cfg.name));
      m = 0;
    end
    if (!$value$plusargs("XTS_JOBS=%d", m_x)) m_x = cfg.xts_en ? n / 4 : 0;
    n_forged = 0;
    n_cm = 0;
    n_cm_sg = 0;
    n_cm_empty = 0;
    n_cm_fail = 0;
    max_cm_n = 0;
    // GCM contexts first; four CMAC contexts (from the bottom) and four XTS contexts (from
    // the top, jice_xts_mix) among the rest.
    n_gcm_ctx = (cfg.num_ctx < 64) ? cfg.num_ctx : 64;
    if (n_gcm_ctx + ((m > 0) ? 4 : 0) + ((m_x > 0) ? 4 : 0) > cfg.num_ctx) begin
      n_gcm_ctx = cfg.num_ctx - ((m > 0) ? 4 : 0) - ((m_x > 0) ? 4 : 0);
    end
    bringup(n_gcm_ctx);
    // GCM jobs on the GCM contexts; CMAC contexts of every configured key size beside them.
    env.ctxs.valid_list(gcm_ctx);
    env.gen.ctx_pool = gcm_ctx;
    if (m > 0) begin
      for (int unsigned c = 0; c < cfg.num_ctx && cm_ctx.size() < 4; c++) begin
        if (env.ctxs.get(c).valid) continue;
        ks = key_size_e'(cm_ctx.size() % 3);
        if (!cfg.ks_ok(ks)) ks = cfg.rand_ks();
        env.install_pol(c, ks, jice_ctx_table::rand_key(), jice_ctx_table::allow_all(), 1'b0, '0,
                        USE_CMAC);
        if (env.ctxs.get(c).state.usage != USE_CMAC) begin
          jice_tb_log::error($sformatf("CMAC install on context %0d failed", c));
        end
        cm_ctx.push_back(c);
      end
      env.gen.cmac_max = 9216;
    end
    // XTS jobs: XTS contexts beside the GCM ones, which alone take the GCM jobs.
    if (m_x > 0) begin
      xmix = new(env);
      xmix.setup(4);
    end
    random_coalescing();
    env.gen.max_aad = 9216;
    env.gen.max_pld = 9216;
    env.gen.big_pct = 5;
    n_sg = '{0, 0, 0};
    n_empty = 0;
    max_aad_n = 0;
    max_pld_n = 0;
    k_cm = 0;
    k_x = 0;
    for (int unsigned k = 0; k < n; k++) begin
      while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      // CMAC jobs spread evenly: the k_cm-th of m follows GCM job k * m / n.
      while (k_cm < m && longint'(k_cm) * n <= longint'(k) * m) begin
        j = env.gen.build(env.gen.rand_cmac_spec(-1, cm_ctx));
        intend_cmac(j);
        record_cmac(j);
        env.submit(j);
        k_cm++;
        while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      end
      // XTS jobs spread evenly: the k_x-th of m_x follows GCM job k * m_x / n.
      while (k_x < m_x && longint'(k_x) * n <= longint'(k) * m_x) begin
        env.submit(xmix.next());
        k_x++;
        while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      end
      s = env.gen.rand_spec();
      forged = (s.dir == DIR_DEC) && ($urandom_range(99, 0) < forge_pct);
      if (forged) forge(s);
      j = env.gen.build(s);
      if (forged) begin
        n_forged++;
        if (j.refs[0].status != ST_AUTH_FAIL) begin
          jice_tb_log::error(
              $sformatf("%s: the reference model predicts %s", j.describe(), j.refs[0].status.name()
              ));
        end
      end
      record(j);
      env.submit(j);
      if ((k + 1) % 500 == 0) jice_tb_log::info($sformatf("%0d of %0d jobs submitted", k + 1, n));
    end
    while (k_cm < m) begin
      while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      j = env.gen.build(env.gen.rand_cmac_spec(-1, cm_ctx));
      intend_cmac(j);
      record_cmac(j);
      env.submit(j);
      k_cm++;
    end
    while (k_x < m_x) begin
      while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      env.submit(xmix.next());
      k_x++;
    end
    env.wait_all(20_000_000);
    expect_checked(n + m + m_x);
    if (env.sb.n_cmac < longint'(m)) begin
      jice_tb_log::error($sformatf("%0d CMAC jobs checked, %0d submitted", env.sb.n_cmac, m));
    end
    if (m_x > 0) begin
      if (env.sb.n_xts < longint'(m_x)) begin
        jice_tb_log::error($sformatf("%0d XTS jobs checked, %0d submitted", env.sb.n_xts, m_x));
      end
      xmix.check_span(MIN_XTS_SPAN);
    end
    n_auth = env.sb.n_status.exists(int'(ST_AUTH_FAIL)) ? env.sb.n_status[int'(ST_AUTH_FAIL)] : 0;
    if (n_auth != longint'(n_forged)) begin
      jice_tb_log::error($sformatf(
                         "%0d AUTH_FAIL completions for %0d forged decryptions", n_auth, n_forged));
    end
    check_span(n);
    if (m > 0) check_cmac_span(m);
  endtask

endclass : jice_test_accept
