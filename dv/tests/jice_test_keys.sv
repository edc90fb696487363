// jice_test_keys: key install, zeroize, zeroize-all and bad commands over the key-load port.
// Function:
//   - installs of every configured key size, jobs on each context;
//   - bad commands (reserved command, key size 3 and sizes outside AES_KS_MASK, context
//     index at or above NUM_CTX where NUM_CTX < 256) answered as the specification says
//     ("Memory and record formats", key-load port), with nothing changed: later jobs on the
//     context still match its old key;
//   - zeroize of one context under traffic: racing jobs end with the old key or
//     CTX_INVALID; after the response CTX_STATUS is not valid and new jobs end CTX_INVALID
//     with no data access; a re-install makes the context usable again;
//   - zeroize of a context never installed answers DONE;
//   - zeroize-all under traffic likewise: racing jobs end with their key or CTX_INVALID;
//     afterwards CTX_STATUS of every context of the configuration reads not valid with key
//     size and policy zero, and jobs on every context that was valid end CTX_INVALID with
//     no data access; then keys installed again and jobs on them; the key-command interrupt
//     seen.
//   Key rotation under traffic is jice_test_rotation, an install during the H-power
//   computation jice_test_install_hpow, policy violations jice_test_malformed, and the
//   register read-back of key and H bits jice_test_regs.
class jice_test_keys extends jice_test_key_base;

  jice_axi_err_rule rules[$];

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task bad_commands();
    krsp_e           st;
    longint unsigned acc;
    int unsigned     vl  [$];
    int unsigned     c;
    env.ctxs.valid_list(vl);
    c = vl[0];
    env.key.run_cmd(KCMD_RSVD, c, KS_128, jice_ctx_table::rand_key(), '0, st, acc);
    env.cov.sample_key(KCMD_RSVD, st);
    env.key.run_cmd(KCMD_INSTALL, c, key_size_e'(2'd3), jice_ctx_table::rand_key(),
                    jice_ctx_table::allow_all(), st, acc);
    env.cov.sample_key(KCMD_INSTALL, st);
    for (int k = 0; k < 3; k++) begin
      if (!cfg.ks_ok(key_size_e'(k))) begin
        env.key.run_cmd(KCMD_INSTALL, c, key_size_e'(k), jice_ctx_table::rand_key(),
                        jice_ctx_table::allow_all(), st, acc);
        env.cov.sample_key(KCMD_INSTALL, st);
      end
    end
    if (cfg.num_ctx < 256) begin
      env.key.run_cmd(KCMD_INSTALL, $urandom_range(255, cfg.num_ctx), KS_128,
                      jice_ctx_table::rand_key(), jice_ctx_table::allow_all(), st, acc);
      env.cov.sample_key(KCMD_INSTALL, st);
      env.key.run_cmd(KCMD_ZEROIZE, $urandom_range(255, cfg.num_ctx), KS_128, '0, '0, st, acc);
      env.cov.sample_key(KCMD_ZEROIZE, st);
    end else begin
      jice_tb_log::info("BAD_INDEX not run: NUM_CTX = 256 covers every 8-bit index");
    end
    // Nothing changed: jobs on the context still use its key.
    for (int unsigned k = 0; k < 6; k++) begin
      jice_job_spec s;
      s = env.gen.rand_spec();
      s.ctx = c;
      if (s.dir == DIR_DEC)
        env.gen.make_dec(s, s.pld.size() > 0 ? s.pld : jice_job_gen::rand_bytes(8));
      s.label = "after a bad key command";
      void'(env.build_submit(s));
    end
    env.wait_all();
  endtask

  // Jobs on context c, which the bench holds invalid: CTX_INVALID, no data access.
  task invalid_jobs(int unsigned c, int unsigned n);
    jice_job_spec s;
    jice_job      j;
    for (int unsigned k = 0; k < n; k++) begin
      s = env.gen.rand_spec();
      s.ctx = c;
      s.label = "on an invalid context";
      j = env.gen.build(s);
      if (j.refs[0].status != ST_CTX_INVALID) begin
        jice_tb_log::error($sformatf("%s: the model gives %s", j.describe(), j.refs[0].status.name()
                           ));
      end
      env.watch(j, rules);
      env.submit(j);
    end
  endtask

  task ctx_valid_check(int unsigned c, bit exp, string what);
    logic [31:0] v;
    env.regs.ctx_status(c, v);
    if (v[CTXST_VALID_BIT] != exp || v[CTXST_PENDING_BIT]) begin
      jice_tb_log::error($sformatf("context %0d %s: CTX_STATUS %h", c, what, v));
    end
  endtask

  // Every context of the configuration after a zeroize-all: CTX_STATUS not valid, not
  // pending, key size and policy zero (the state word written with zeros).
  task every_ctx_zero(string what);
    logic [31:0] v;
    int unsigned n_bad;
    n_bad = 0;
    for (int unsigned c = 0; c < cfg.num_ctx; c++) begin
      env.regs.ctx_status(c, v);
      if (v[CTXST_VALID_BIT] || v[CTXST_PENDING_BIT] || v[CTXST_KEYSIZE_LSB+:2] != 0 ||
          v[CTXST_POLICY_LSB+:16] != 0) begin
        n_bad++;
        if (n_bad <= 8) jice_tb_log::error($sformatf("context %0d %s: CTX_STATUS %h", c, what, v));
      end
    end
    jice_tb_log::info($sformatf(
                      "%0d contexts read back %s, %0d not zeroed", cfg.num_ctx, what, n_bad));
  endtask

  virtual task body();
    int unsigned vl[$];
    int unsigned never;
    longint unsigned n_key0;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    n_key0 = env.irq.n_key;
    env.phase_name = "keys: installs";
    env.ctxs.valid_list(vl);
    for (int unsigned n = 0; n < 2 * vl.size(); n++) begin
      jice_job_spec s;
      s = env.gen.rand_spec();
      s.ctx = vl[n%vl.size()];
      if (s.dir == DIR_DEC) env.gen.make_dec(s, s.pld);
      void'(env.build_submit(s));
    end
    env.wait_all();
    foreach (vl[i]) ctx_valid_check(vl[i], 1'b1, "after its install");
    env.phase_name = "keys: bad commands";
    bad_commands();
    // Zeroize of one context under traffic.
    env.phase_name = "keys: zeroize";
    env.gen.ctx_pool = {vl[0], vl[1], vl[2]};
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    repeat (800) @(posedge env.ctl.clk);
    key_event(KCMD_ZEROIZE, vl[1], KS_128, '0, '0);
    env.gen.ctx_pool = {vl[0], vl[2]};
    ctx_valid_check(vl[1], 1'b0, "after its zeroize");
    invalid_jobs(vl[1], 4);
    repeat (800) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    env.wait_all();
    env.install(vl[1], cfg.rand_ks(), jice_ctx_table::rand_key());
    ctx_valid_check(vl[1], 1'b1, "after a re-install");
    // Zeroize of a context never installed.
    never = cfg.num_ctx - 1;
    while (never > 0 && env.ctxs.get(never).valid) never--;
    env.zeroize(never);
    ctx_valid_check(never, 1'b0, "never installed, after a zeroize");
    // Zeroize-all under traffic.
    env.phase_name = "keys: zeroize all";
    env.gen.ctx_pool = {};
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    repeat (800) @(posedge env.ctl.clk);
    key_event(KCMD_ZEROIZE_ALL, 0, KS_128, '0, '0);
    gen_stop = 1'b1;
    every_ctx_zero("after zeroize-all");
    foreach (vl[i]) invalid_jobs(vl[i], (i == 0 || i == 3) ? 2 : 1);
    env.wait_all();
    check_tracked();
    // Keys again, jobs on them.
    env.phase_name = "keys: reinstall";
    env.install_random((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    for (int unsigned n = 0; n < 16; n++) void'(env.build_submit(env.gen.rand_spec()));
    env.wait_all();
    foreach (rules[k]) begin
      if (rules[k].hits != 0) begin
        jice_tb_log::error($sformatf(
                           "rule %s: %0d accesses by a job on an invalid context",
                           rules[k].describe(),
                           rules[k].hits
                           ));
      end
      env.axi.remove_rule(rules[k]);
    end
    repeat (200) @(posedge env.ctl.clk);
    if (env.irq.n_key == n_key0) jice_tb_log::error("no key-command interrupt seen");
  endtask

endclass : jice_test_keys
