// jice_test_xts: AES-XTS jobs (IEEE Std 1619-2018, XTS-AES-128 and -256) through jice_top.
// Function: needs a configuration with XTS_EN (cfg.xts_en): without it the test fails at
//           once (XTS is not built there; the test never passes by skipping). XTS contexts
//           installed over the key-load port with Key1 and Key2 (key sizes of the
//           configuration of 128 and 256 bits); then, every job checked by the scoreboard
//           against the reference model and, for vectors, against the published output:
//           - the vectors of IEEE Std 1619-2018 annex B (dv/tests/fixtures/xts_ieee1619.txt;
//             the one with Key1 = Key2 is the refusal case of top_xts_err) and of the Python
//             cryptography package (dv/tests/cases/xts_vectors.txt: every length residue,
//             whole, 512-byte and 4 KiB units), each encrypted and decrypted, in batches of
//             contexts, with random SG lists and buffer alignment (+XTS_VEC_MAX=N limits the
//             cryptography vectors, default all);
//           - random XTS jobs (+JOBS=N, default 200): lengths 16 bytes to +max_len (9 KiB by
//             default) in every unit size, both directions, tweak values that carry and
//             wrap, SG lists, on every queue, mixed with random GCM jobs on GCM contexts;
//           - round trips: the output of each random XTS job of the last pass, as it was in
//             memory at the job's completion (spec.keep_out: the queue sequence frees the
//             buffers then), decrypted (or encrypted) again on its context with its tweak and
//             unit size, must give the job's input (the published output of the second job).
//             A round trip shows that the two directions are inverse; a unit tweak schedule
//             wrong the same way in both would pass it: the multi-unit cryptography vectors
//             check the schedule.
class jice_test_xts extends jice_test_base;

  int unsigned xts_ctx[$];
  int unsigned gcm_ctx[$];

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Fails when the configuration does not build XTS.
  function bit need_xts();
    if (cfg.xts_en) return 1'b1;
    jice_tb_log::error(
        $sformatf(
        "%s: XTS_EN is 0 in %s (AES-XTS not built): the XTS test cannot run", name, cfg.name));
    return 1'b0;
  endfunction

  // Key sizes of XTS in this configuration.
  function void xts_sizes(ref key_size_e l[$]);
    l = {};
    if (cfg.ks_ok(KS_128)) l.push_back(KS_128);
    if (cfg.ks_ok(KS_256)) l.push_back(KS_256);
  endfunction

  // A random key pair of size ks with Key1 and Key2 different.
  static function void rand_pair(key_size_e ks, output logic [255:0] k1, output logic [255:0] k2);
    k1 = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), ks);
    do
    k2 = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), ks);
    while (jice_xts_ref::keys_equal(
        k1, k2, ks
    ));
  endfunction

  // Installs n XTS contexts on indices not in use, from the top of the index range.
  task install_xts_ctxs(int unsigned n);
    key_size_e           sz [$];
    logic        [255:0] k1;
    logic        [255:0] k2;
    krsp_e               st;
    int unsigned         c;
    xts_sizes(sz);
    if (sz.size() == 0) begin
      jice_tb_log::error("no XTS key size (128 or 256) in the configuration");
      return;
    end
    c = cfg.num_ctx;
    while (xts_ctx.size() < n && c > 0) begin
      c--;
      if (env.ctxs.get(c).valid) continue;
      rand_pair(sz[xts_ctx.size()%sz.size()], k1, k2);
      env.install_xts(c, sz[xts_ctx.size()%sz.size()], k1, k2, st);
      if (st != KRSP_DONE)
        jice_tb_log::error($sformatf("XTS install of context %0d: %s", c, st.name()));
      else xts_ctx.push_back(c);
    end
    env.ctxs.usage_list(USE_GCM, gcm_ctx);
    env.gen.ctx_pool = gcm_ctx;
    env.gen.xts_pool = xts_ctx;
  endtask

  // The common start of the XTS tests: GCM contexts, queues, XTS contexts.
  task xts_bringup(int unsigned n_xts);
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx / 2 : 4);
    install_xts_ctxs(n_xts);
    env.gen.max_pld = cfg.max_len_given ? cfg.max_len : 9216;
  endtask

  // A vector job: enc (pt in, ct out) or dec, with random SG use and alignment.
  function jice_job_spec vec_spec(int unsigned c, jice_xts_vectors v, int unsigned k, dir_e dir);
    jice_job_spec s;
    s = env.gen.xts_spec(
        $urandom_range(
            cfg.num_queues - 1, 0
        ),
        c,
        dir,
        (dir == DIR_ENC) ? v.pt[k] : v.ct[k],
        v.tweak[k],
        v.du_size[k]
    );
    s.has_exp = 1'b1;
    s.exp_out = (dir == DIR_ENC) ? v.ct[k] : v.pt[k];
    if ($urandom_range(99, 0) < 30) s.src_sg_n = $urandom_range(5, 1);
    if ($urandom_range(99, 0) < 30) s.dst_sg_n = $urandom_range(5, 1);
    s.align = ($urandom_range(1, 0) == 1) ? 0 : 16;
    s.label = {"vector ", v.name[k]};
    return s;
  endfunction

  // Every vector of a file, both directions, in batches over the XTS contexts (each
  // context re-installed with the vector's pair, after the jobs of its last batch).
  task run_vectors(string path, bit annex, int unsigned max_n);
    jice_xts_vectors v;
    krsp_e           st;
    int unsigned     n;
    int unsigned     b;
    v = new();
    if (!v.read(path, annex)) return;
    n = 0;
    b = 0;
    for (int unsigned k = 0; k < v.size() && n < max_n; k++) begin
      if (!cfg.ks_ok(v.ks[k])) continue;
      if (jice_xts_ref::keys_equal(v.key1[k], v.key2[k], v.ks[k])) begin
        jice_tb_log::info($sformatf("%s: Key1 = Key2, the refusal case of top_xts_err", v.name[k]));
        continue;
      end
      if (b == xts_ctx.size()) begin
        env.wait_all();
        b = 0;
      end
      env.install_xts(xts_ctx[b], v.ks[k], v.key1[k], v.key2[k], st);
      if (st != KRSP_DONE) begin
        jice_tb_log::error($sformatf("%s: install of the vector's keys: %s", v.name[k], st.name()));
        continue;
      end
      void'(env.build_submit(vec_spec(xts_ctx[b], v, k, DIR_ENC)));
      void'(env.build_submit(vec_spec(xts_ctx[b], v, k, DIR_DEC)));
      b++;
      n++;
    end
    env.wait_all();
    jice_tb_log::info($sformatf("%0d vectors of %s, both directions", n, path));
    if (n == 0) jice_tb_log::error({"no vector of ", path, " ran"});
  endtask

  // The output bytes of a completed job as they were in memory at its completion (the queue
  // sequence frees a job's buffers when it takes the completion, so the job must have been
  // built with spec.keep_out; reading the destination afterwards gives the fill value).
  function bytes_t output_of(jice_job j);
    if (!j.spec.keep_out) begin
      jice_tb_log::error($sformatf("bench: %s was not built with keep_out", j.describe()));
    end else if (j.out_got.size() != j.spec.pld.size()) begin
      jice_tb_log::error($sformatf(
                         "bench: %s kept %0d output bytes of %0d",
                         j.describe(),
                         j.out_got.size(),
                         j.spec.pld.size()
                         ));
    end
    return j.out_got;
  endfunction

  // n random XTS jobs (a GCM job among every four) and then the round trip of each XTS job
  // that ended OK.
  task run_random_xts(int unsigned n);
    jice_job      xj   [$];
    jice_job      j;
    jice_job_spec s;
    int unsigned  n_rt;
    for (int unsigned k = 0; k < n; k++) begin
      while (env.outstanding() >= 32) repeat (16) @(posedge env.ctl.clk);
      if (gcm_ctx.size() > 0 && $urandom_range(3, 0) == 0) begin
        void'(env.build_submit(env.gen.rand_spec()));
      end
      s = env.gen.rand_xts_spec();
      s.keep_out = 1'b1;
      j = env.build_submit(s);
      xj.push_back(j);
    end
    env.wait_all();
    n_rt = 0;
    foreach (xj[k]) begin
      if (!xj[k].completed || xj[k].cpl.status != ST_OK) continue;
      while (env.outstanding() >= 32) repeat (16) @(posedge env.ctl.clk);
      s = env.gen.xts_spec(
          xj[k].spec.qid,
          xj[k].spec.ctx,
          (xj[k].spec.dir == DIR_ENC) ? DIR_DEC : DIR_ENC,
          output_of(
              xj[k]
          ),
          xj[k].spec.tweak,
          xj[k].spec.du_size
      );
      s.has_exp = 1'b1;
      s.exp_out = xj[k].spec.pld;
      s.label = "round trip";
      void'(env.build_submit(s));
      n_rt++;
    end
    env.wait_all();
    jice_tb_log::info($sformatf("%0d random XTS jobs, %0d round trips", n, n_rt));
    if (n_rt < n / 2) jice_tb_log::error($sformatf("only %0d of %0d XTS jobs ended OK", n_rt, n));
  endtask

  virtual task body();
    int unsigned     n;
    int unsigned     vmax;
    longint unsigned c0;
    if (!need_xts()) return;
    xts_bringup((cfg.num_ctx >= 16) ? 6 : 4);
    if (xts_ctx.size() == 0) return;
    c0 = env.sb.n_checked;
    env.phase_name = "xts: IEEE Std 1619-2018 vectors";
    run_vectors("dv/tests/fixtures/xts_ieee1619.txt", 1'b1, 1000);
    env.phase_name = "xts: cryptography vectors";
    if (!$value$plusargs("XTS_VEC_MAX=%d", vmax)) vmax = 100_000;
    run_vectors("dv/tests/cases/xts_vectors.txt", 1'b0, vmax);
    // Random jobs on the XTS contexts, which hold the last vectors' pairs now.
    env.phase_name = "xts: random";
    n = cfg.jobs_given ? cfg.jobs : 200;
    run_random_xts(n);
    expect_checked(32'(c0) + n);
  endtask

endclass : jice_test_xts
