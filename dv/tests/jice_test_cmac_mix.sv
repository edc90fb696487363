// jice_test_cmac_mix: AES-CMAC jobs mixed with GCM jobs and inline frames, and the key
//                     rotation of CMAC contexts under traffic ("Memory and record formats",
//                     "CMAC descriptor (ALG 1)", key-load port; "AES-CMAC in the chain unit",
//                     output ordering).
// Function: 1. mix: random jobs on every queue, about 40 percent CMAC (both directions, 0 ..
//              1 KiB, a few up to 9 KiB, random MAC lengths, SG sources) on three CMAC
//              contexts of the configuration's key sizes and the rest GCM on GCM contexts,
//              with inline frames (every protection mode, both directions) on one GCM
//              context throughout; every job and frame checked against the model;
//           2. rotation: the same traffic while two of the CMAC contexts get new CMAC keys of
//              random sizes at random times (installs with usage CMAC racing with their jobs):
//              a job that raced an install must match one candidate key (the one before or
//              the one installed) in its completion and its MAC, never a mixture, and the
//              ordering rules of the key-load port are checked over every racing job
//              (jice_test_key_base); at least one CMAC job must have a result that only the
//              key it raced explains.
//           Fails when the configuration builds no CMAC (CMAC_EN 0) or when fewer CMAC jobs, GCM
//           jobs or frames were checked than the test expects.
class jice_test_cmac_mix extends jice_test_key_base;

  int unsigned cmac_ctx[$];
  int unsigned il_ctx;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // An install of a new CMAC key on context c racing with the traffic.
  task cmac_rotate(int unsigned c, key_size_e ks, logic [255:0] k);
    jice_ctx_info_t  nw;
    krsp_e           st;
    longint unsigned acc;
    int              tag;
    policy_t         p;
    p              = jice_ctx_table::allow_all();
    tag            = new_tag();
    nw             = info_of(ks, k, p);
    nw.state.usage = USE_CMAC;
    race_all(c, nw, tag);
    env.key.run_cmd(KCMD_INSTALL, c, ks, k, p, st, acc, 1'b0, '0, USE_CMAC);
    env.cov.sample_key(KCMD_INSTALL, st);
    ev_accept[tag] = acc;
    if (st == KRSP_DONE) begin
      env.ctxs.installed(c, ks, k, p, 1'b0, '0, USE_CMAC);
      env.gen.ctx_tag[c] = tag;
    end else begin
      jice_tb_log::error($sformatf("CMAC install on context %0d answered %s", c, st.name()));
    end
    env.gen.extra_cand.delete();
    env.gen.extra_tag.delete();
  endtask

  function longint unsigned n_cmac_checked();
    return env.sb.n_cmac;
  endfunction

  virtual task body();
    int unsigned vl[$];
    longint unsigned c0;
    longint unsigned n0;
    int unsigned n_rot;
    int unsigned n_cmac_tracked;
    if (!cfg.cmac_en) begin
      jice_tb_log::error(
          $sformatf("%s: CMAC_EN = 0 (%s builds no AES-CMAC): a CMAC test fails", name, cfg.name));
      return;
    end
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx / 2 : 8);
    random_coalescing();
    env.ctxs.valid_list(vl);
    il_ctx = vl[0];
    // Three CMAC contexts on indices not in use, the configuration's key sizes in turn.
    for (int unsigned c = 0; c < cfg.num_ctx && cmac_ctx.size() < 3; c++) begin
      if (env.ctxs.get(c).valid) continue;
      env.install_pol(c, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::allow_all(),
                      1'b0, '0, USE_CMAC);
      if (env.ctxs.get(c).state.usage != USE_CMAC) jice_tb_log::error("CMAC install failed");
      cmac_ctx.push_back(c);
    end
    env.gen.cmac_pct = 40;
    env.gen.cmac_max = 1024;
    env.gen.big_pct  = 2;
    env.il_seq.enable(1'b1);
    env.il_seq.set_attrs(il_ctx, {$urandom, $urandom}, 64'd1, '1, 64'd1, 32'd64, 1'b1);
    env.il_seq.bg_stop = 1'b0;
    fork
      env.il_seq.traffic(il_ctx, "inline frame among CMAC jobs");
    join_none
    // 1. Mix.
    env.phase_name = "cmac mix: CMAC, GCM and inline";
    gen_stop = 1'b0;
    max_traffic = 48;
    fork
      traffic();
    join_none
    c0 = env.sb.n_cmac;
    n0 = env.sb.n_checked;
    while (env.sb.n_checked < n0 + 250) repeat (64) @(posedge env.ctl.clk);
    // A few long CMAC messages among them.
    for (int unsigned k = 0; k < 4; k++) begin
      jice_job_spec s;
      s = env.gen.cmac_spec(k % cfg.num_queues, cmac_ctx[k%3], dir_e'(k % 2),
                            8192 + $urandom_range(1024, 0), 16);
      s.label = "long CMAC message among GCM jobs";
      void'(env.build_submit(s));
    end
    // 2. Rotation of two CMAC contexts under the same traffic.
    env.phase_name = "cmac mix: rotation of CMAC contexts";
    n_rot = 10;
    for (int unsigned r = 0; r < n_rot; r++) begin
      repeat ($urandom_range(1200, 200)) @(posedge env.ctl.clk);
      cmac_rotate(cmac_ctx[r%2], cfg.rand_ks(), jice_ctx_table::rand_key());
    end
    repeat (500) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    env.wait_all();
    env.il_seq.bg_stop = 1'b1;
    env.il_seq.wait_done();
    check_tracked();
    n_cmac_tracked = 0;
    foreach (tracked[k]) if (tracked[k].spec.is_cmac()) n_cmac_tracked++;
    if (n_cmac_tracked == 0) jice_tb_log::error("no CMAC job raced an install");
    if (n_sure_new == 0) begin
      jice_tb_log::error("no job ran with the key installed while it was outstanding");
    end
    if (env.sb.n_cmac < c0 + 60) begin
      jice_tb_log::error($sformatf("%0d CMAC jobs checked, at least 60 expected", env.sb.n_cmac - c0
                         ));
    end
    if (env.sb.n_checked - env.sb.n_cmac < 60) begin
      jice_tb_log::error("fewer than 60 GCM jobs checked among the CMAC jobs");
    end
    env.il_expect_checked(env.il_seq.n_bg);
    jice_tb_log::info($sformatf(
                      "%0d installs of CMAC keys under traffic, %0d racing CMAC jobs, %0d frames",
                      n_rot,
                      n_cmac_tracked,
                      env.il_seq.n_bg
                      ));
  endtask

endclass : jice_test_cmac_mix
