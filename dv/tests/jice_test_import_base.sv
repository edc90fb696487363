// jice_test_import_base: base of the key import tests ("Memory and record formats", "Key
//                        import descriptor"; "Chain unit and return path").
// Function: contexts handed out one by one (never used twice in a test, so a context's
//           history is the test's), key-encryption keys installed over the key-load port
//           with usage KEK, import jobs built from the model's wrap of a key or from a given
//           blob, each checked at its construction to be predicted with the status the test
//           intends (so a test cannot pass on a case it did not make); GCM jobs on a context
//           (both directions, AAD and payload of a few blocks), checked by the scoreboard
//           against the model with the key the context table holds, which is the imported
//           key once the import's completion was checked; inline XPN frames on a context;
//           the key-wrap vector file; and the check that the table learnt an import.
class jice_test_import_base extends jice_test_base;

  bit             used_ctx[int unsigned];
  jice_kw_vectors kwv;
  int unsigned    n_imports;
  int unsigned    n_gcm;
  int unsigned    n_frames;

  function new(string n, jice_env e);
    super.new(n, e);
    n_imports = 0;
    n_gcm     = 0;
    n_frames  = 0;
  endfunction

  // Key sizes of the configuration.
  function void sizes(ref key_size_e l[$]);
    l = {};
    for (int k = 0; k < 3; k++) if (cfg.ks_ok(key_size_e'(k))) l.push_back(key_size_e'(k));
  endfunction

  // A context not handed out (or released since), preferring one that is not valid; error
  // when none is left.
  function int unsigned take_ctx();
    int unsigned c;
    for (int pass = 0; pass < 2; pass++) begin
      c = $urandom_range(cfg.num_ctx - 1, 0);
      for (int unsigned k = 0; k < cfg.num_ctx; k++) begin
        if (!used_ctx.exists(c) && (pass == 1 || !env.ctxs.get(c).valid)) begin
          used_ctx[c] = 1'b1;
          return c;
        end
        c = (c + 1) % cfg.num_ctx;
      end
    end
    jice_tb_log::error("test construction: no free context left");
    return 0;
  endfunction

  // Marks every context valid now as handed out (kept for the test's own use).
  function void keep_valid();
    int unsigned l[$];
    env.ctxs.valid_list(l);
    foreach (l[k]) used_ctx[l[k]] = 1'b1;
  endfunction

  // Contexts handed out may be handed out again (a new phase of the test).
  function void release_ctx(int unsigned c);
    used_ctx.delete(c);
  endfunction

  // A new context with a key-encryption key (random when key is not given).
  task new_kek(key_size_e ks, output int unsigned c, input logic [255:0] key = '0);
    c = take_ctx();
    if (key == '0) key = jice_ctx_table::rand_key();
    env.install_kek(c, ks, key);
    if (!env.ctxs.get(c).valid || env.ctxs.get(c).state.usage != USE_KEK) begin
      jice_tb_log::error($sformatf("KEK install on context %0d not answered DONE", c));
    end
  endtask

  // A new context with a random GCM key of size ks.
  task new_gcm(key_size_e ks, output int unsigned c);
    c = take_ctx();
    env.install(c, ks, jice_ctx_table::rand_key());
  endtask

  function imp_attr_t attr(int unsigned tgt, key_size_e ks, usage_e u, bit xpn = 1'b0,
                           logic [31:0] ssci = '0);
    return jice_import_ref::attr(tgt, ks, u, jice_ctx_table::allow_all(), xpn, ssci);
  endfunction

  function int unsigned rand_q();
    return $urandom_range(cfg.num_queues - 1, 0);
  endfunction

  // Builds an import job, checks that the model predicts the intended status (test
  // construction) and submits it.
  function jice_job submit_import(jice_job_spec s, status_e intended, string label);
    jice_job j;
    s.label = label;
    j = env.gen.build(s);
    expect_pred(j, intended);
    env.submit(j);
    n_imports++;
    return j;
  endfunction

  // An import of a key (and salt with XPN) wrapped by the model under KEK context kek.
  function jice_job import_key(int unsigned q, int unsigned kek, alg_e alg, imp_attr_t a,
                               logic [255:0] key, logic [95:0] salt = '0, string label = "import");
    return submit_import(env.gen.import_spec(q, kek, alg, a, key, salt), ST_OK, label);
  endfunction

  // A GCM job on context c, direction d, with a few blocks of AAD and payload.
  function jice_job_spec gcm_spec(int unsigned c, dir_e d, string label);
    jice_job_spec s;
    bytes_t       pt;
    s     = env.gen.rand_spec();
    s.ctx = c;
    s.aad = jice_job_gen::rand_bytes($urandom_range(48, 0));
    pt    = jice_job_gen::rand_bytes($urandom_range(80, 1));
    if (d == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end
    s.label = label;
    return s;
  endfunction

  // n GCM jobs on context c, alternating directions, on random queues; each must be predicted
  // OK (the context is a valid GCM context).
  function void gcm_on(int unsigned c, int unsigned n, string label);
    jice_job j;
    for (int unsigned k = 0; k < n; k++) begin
      j = env.gen.build(gcm_spec(c, (k % 2 == 0) ? DIR_ENC : DIR_DEC, label));
      expect_pred(j, ST_OK);
      env.submit(j);
      n_gcm++;
    end
  endfunction

  // After its completion: the context table holds the import's key for its target (the
  // scoreboard learnt it from the completion), with the attributes' usage.
  function void expect_learnt(jice_job j);
    jice_ctx_info_t x;
    x = env.ctxs.get(j.refs[0].target());
    if (!j.completed || j.matched < 0 || !x.valid || x.key != j.spec.exp_key ||
        x.state.usage != usage_e'(j.spec.imp_attr.usage) ||
        x.state.xpn != j.spec.imp_attr.xpn) begin
      jice_tb_log::error(
          $sformatf("%s: the import's key is not the target's after completion", j.describe()));
    end
  endfunction

  // Inline frames on an XPN context c (both directions, every protection mode), predicted
  // by the model with the context's key, SSCI and salt as the table holds them.
  task xpn_frames(int unsigned c, int unsigned n);
    jice_il_frame fs[$];
    if (!env.il_seq.used) env.il_seq.enable(1'b1);
    env.il_seq.xpn_frames(c, n, $sformatf("XPN frame on imported context %0d", c), fs);
    n_frames += fs.size();
  endtask

  // The key-wrap vector file (+keywrap_vectors=<path>).
  function void read_vectors();
    string path;
    if (!$value$plusargs("keywrap_vectors=%s", path)) path = "dv/tests/cases/keywrap_vectors.txt";
    kwv = new();
    void'(kwv.read(path));
  endfunction

  // The case of a name; error when the file lacks it.
  function int vec(string n);
    int k;
    k = kwv.find(n);
    if (k < 0) jice_tb_log::error({"key-wrap vector file lacks the case ", n});
    return k;
  endfunction

  // The key and salt of a vector's plaintext laid out by attributes a.
  function void vec_key(int k, imp_attr_t a, output logic [255:0] key, output logic [95:0] salt);
    int unsigned nk;
    nk   = jice_import_ref::key_bytes(a.key_size);
    key  = jice_bytes::to_key(jice_bytes::head(kwv.pt[k], nk));
    salt = '0;
    if (a.xpn && kwv.pt[k].size() >= nk + 12) begin
      for (int unsigned i = 0; i < 12; i++) salt[95-8*i-:8] = kwv.pt[k][nk+i];
    end
  endfunction

  // An import of vector k's blob into the target of a under KEK context kek, which is first
  // (re)installed with the vector's KEK; the key and salt expected are the vector's.
  task import_vec(int k, int unsigned q, int unsigned kek, imp_attr_t a, output jice_job j,
                  input string label = "vector import");
    jice_job_spec s;
    env.install_kek(kek, kwv.kek_ks[k], kwv.kek[k]);
    s = env.gen.import_blob(q, kek, kwv.alg[k], a, kwv.blob[k]);
    vec_key(k, a, s.exp_key, s.exp_salt);
    s.has_exp = kwv.pass[k];
    j = submit_import(s, kwv.pass[k] ? ST_OK : ST_UNWRAP_FAIL, {label, " ", kwv.name[k]});
  endtask

  function string ks_name(key_size_e ks);
    return (ks == KS_128) ? "128" : (ks == KS_192) ? "192" : "256";
  endfunction

endclass : jice_test_import_base
