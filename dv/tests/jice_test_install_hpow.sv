// jice_test_install_hpow: a key install landing during the H-power computation while jobs
//                         queue behind it.
// Function: context c gets a new key in each round while jobs of other contexts run on
//           every queue. A few jobs of c, rung just before the install and possibly in
//           flight, may finish with either key (the drain); jobs of c rung every 6 to 24
//           cycles from 30 to 120 cycles before the install's request until after its
//           acceptance reach dispatch while the install runs and may end with either key, the
//           new one when rung after the acceptance; jobs of c rung 0 to 120 cycles
//           after the install's acceptance, while the context is drained, its key written and
//           H, H^2..H^q computed, are held behind the install and must match the new key
//           only (they are built and predicted with it). The racing jobs follow the
//           specification's ordering rules (jice_test_key_base). The install's time from
//           acceptance to response is reported.
class jice_test_install_hpow extends jice_test_key_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Sizes of the jobs on the installed context, small enough that several fit in one
  // install's time.
  localparam int unsigned AAD_MAX = 80;
  localparam int unsigned PLD_MAX = 200;

  task round(int unsigned c, int unsigned delay);
    jice_ctx_info_t          nw;
    jice_ctx_info_t          saved;
    logic            [255:0] k;
    key_size_e               ks;
    krsp_e                   st;
    longint unsigned         acc;
    longint unsigned         t_rsp;
    jice_job                 built      [$];
    jice_job                 early      [$];
    int                      tag;
    longint unsigned         n0;
    int unsigned             lead;
    string                   held_label;
    ks = cfg.rand_ks();
    k  = jice_ctx_table::rand_key();
    nw = info_of(ks, k, jice_ctx_table::allow_all());
    // Jobs of c rung just before the install, with the current key.
    for (int unsigned n = 0; n < 3; n++)
      early.push_back(env.build_submit(spec_on(c, "before", AAD_MAX, PLD_MAX)));
    foreach (early[n]) while (!early[n].submitted) @(posedge env.ctl.clk);
    // Jobs held behind the install, built and predicted with the new key.
    saved = env.ctxs.get(c);
    env.ctxs.info[c] = nw;
    held_label = $sformatf("rung %0d cycles after an install's acceptance", delay);
    for (int unsigned n = 0; n < 6; n++) begin
      built.push_back(env.gen.build(spec_on(c, held_label, AAD_MAX, PLD_MAX)));
    end
    env.ctxs.info[c] = saved;
    tag = new_tag();
    race_all(c, nw, tag);
    n0   = env.key.n_started;
    lead = $urandom_range(120, 30);
    fork
      begin
        repeat (lead) @(posedge env.ctl.clk);
        env.key.run_cmd(KCMD_INSTALL, c, ks, k, jice_ctx_table::allow_all(), st, acc);
        t_rsp = env.ctl.cycle;
        env.cov.sample_key(KCMD_INSTALL, st);
      end
      begin
        // Jobs rung from before the request until after the acceptance, so that their
        // descriptors reach dispatch while the context is drained and its H powers are
        // computed: the key before or the new one (the new one when rung after the
        // acceptance), never a mixture.
        for (int unsigned n = 0; n < 6; n++) begin
          repeat ($urandom_range(24, 6)) @(posedge env.ctl.clk);
          tracked.push_back(env.build_submit(spec_on(c, "rung around an install", AAD_MAX, PLD_MAX)
                            ));
        end
      end
      begin
        wait (env.key.n_started > n0 && env.key.accepted == 1'b1);
        repeat (delay) @(posedge env.ctl.clk);
        foreach (built[n]) begin
          built[n].cand_tag[0] = tag;
          env.submit(built[n]);
          tracked.push_back(built[n]);
        end
      end
    join
    ev_accept[tag] = acc;
    env.gen.extra_cand.delete();
    env.gen.extra_tag.delete();
    if (st == KRSP_DONE) begin
      env.ctxs.installed(c, ks, k, jice_ctx_table::allow_all());
      env.gen.ctx_tag[c] = tag;
    end
    jice_tb_log::info($sformatf(
                      {
                        "install of context %0d: response %0d cycles after acceptance, ",
                        "jobs rung at +%0d"
                      },
                      c,
                      t_rsp - acc,
                      delay
                      ));
    // The next round starts with no job of c outstanding.
    while (jobs_of(c) > 0) repeat (16) @(posedge env.ctl.clk);
  endtask

  virtual task body();
    int unsigned vl[$];
    int unsigned delays[8];
    delays = '{0, 5, 20, 35, 50, 70, 90, 120};
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.ctxs.valid_list(vl);
    env.gen.ctx_pool = {vl[1], vl[2], vl[3]};
    env.gen.max_aad = 256;
    env.gen.max_pld = 512;
    max_traffic = 24;
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    foreach (delays[d]) begin
      env.phase_name = $sformatf("install during the H-power computation, jobs at +%0d", delays[d]);
      round(vl[0], delays[d]);
    end
    gen_stop = 1'b1;
    env.wait_all();
    check_tracked();
  endtask

endclass : jice_test_install_hpow
