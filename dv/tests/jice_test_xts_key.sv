// jice_test_xts_key: XTS keys through jice_top: refusal of Key1 = Key2, XTS pairs by key
//                    import, and rotation of XTS contexts under traffic.
// Function: needs a configuration with XTS_EN (fails at once without it, never skips).
//           - Key-load port: an XTS INSTALL whose Key2 equals Key1 over the key size (an
//             installed XTS context; a context never installed; an AES-128 pair equal in
//             [255:128] and different below) is answered BAD_KEY2 and changes nothing: the
//             XTS jobs that follow on the installed context are checked against the model
//             with the old pair, those on the context never installed end CTX_INVALID
//             (specification, "Memory and record formats", key-load responses).
//           - Key import (KW and KWP, each XTS key size) of an XTS pair: the import completes
//             OK and the target's XTS jobs run with the imported pair, checked against the
//             model and, for an IEEE Std 1619-2018 annex B vector imported this way, against
//             its published ciphertext in both directions; an import whose Key2 equals its
//             key ends KEY_REFUSED, and the target is untouched (an XTS target keeps its
//             pair, a target never installed stays invalid).
//           - Rotation: random XTS jobs on every queue over three XTS contexts, two of which
//             get new pairs at random times while the jobs run; a job that raced an install
//             must match one pair (the old or the new) in its completion and every output byte,
//             with the ordering checks of jice_test_key_base over every racing job; at least
//             one job must have run with the pair installed while it was outstanding.
class jice_test_xts_key extends jice_test_key_base;

  jice_test_xts x;  // the XTS set-up of top_xts (contexts, sizes, pairs, vector jobs)
  int unsigned  used[int];  // contexts this test has taken

  function new(string n, jice_env e);
    super.new(n, e);
    x = new(n, e);
  endfunction

  // A context index not valid and not taken yet.
  function int unsigned free_ctx();
    for (int c = int'(cfg.num_ctx) - 1; c >= 0; c--) begin
      if (env.ctxs.get(c).valid || used.exists(c)) continue;
      used[c] = 1;
      return c;
    end
    jice_tb_log::error("no free context left");
    return 0;
  endfunction

  // A random XTS job on context c (the context need not be valid).
  function jice_job_spec xspec(int unsigned c, string label);
    jice_job_spec s;
    s       = env.gen.rand_xts_spec();
    s.ctx   = c;
    s.label = label;
    return s;
  endfunction

  // n XTS jobs on context c, each predicted with status st by the model.
  function void xts_on(int unsigned c, int unsigned n, status_e st, string label);
    jice_job j;
    for (int unsigned k = 0; k < n; k++) begin
      j = env.gen.build(xspec(c, label));
      expect_pred(j, st);
      env.submit(j);
    end
  endfunction

  // An XTS INSTALL on c with Key2 = Key1 over the key size: BAD_KEY2, nothing changed.
  task refuse_install(int unsigned c, key_size_e ks, bit low_differs);
    logic           [255:0] k1;
    logic           [255:0] k2;
    krsp_e                  st;
    jice_ctx_info_t         prev;
    prev = env.ctxs.get(c);
    k1   = jice_ctx_table::mask_key(jice_ctx_table::rand_key(), ks);
    k2   = k1;
    if (low_differs) k2[127:0] = ~k1[127:0];
    env.install_xts(c, ks, k1, k2, st);
    if (st != KRSP_BAD_KEY2) begin
      jice_tb_log::error($sformatf(
                         "XTS install with Key1 = Key2 on context %0d (%s%s): %s",
                         c,
                         ks.name(),
                         low_differs ? ", bits below the key differ" : "",
                         st.name()
                         ));
    end
    if (env.ctxs.get(
            c
        ).valid != prev.valid || env.ctxs.get(
            c
        ).key != prev.key || env.ctxs.get(
            c
        ).key2 != prev.key2) begin
      jice_tb_log::error("the context table changed on BAD_KEY2");
    end
  endtask

  task part_keyload();
    key_size_e   sz [$];
    int unsigned cu;
    env.phase_name = "xts_key: BAD_KEY2 at the key-load port";
    x.xts_sizes(sz);
    cu = free_ctx();
    foreach (sz[k]) begin
      refuse_install(x.xts_ctx[0], sz[k], 1'b0);
      refuse_install(cu, sz[k], 1'b0);
    end
    if (cfg.ks_ok(KS_128)) refuse_install(x.xts_ctx[1], KS_128, 1'b1);
    xts_on(x.xts_ctx[0], 6, ST_OK, "after BAD_KEY2");
    xts_on(x.xts_ctx[1], 4, ST_OK, "after BAD_KEY2");
    xts_on(cu, 3, ST_CTX_INVALID, "after BAD_KEY2, never installed");
    env.wait_all();
  endtask

  // An import of an XTS pair into target t under KEK context kek, predicted st.
  function jice_job import_pair(int unsigned kek, alg_e alg, int unsigned t, key_size_e ks,
                                logic [255:0] k1, logic [255:0] k2, status_e st, string label);
    jice_job_spec s;
    jice_job      j;
    imp_attr_t    a;
    a = jice_import_ref::attr(t, ks, USE_XTS, jice_ctx_table::allow_all(), 1'b0, '0);
    s = env.gen.import_spec($urandom_range(cfg.num_queues - 1, 0), kek, alg, a, k1, '0, k2);
    s.label = label;
    j = env.gen.build(s);
    expect_pred(j, st);
    env.submit(j);
    return j;
  endfunction

  task part_import();
    key_size_e               sz    [$];
    alg_e                    algs  [2];
    int unsigned             kek;
    int unsigned             t;
    int unsigned             tu;
    logic            [255:0] k1;
    logic            [255:0] k2;
    jice_job                 j;
    jice_xts_vectors         v;
    int unsigned             n_vec;
    env.phase_name = "xts_key: XTS pairs by key import";
    if (!cfg.kwrap_en) begin
      jice_tb_log::error("KWRAP_EN is 0: no key import of an XTS pair to test");
      return;
    end
    x.xts_sizes(sz);
    algs = '{ALG_KW_IMPORT, ALG_KWP_IMPORT};
    kek  = free_ctx();
    env.install_kek(kek, cfg.ks_ok(KS_256) ? KS_256 : KS_128, jice_ctx_table::rand_key());
    foreach (algs[a]) begin
      foreach (sz[k]) begin
        // A pair that passes: the target's XTS jobs use it.
        t = free_ctx();
        jice_test_xts::rand_pair(sz[k], k1, k2);
        j = import_pair(kek, algs[a], t, sz[k], k1, k2, ST_OK, "XTS pair import");
        env.wait_all();
        if (!env.ctxs.get(
                t
            ).valid || env.ctxs.get(
                t
            ).state.usage != USE_XTS || env.ctxs.get(
                t
            ).key2 != jice_ctx_table::mask_key(
                k2, sz[k]
            )) begin
          jice_tb_log::error($sformatf("%s: the target is not the imported XTS pair", j.describe()
                             ));
        end
        xts_on(t, 4, ST_OK, "XTS on an imported pair");
        // Key2 = Key1: refused, the XTS target keeps its pair, an invalid one stays invalid.
        k2 = k1;
        void'(import_pair(
            kek, algs[a], t, sz[k], k1, k2, ST_KEY_REFUSED, "XTS import Key1 = Key2"
        ));
        tu = free_ctx();
        void'(import_pair(
            kek, algs[a], tu, sz[k], k1, k2, ST_KEY_REFUSED, "XTS import Key1 = Key2, new target"
        ));
        env.wait_all();
        xts_on(t, 3, ST_OK, "after KEY_REFUSED");
        xts_on(tu, 2, ST_CTX_INVALID, "after KEY_REFUSED, never installed");
        env.wait_all();
      end
    end
    // Annex B vectors whose pair arrives by import, both directions.
    v = new();
    n_vec = 0;
    if (v.read("dv/tests/fixtures/xts_ieee1619.txt", 1'b1)) begin
      foreach (sz[k]) begin
        for (int unsigned i = 0; i < v.size(); i++) begin
          if (v.ks[i] != sz[k] || jice_xts_ref::keys_equal(v.key1[i], v.key2[i], v.ks[i])) continue;
          t = free_ctx();
          void'(import_pair(
              kek,
              ALG_KWP_IMPORT,
              t,
              v.ks[i],
              v.key1[i],
              v.key2[i],
              ST_OK,
              {
                "import of ", v.name[i]
              }
          ));
          env.wait_all();
          void'(env.build_submit(x.vec_spec(t, v, i, DIR_ENC)));
          void'(env.build_submit(x.vec_spec(t, v, i, DIR_DEC)));
          n_vec++;
          break;
        end
      end
      env.wait_all();
    end
    if (n_vec == 0) jice_tb_log::error("no annex B vector ran on an imported pair");
  endtask

  // An XTS INSTALL on context c racing with the traffic (jice_test_key_base::key_event
  // for usage XTS: the second candidate holds the new pair).
  task xts_key_event(int unsigned c, key_size_e ks);
    jice_ctx_info_t          nw;
    krsp_e                   st;
    longint unsigned         acc;
    int                      tag;
    logic            [255:0] k1;
    logic            [255:0] k2;
    policy_t                 p;
    p = jice_ctx_table::allow_all();
    jice_test_xts::rand_pair(ks, k1, k2);
    tag            = new_tag();
    nw             = info_of(ks, k1, p);
    nw.state.usage = USE_XTS;
    nw.key2        = jice_ctx_table::mask_key(k2, ks);
    race_all(c, nw, tag);
    env.key.run_cmd(KCMD_INSTALL, c, ks, k1, p, st, acc, 1'b0, '0, USE_XTS, k2);
    env.cov.sample_key(KCMD_INSTALL, st);
    ev_accept[tag] = acc;
    if (st == KRSP_DONE) begin
      env.ctxs.installed(c, ks, k1, p, 1'b0, '0, USE_XTS, k2);
      env.gen.ctx_tag[c] = tag;
    end else begin
      jice_tb_log::error($sformatf("XTS install on context %0d under traffic: %s", c, st.name()));
    end
    env.gen.extra_cand.delete();
    env.gen.extra_tag.delete();
  endtask

  task part_rotation();
    key_size_e sz[$];
    int unsigned n_ev;
    env.phase_name = "xts_key: rotation of XTS contexts under traffic";
    x.xts_sizes(sz);
    env.gen.xts_pool = {x.xts_ctx[0], x.xts_ctx[1], x.xts_ctx[0], x.xts_ctx[1], x.xts_ctx[2]};
    env.gen.max_pld = 1024;
    n_ev = 8;
    gen_stop = 1'b0;
    fork
      traffic(1'b1);
    join_none
    for (int unsigned r = 0; r < n_ev; r++) begin
      repeat ($urandom_range(1500, 300)) @(posedge env.ctl.clk);
      xts_key_event(x.xts_ctx[r%2], sz[$urandom_range(sz.size()-1, 0)]);
    end
    repeat (500) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    env.wait_all();
    check_tracked();
    if (n_sure_new == 0) begin
      jice_tb_log::error("no XTS job ran with the pair installed while it was outstanding");
    end
    jice_tb_log::info(
        $sformatf("%0d XTS installs under traffic, %0d racing jobs tracked", n_ev, tracked.size()));
  endtask

  virtual task body();
    longint unsigned c0;
    if (!x.need_xts()) return;
    x.xts_bringup(3);
    if (x.xts_ctx.size() < 3) begin
      jice_tb_log::error("fewer than three XTS contexts installed");
      return;
    end
    env.gen.max_pld = 2048;
    c0 = env.sb.n_checked;
    part_keyload();
    part_import();
    part_rotation();
    expect_checked(32'(c0) + 40);
  endtask

endclass : jice_test_xts_key
