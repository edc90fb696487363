// jice_test_zeroize_remanence: no key-derived bits stay in the engine after a zeroize is
//                              answered ("Context store, key-load port and H-power unit").
// Function: random keys of every configured size on several contexts, two of them (the
//           victim among them) installed again with extended packet numbers, a random SSCI
//           and salt, and used first by inline frames (both directions, checked against the
//           model); random jobs on every context (both directions, IVs of 96 bits and
//           others, SG lists), the last batch on the victim. Then:
//             1. zeroize of the victim: right after its response, the bench reads every
//                structure of jice_tb_key_scan and fails on any 64-bit window of the
//                victim's key, key schedule, H or H^2..H^q (from the reference model), or of
//                its SSCI and salt word;
//             2. jobs on the other contexts, then zeroize-all: right after its response the
//                same read fails on any window of any key installed in the test, of its
//                schedule, H or powers, of any SSCI and salt word installed, of every job's
//                E(K,J0), GHASH sum, full tag and IV-hash J0, and of the IV of every XPN
//                frame (all from the model).
//           Before each zeroize the same scan must find the secrets in the context store
//           and the SSCI and salt word of an installed XPN context somewhere (so a scan that
//           cannot see fails), and every unit must have had words read. Afterwards keys are
//           installed again (one with XPN), jobs and frames checked, so the engine works.
class jice_test_zeroize_remanence extends jice_test_base;

  jice_job      jobs  [$];
  int unsigned  n_sub;
  string        groups[$];
  jice_il_frame frames[$];  // inline frames of the XPN contexts

  function new(string n, jice_env e);
    super.new(n, e);
    n_sub  = 0;
    groups = '{"ctx", "fmt", "aes", "route", "ghash", "tag"};
  endfunction

  function void sub(jice_job_spec s);
    jice_job j;
    j = env.build_submit(s);
    jobs.push_back(j);
    n_sub++;
  endfunction

  // A random job on context c; every third one has an IV that is not 96 bits.
  function jice_job_spec spec_on(int unsigned c, int unsigned k);
    jice_job_spec s;
    bytes_t       pt;
    s = env.gen.rand_spec();
    s.ctx = c;
    if (k % 3 == 0) begin
      s.iv        = jice_job_gen::rand_bytes($urandom_range(64, 13));
      s.iv_inline = 1'b0;
    end
    s.aad = jice_job_gen::rand_bytes($urandom_range(80, 0));
    pt    = jice_job_gen::rand_bytes($urandom_range(300, 1));
    if (k % 2 == 0) env.gen.make_dec(s, pt);
    else begin
      s.dir  = DIR_ENC;
      s.pld  = pt;
      s.etag = {};
    end
    s.label = $sformatf("on context %0d before a zeroize", c);
    return s;
  endfunction

  // The secrets of the jobs run so far, from the model.
  function void add_job_secrets();
    bytes_t ct;
    bytes_t tag;
    foreach (jobs[k]) begin
      jice_job        j;
      jice_ctx_info_t c;
      j = jobs[k];
      c = j.cands[0];
      if (!c.valid) continue;
      if (j.spec.dir == DIR_ENC) begin
        jice_gcm_ref::encrypt(c.key, c.state.key_size, j.spec.iv, j.spec.aad, j.spec.pld, 16, ct,
                              tag);
      end else begin
        ct = j.spec.pld;
      end
      jice_key_scan::add_job($sformatf("job %0d", j.id), c.key, c.state.key_size, j.spec.iv,
                             j.spec.aad, ct);
    end
  endfunction

  // Inline frames on XPN context c (installed with XPN before): transmit and receive, every
  // mode, sent through the sequence and checked against the model.
  task xpn_frames(int unsigned c, int unsigned n);
    jice_il_frame fs[$];
    env.il_seq.xpn_frames(c, n, $sformatf("XPN frame on context %0d", c), fs);
    foreach (fs[k]) frames.push_back(fs[k]);
  endtask

  // The salt words and frame IVs of the XPN contexts, for the scan after zeroize-all.
  function void add_xpn_secrets();
    foreach (env.ctxs.salts_seen[k]) begin
      jice_key_scan::add_salt($sformatf("installed salt %0d", k), env.ctxs.salts_seen[k]);
    end
    foreach (frames[k])
    jice_key_scan::add_iv($sformatf("frame %0d", frames[k].id), frames[k].pred[0].iv_used);
  endfunction

  // The SSCI and salt word (secret name starting with what) must be found before a zeroize.
  function void salt_present(string what, string secret);
    if (jice_key_scan::hits_named(secret) == 0) begin
      jice_tb_log::error($sformatf("%s: no word holds %s (SSCI and salt)", what, secret));
    end
  endfunction

  // One scan of the design; returns the number of words with a secret window.
  task scan(string what, output int unsigned hits);
    jice_key_scan::request();
    repeat (3) @(posedge env.ctl.clk);
    hits = jice_key_scan::n_hits;
    jice_tb_log::info($sformatf(
                      "scan %s: %0d words (%0d bits) read against %0d secret windows, %0d hits",
                      what,
                      jice_key_scan::n_words,
                      jice_key_scan::n_bits,
                      jice_key_scan::num_windows(),
                      hits
                      ));
    foreach (groups[g]) begin
      if (jice_key_scan::words_in(groups[g]) == 0) begin
        jice_tb_log::error($sformatf("scan %s: no word of unit %s read", what, groups[g]));
      end
    end
  endtask

  // After a zeroize: every hit is an error.
  task scan_clean(string what);
    int unsigned hits;
    scan(what, hits);
    foreach (jice_key_scan::where_hit[w]) begin
      jice_tb_log::error($sformatf("%s: %s holds bits of %s", what, w, jice_key_scan::where_hit[w]
                         ));
    end
    foreach (jice_key_scan::hit_msgs[k]) jice_tb_log::info({"  ", jice_key_scan::hit_msgs[k]});
  endtask

  // Before a zeroize: the secrets must be found in the context store.
  task scan_present(string what);
    int unsigned hits;
    scan(what, hits);
    foreach (jice_key_scan::where_hit[w]) begin
      jice_tb_log::info($sformatf("  %s: %s holds bits of %s", what, w, jice_key_scan::where_hit[w]
                        ));
    end
    if (jice_key_scan::hits_in("ctx") == 0) begin
      jice_tb_log::error($sformatf(
                         "%s: no secret found in the context store before the zeroize", what));
    end
  endtask

  virtual task body();
    int unsigned    vl     [$];
    int unsigned    victim;
    int unsigned    other;
    jice_ctx_info_t vinfo;
    int unsigned    n_ctx;
    n_ctx = (cfg.num_ctx < 8) ? cfg.num_ctx : 8;
    bringup(n_ctx);
    env.ctxs.valid_list(vl);
    victim = vl[$urandom_range(vl.size()-1, 0)];
    other = (vl[0] == victim) ? vl[vl.size()-1] : vl[0];
    // XPN contexts installed and used first: the victim and one other.
    env.phase_name = "zeroize remanence: XPN frames";
    env.il_seq.enable(1'b1);
    env.install_xpn(victim, env.ctxs.get(victim).state.key_size, jice_ctx_table::rand_key(),
                    jice_ctx_table::rand_salt());
    env.install_xpn(other, env.ctxs.get(other).state.key_size, jice_ctx_table::rand_key(),
                    jice_ctx_table::rand_salt());
    xpn_frames(victim, 8);
    xpn_frames(other, 8);
    env.il_seq.wait_done();
    vinfo = env.ctxs.get(victim);
    // Traffic on every context, then a batch on the victim.
    env.phase_name = "zeroize remanence: traffic";
    for (int unsigned k = 0; k < 24; k++) sub(spec_on(vl[k%vl.size()], k));
    env.wait_all();
    for (int unsigned k = 0; k < 6; k++) sub(spec_on(victim, k));
    env.wait_all();
    // Zeroize of the victim.
    env.phase_name = "zeroize remanence: zeroize one";
    jice_key_scan::clear_secrets();
    jice_key_scan::add_key($sformatf("context %0d", victim), vinfo.key, vinfo.state.key_size,
                           cfg.lanes);
    jice_key_scan::add_salt($sformatf("context %0d", victim), vinfo.salt);
    scan_present("before the zeroize of the victim");
    salt_present("before the zeroize of the victim", $sformatf("context %0d SSCI", victim));
    env.zeroize(victim);
    env.il_seq.zeroized(victim);
    if (env.ctxs.get(victim).valid) jice_tb_log::error("zeroize of the victim not answered DONE");
    scan_clean($sformatf("after the zeroize of context %0d", victim));
    // Jobs on the others, then zeroize-all.
    env.phase_name = "zeroize remanence: zeroize all";
    env.ctxs.valid_list(vl);
    for (int unsigned k = 0; k < 12; k++) sub(spec_on(vl[k%vl.size()], k));
    env.wait_all();
    jice_key_scan::clear_secrets();
    foreach (env.ctxs.keys_seen[k]) begin
      jice_key_scan::add_key($sformatf("installed key %0d", k), env.ctxs.keys_seen[k],
                             env.ctxs.sizes_seen[k], cfg.lanes);
    end
    add_job_secrets();
    add_xpn_secrets();
    scan_present("before zeroize-all");
    salt_present("before zeroize-all", "installed salt");
    env.zeroize_all();
    env.il_seq.clear();
    if (env.ctxs.num_valid() != 0) jice_tb_log::error("zeroize-all not answered DONE");
    scan_clean("after zeroize-all");
    // The engine works again.
    env.phase_name = "zeroize remanence: keys again";
    env.install_random(n_ctx);
    env.ctxs.valid_list(vl);
    env.install_xpn(vl[0], env.ctxs.get(vl[0]).state.key_size, jice_ctx_table::rand_key(),
                    jice_ctx_table::rand_salt());
    xpn_frames(vl[0], 4);
    for (int unsigned k = 0; k < 12; k++) begin
      env.ctxs.valid_list(vl);
      sub(spec_on(vl[k%vl.size()], k));
    end
    env.wait_all();
    env.il_seq.wait_done();
    expect_checked(n_sub);
    env.il_expect_checked(frames.size());
  endtask

endclass : jice_test_zeroize_remanence
