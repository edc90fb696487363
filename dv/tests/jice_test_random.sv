// jice_test_random: random look-aside jobs across all queues.
// Function: +JOBS=N jobs (default 300) from the job generator: every queue, contexts of every
//           configured key size, IV lengths 1..64 inline or by pointer, AAD and payload up to
//           +max_len bytes (default 1024) with a few up to 9 KiB, every tag length, both
//           directions, SG lists, GMAC-only and empty jobs; random ring sizes, WRR weights and
//           interrupt coalescing; checked against the reference model. Where the engine
//           builds AES-CMAC (CMAC_EN), three CMAC contexts join and about 15 percent of
//           the jobs are CMAC generates and verifies on them (the job generator's cmac_pct);
//           with CMAC_EN 0 the jobs are those of the first release. Fails with CMAC_EN when
//           fewer than three CMAC contexts could be installed or no CMAC job was checked.
//           Where the engine builds AES-XTS (XTS_EN), three XTS contexts join (jice_xts_mix)
//           and about 15 percent of the jobs are XTS jobs on them (the generator's xts_pct);
//           fails with XTS_EN when no XTS job was checked.
class jice_test_random extends jice_test_base;

  jice_xts_mix xmix;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned n;
    int unsigned ng;
    n  = cfg.jobs_given ? cfg.jobs : 300;
    // GCM contexts; with CMAC_EN three contexts stay free for the CMAC ones (body-controller
    // has 16 contexts in all).
    ng = (cfg.num_ctx < 24) ? cfg.num_ctx : 24;
    if (cfg.cmac_en && ng + 3 > cfg.num_ctx) ng = cfg.num_ctx - 3;
    bringup(ng);
    random_coalescing();
    if (cfg.cmac_en) begin
      int unsigned nc;
      nc = 0;
      for (int unsigned c = 0; c < cfg.num_ctx && nc < 3; c++) begin
        if (env.ctxs.get(c).valid) continue;
        env.install_pol(c, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::allow_all(),
                        1'b0, '0, USE_CMAC);
        nc++;
      end
      if (nc < 3) jice_tb_log::error($sformatf("%0d CMAC contexts installed, 3 expected", nc));
      env.gen.cmac_pct = 15;
    end
    // With XTS_EN three XTS contexts join and about 15 percent of the jobs are XTS jobs.
    if (cfg.xts_en) begin
      xmix = new(env);
      xmix.setup(3);
      env.gen.xts_pct = 15;
    end
    env.gen.big_pct = 2;
    run_random(n);
    env.wait_all();
    expect_checked(n);
    if (cfg.xts_en) begin
      if (env.sb.n_xts == 0) jice_tb_log::error("XTS_EN: no XTS job was checked");
      jice_tb_log::info($sformatf("%0d XTS jobs checked", env.sb.n_xts));
    end
    if (cfg.cmac_en) begin
      if (env.sb.n_cmac == 0) jice_tb_log::error("CMAC_EN: no CMAC job was checked");
      jice_tb_log::info($sformatf("%0d CMAC jobs checked", env.sb.n_cmac));
    end
  endtask

endclass : jice_test_random
