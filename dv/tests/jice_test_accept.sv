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
  localparam int unsigned MIN_XTS_SPAN = 500;

  int unsigned n_queue[int unsigned];
  int unsigned n_ks[int unsigned];
  int unsigned n_iv[int unsigned];
  int unsigned n_tag[int unsigned];
  int unsigned n_dir[int unsigned];
  int unsigned n_sg                                      [3];
  int unsigned n_empty;
  int unsigned max_aad_n;
  int unsigned max_pld_n;
  int unsigned n_forged;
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
    if (n_forged == 0) miss = {miss, " forged decryption"};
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
                      n_forged,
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
    int unsigned     m_x;
    int unsigned     k_x;
    n = cfg.jobs_given ? cfg.jobs : 10_000;
    if (!$value$plusargs("FORGE_PCT=%d", forge_pct)) forge_pct = 10;
    if (!$value$plusargs("XTS_JOBS=%d", m_x)) m_x = cfg.xts_en ? n / 4 : 0;
    n_forged = 0;
    bringup((cfg.num_ctx < 64) ? cfg.num_ctx : 64);
    // XTS jobs: XTS contexts beside the GCM ones, which alone take the GCM jobs.
    if (m_x > 0) begin
      int unsigned gl[$];
      env.ctxs.valid_list(gl);
      env.gen.ctx_pool = gl;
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
    k_x = 0;
    for (int unsigned k = 0; k < n; k++) begin
      while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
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
    while (k_x < m_x) begin
      while (env.outstanding() >= 96) repeat (16) @(posedge env.ctl.clk);
      env.submit(xmix.next());
      k_x++;
    end
    env.wait_all(20_000_000);
    expect_checked(n + m_x);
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
  endtask

endclass : jice_test_accept
