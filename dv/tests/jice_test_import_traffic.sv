// jice_test_import_traffic: key imports under look-aside and inline traffic, with jobs of the
//                           target queued around them, and the remanence of unwrapped bits
//                           ("Chain unit and return path", "Install hand-off and
//                           serialization", "Ends of a chain"; "Context store, key-load port
//                           and H-power unit", "Key import install"; "Queue scheduler", "Key
//                           import" and "Completions in ring order per queue").
// Function: random GCM jobs on every queue over a pool of contexts and inline frames of both
//           directions on another context run throughout. Rounds, each with a fresh import
//           into one target context T that holds an old key:
//             - on the import's queue, jobs of T queued before the import (ring order: they
//               are dispatched before it and must use the old key, their only candidate) and
//               after it (held by the scheduler until the import's slot is released: the new
//               key only);
//             - on the other queues, jobs of T submitted while the import runs, each with both
//               keys as candidates; per queue, in ring order, once one has used the new key no
//               later one may use the old key;
//             - rounds alternate passing imports (a random key, mode and size) and failing
//               ones (a corrupted blob: UNWRAP_FAIL, every job of T with the old key only).
//           Remanence, with traffic stopped and the engine idle: after a failed import, the
//           scan of jice_tb_key_scan finds no 64-bit word of the failed unwrap (every A and
//           R value of every step, from the model's inverse cipher) anywhere; after a passed
//           one, no such word of its unwrap in the chain unit, the key-load sequencer's
//           command registers, GHASH or the tag unit (the context store holds the key by
//           design, and on a pass the AES keeps the last steps' values until later tokens
//           reload it: "Install hand-off and serialization"), while the new key is found in
//           the context store (the scan can see it); the KEK's inverse-cipher key is found in
//           no chain-unit structure.
class jice_test_import_traffic extends jice_test_import_base;

  bit          stop;
  int unsigned pool      [$];
  int unsigned il_ctx;
  int unsigned n_traffic;
  jice_job     either    [$];  // jobs of T with both keys as candidates, this round

  function new(string n, jice_env e);
    super.new(n, e);
    n_traffic = 0;
  endfunction

  // Random GCM jobs on the pool until stop.
  task traffic();
    jice_job j;
    while (!stop) begin
      if (env.outstanding() < 24) begin
        j = env.gen.build(env.gen.rand_spec());
        env.submit(j);
        n_traffic++;
      end else begin
        repeat (8) @(posedge env.ctl.clk);
      end
    end
  endtask

  // A job of context c on queue q made with key info x: an encryption, or a decryption of a
  // plaintext encrypted under x (correct tag), so that x decrypts it OK.
  function jice_job_spec spec_with(int unsigned c, int unsigned q, jice_ctx_info_t x, dir_e d,
                                   string label);
    jice_job_spec s;
    bytes_t       pt;
    bytes_t       ct;
    bytes_t       tag;
    s     = env.gen.rand_spec(q);
    s.ctx = c;
    s.aad = jice_job_gen::rand_bytes($urandom_range(40, 0));
    pt    = jice_job_gen::rand_bytes($urandom_range(200, 1));
    if (d == DIR_ENC) begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end else begin
      jice_gcm_ref::encrypt(x.key, x.state.key_size, s.iv, s.aad, pt, s.tag_len, ct, tag);
      s.dir  = DIR_DEC;
      s.pld  = ct;
      s.etag = tag;
    end
    s.label = label;
    return s;
  endfunction

  // A job of T whose only candidate is x.
  function jice_job job_with(int unsigned t, int unsigned q, jice_ctx_info_t x, string label);
    jice_job j;
    j = env.gen.build(spec_with(t, q, x, dir_e'($urandom_range(1, 0)), label));
    j.cands    = '{x};
    j.cand_tag = '{-1};
    env.gen.predict(j);
    if (j.refs[0].status != ST_OK) begin
      jice_tb_log::error(
          $sformatf("test construction: %s predicted %s", j.describe(), j.refs[0].status.name()));
    end
    return j;
  endfunction

  // Every A and R value of the unwrap W^-1 of blob under the KEK (the indexed form of
  // "Key unwrap", computed with the model's inverse cipher).
  function void unwrap_words(logic [255:0] kek, key_size_e ks, bytes_t blob,
                             ref logic [63:0] words[$]);
    logic [31:0] w[$];
    logic [63:0] r[$];
    logic [63:0] a;
    logic [127:0] b;
    int unsigned n;
    words = {};
    n     = blob.size() / 8 - 1;
    jice_aes_ref::expand_key(kek, ks, w);
    a = jice_keywrap_ref::semiblock(blob, 0);
    for (int unsigned i = 1; i <= n; i++) r.push_back(jice_keywrap_ref::semiblock(blob, i));
    for (int j = 5; j >= 0; j--) begin
      for (int i = n; i >= 1; i--) begin
        b = jice_aes_ref::inv_cipher(w, {a ^ 64'(n * j + i), r[i-1]});
        a = b[127:64];
        r[i-1] = b[63:0];
        words.push_back(a);
        words.push_back(b[63:0]);
      end
    end
  endfunction

  // One scan of the design, engine idle.
  task scan(string what);
    jice_key_scan::request();
    repeat (3) @(posedge env.ctl.clk);
    jice_tb_log::info($sformatf(
                      "scan %s: %0d words (%0d bits) against %0d windows, %0d hits",
                      what,
                      jice_key_scan::n_words,
                      jice_key_scan::n_bits,
                      jice_key_scan::num_windows(),
                      jice_key_scan::n_hits
                      ));
    foreach (jice_key_scan::hit_msgs[k]) jice_tb_log::info({"  ", jice_key_scan::hit_msgs[k]});
  endtask

  // Structures of the chain unit and of the key-load sequencer's command registers, which
  // must hold nothing of an import once it has ended.
  static function bit import_side(string w);
    return (w.len() >= 6 && w.substr(0, 5) == "chain.") ||
        (w.len() >= 11 && w.substr(0, 10) == "ctx.keyport") ||
        (w.len() >= 6 && w.substr(0, 5) == "ghash.") || (w.len() >= 4 && w.substr(0, 3) == "tag.");
  endfunction

  // The remanence scans after an import (passed: ok set) of blob under KEK context kek.
  task remanence(bit ok, int unsigned kek, bytes_t blob, logic [255:0] new_key, key_size_e nks);
    logic           [63:0] words[$];
    jice_ctx_info_t        k;
    k = env.ctxs.get(kek);
    unwrap_words(k.key, k.state.key_size, blob, words);
    jice_key_scan::clear_secrets();
    foreach (words[i])
      jice_key_scan::add_bits($sformatf("unwrap word %0d", i), 2048'(words[i]), 64);
    jice_key_scan::add_bits("KEK inverse-cipher key", 2048'(jice_aes_ref::inv_key(
                            k.key, k.state.key_size) >> (256 - 32 * jice_aes_ref::nk(
                            k.state.key_size))), 32 * jice_aes_ref::nk(k.state.key_size));
    scan(ok ? "after a passed import" : "after a failed import");
    foreach (jice_key_scan::where_hit[w]) begin
      string sec;
      sec = jice_key_scan::where_hit[w];
      if (sec == "KEK inverse-cipher key") begin
        if (w.len() >= 6 && w.substr(0, 5) == "chain.") begin
          jice_tb_log::error($sformatf("%s holds the KEK's inverse-cipher key", w));
        end
      end else if (!ok || import_side(w)) begin
        jice_tb_log::error($sformatf(
                           "%s holds %s of the %s import", w, sec, ok ? "passed" : "failed"));
      end
    end
    if (jice_key_scan::words_in("chain") == 0) begin
      jice_tb_log::error("scan: no word of the chain unit read");
    end
    if (ok) begin
      // The scan can see: the imported key is in the context store.
      jice_key_scan::clear_secrets();
      jice_key_scan::add_key("imported", new_key, nks, cfg.lanes);
      scan("for the imported key");
      if (jice_key_scan::hits_in("ctx") == 0) begin
        jice_tb_log::error("scan: the imported key is not found in the context store");
      end
    end
  endtask

  // One round: an import into T on queue q with jobs of T around it.
  task round(int unsigned r, int unsigned kek, int unsigned t, bit pass, bit scan_after);
    jice_ctx_info_t old;
    jice_ctx_info_t nw;
    jice_job_spec   s;
    jice_job        imp;
    jice_job        pre_jobs [$];
    jice_job        post_jobs[$];
    jice_job        j;
    int unsigned    q;
    key_size_e      ks;
    alg_e           alg;
    imp_attr_t      a;
    int unsigned    fb;
    q   = rand_q();
    old = env.ctxs.get(t);
    ks  = cfg.rand_ks();
    alg = ($urandom_range(1, 0) == 1) ? ALG_KWP_IMPORT : ALG_KW_IMPORT;
    a   = attr(t, ks, USE_GCM);
    s   = env.gen.import_spec(q, kek, alg, a, jice_ctx_table::rand_key());
    if (!pass) begin
      fb = $urandom_range(s.blob.size() - 1, 0);
      s.blob[fb] = s.blob[fb] ^ 8'(1 << $urandom_range(7, 0));
      s.has_exp = 1'b0;
    end
    s.label = $sformatf("round %0d import (%s)", r, pass ? "passing" : "corrupted");
    imp = env.gen.build(s);
    if (imp.refs[0].status != (pass ? ST_OK : ST_UNWRAP_FAIL)) begin
      jice_tb_log::error(
          $sformatf("test construction: %s predicted %s", imp.describe(), imp.refs[0].status.name()
          ));
    end
    nw = imp.refs[0].target_after(old);
    // Jobs of T on the import's queue, before and after it in ring order.
    for (int k = 0; k < 3; k++)
      pre_jobs.push_back(job_with(t, q, old, "job of T before the import"));
    for (int k = 0; k < 3; k++)
      post_jobs.push_back(job_with(t, q, nw, "job of T after the import"));
    stop               = 1'b0;
    env.il_seq.bg_stop = 1'b0;
    fork
      traffic();
      env.il_seq.traffic(il_ctx, "inline frame during an import");
    join_none
    repeat ($urandom_range(200, 0)) @(posedge env.ctl.clk);
    foreach (pre_jobs[k]) env.submit(pre_jobs[k]);
    env.submit(imp);
    n_imports++;
    foreach (post_jobs[k]) env.submit(post_jobs[k]);
    n_gcm += 6;
    // Jobs of T on the other queues while the import runs: either key.
    either = {};
    for (int k = 0; k < 8 && !imp.completed; k++) begin
      int unsigned oq;
      oq = rand_q();
      if (oq == q && cfg.num_queues > 1) oq = (q + 1) % cfg.num_queues;
      j = env.gen.build(spec_with(t, oq, old, dir_e'(k % 2), "job of T on another queue"));
      j.cands    = '{old};
      j.cand_tag = '{-1};
      env.gen.predict(j);
      if (pass) env.gen.add_cand(j, nw, 1);
      env.submit(j);
      either.push_back(j);
      n_gcm++;
      repeat ($urandom_range(300, 50)) @(posedge env.ctl.clk);
    end
    while (!imp.completed) @(posedge env.ctl.clk);
    stop               = 1'b1;
    env.il_seq.bg_stop = 1'b1;
    env.wait_all();
    env.il_seq.wait_done();
    check_order(r);
    if (pass) expect_learnt(imp);
    else if (env.ctxs.get(t).key != old.key) begin
      jice_tb_log::error($sformatf("round %0d: a failed import changed the target", r));
    end
    if (scan_after) remanence(pass, kek, s.blob, nw.key, ks);
    // T with its key as the table holds it now.
    gcm_on(t, 2, "job of T after the round");
    env.wait_all();
  endtask

  // Per queue in ring order: after a job of T used the new key, none uses the old one.
  function void check_order(int unsigned r);
    bit seen_new[int unsigned];
    jice_job l[$];
    l = either;
    l.sort() with (item.cr_seq);
    foreach (l[k]) begin
      int unsigned oq;
      oq = l[k].qid();
      if (l[k].matched == 1) seen_new[oq] = 1'b1;
      else if (l[k].matched == 0 && seen_new.exists(oq)) begin
        jice_tb_log::error(
            $sformatf(
            "round %0d: %s: old key after a new-key job of queue %0d", r, l[k].describe(), oq));
      end
    end
  endfunction

  virtual task body();
    int unsigned kek;
    int unsigned t;
    int unsigned n_rounds;
    read_vectors();
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx / 2 : 6);
    keep_valid();
    env.ctxs.valid_list(pool);
    il_ctx = pool[0];
    void'(pool.pop_front());
    env.gen.ctx_pool = pool;
    env.il_seq.enable(1'b1);
    env.il_seq.set_attrs(il_ctx, {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd64, 1'b1);
    new_kek(cfg.rand_ks(), kek);
    new_gcm(cfg.rand_ks(), t);
    n_rounds = 6;
    for (int unsigned r = 0; r < n_rounds; r++) begin
      env.phase_name = $sformatf("import traffic: round %0d", r);
      round(r, kek, t, (r % 2 == 0), (r == 2 || r == 3));
    end
    expect_checked(n_imports + n_gcm + n_traffic);
    env.il_expect_checked(env.il_seq.n_bg);
    jice_tb_log::info($sformatf(
                      "%0d imports, %0d jobs of the target, %0d traffic jobs, %0d inline frames",
                      n_imports,
                      n_gcm,
                      n_traffic,
                      env.il_seq.n_bg
                      ));
  endtask

endclass : jice_test_import_traffic
