// jice_test_reinstall: a second install of the same context while the first computes its H
//                      powers, with jobs of the context queued behind both.
// Function: in each round context c gets two installs back to back through the key-load
//           port: the second request is presented 10 to 70 cycles after the first was
//           accepted, while the first drains the context or computes H, H^2..H^q, and is held
//           valid. The specification ("Memory and record formats", key-load port; "Context
//           store", install) accepts it only after the first one's response, and answers both
//           DONE. Jobs of other contexts run on every queue throughout. Jobs of c rung before
//           the first acceptance may end with the key before it or either new key; jobs rung
//           after the first acceptance are predicted with both new keys and must use the
//           first or the second; jobs rung after the second acceptance the second only
//           (jice_test_key_base). After the round a job on c is predicted with the second key
//           only. The test fails if no round had the second request waiting during the first
//           command; the jobs that ran with a round's first key are counted.
class jice_test_reinstall extends jice_test_key_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Sizes of the jobs on the installed context, small enough that several fit in one
  // install's time.
  localparam int unsigned AAD_MAX = 64;
  localparam int unsigned PLD_MAX = 160;

  // A job on c built and predicted with info x (tag t), and with y (tag u) as its second
  // candidate.
  function jice_job job_with(int unsigned c, jice_ctx_info_t x, int t, jice_ctx_info_t y, int u,
                             string label);
    jice_ctx_info_t saved;
    jice_job        j;
    saved            = env.ctxs.get(c);
    env.ctxs.info[c] = x;
    j                = env.gen.build(spec_on(c, label, AAD_MAX, PLD_MAX));
    if (saved.valid) env.ctxs.info[c] = saved;
    else env.ctxs.info.delete(c);
    j.cand_tag[0] = t;
    env.gen.add_cand(j, y, u);
    return j;
  endfunction

  int unsigned n_overlap;
  int unsigned n_first_used;

  task round(int unsigned c, int unsigned others[$]);
    jice_ctx_info_t          nw1;
    jice_ctx_info_t          nw2;
    logic            [255:0] k1;
    logic            [255:0] k2;
    key_size_e               ks1;
    key_size_e               ks2;
    krsp_t                   r1;
    krsp_t                   r2;
    longint unsigned         acc1;
    longint unsigned         acc2;
    bit                      ovl;
    int                      t1;
    int                      t2;
    int unsigned             gap;
    longint unsigned         n0;
    jice_job                 early [$];
    jice_job                 held  [$];
    jice_job                 after;
    ks1 = cfg.rand_ks();
    ks2 = cfg.rand_ks();
    k1 = jice_ctx_table::rand_key();
    k2 = jice_ctx_table::rand_key();
    nw1 = info_of(ks1, k1, jice_ctx_table::allow_all());
    nw2 = info_of(ks2, k2, jice_ctx_table::allow_all());
    gap = $urandom_range(70, 10);
    // The traffic leaves c alone during the round; its jobs are placed by the round.
    env.gen.ctx_pool = others;
    for (int unsigned n = 0; n < 3; n++)
      early.push_back(env.build_submit(spec_on(c, "before", AAD_MAX, PLD_MAX)));
    foreach (early[n]) while (!early[n].submitted) @(posedge env.ctl.clk);
    // Every job of c not yet completed may end with either new key.
    t1 = new_tag();
    race_all(c, nw1, t1);
    t2 = new_tag();
    race_all(c, nw2, t2);
    env.gen.extra_cand.delete();
    env.gen.extra_tag.delete();
    n0 = env.key.n_started;
    fork
      env.key.command_pair(KCMD_INSTALL, c, ks1, k1, jice_ctx_table::allow_all(), KCMD_INSTALL, c,
                           ks2, k2, jice_ctx_table::allow_all(), gap, r1, acc1, r2, acc2, ovl);
      begin
        // Jobs rung while the commands run: the first or the second new key.
        wait (env.key.n_started > n0 && env.key.accepted == 1'b1);
        for (int unsigned n = 0; n < 8; n++) begin
          jice_job j;
          repeat ($urandom_range(30, 5)) @(posedge env.ctl.clk);
          j = job_with(c, nw1, t1, nw2, t2, "rung during two installs");
          env.submit(j);
          tracked.push_back(j);
          held.push_back(j);
        end
      end
    join
    ev_accept[t1] = acc1;
    ev_accept[t2] = acc2;
    env.key.check_rsp(KCMD_INSTALL, c, ks1, r1);
    env.key.check_rsp(KCMD_INSTALL, c, ks2, r2);
    env.cov.sample_key(KCMD_INSTALL, r1.status);
    env.cov.sample_key(KCMD_INSTALL, r2.status);
    if (ovl) n_overlap++;
    jice_tb_log::info($sformatf(
                      {
                        "context %0d: second install presented %0d cycles after the first ",
                        "was accepted at %0d, accepted at %0d (%s)"
                      },
                      c,
                      gap,
                      acc1,
                      acc2,
                      ovl ? string'("waited for the first response") :
                          string'("the first had already answered")
                      ));
    if (r2.status == KRSP_DONE) begin
      env.ctxs.installed(c, ks2, k2, jice_ctx_table::allow_all());
      env.gen.ctx_tag[c] = t2;
    end
    // A job rung after both, predicted with the second key only.
    after = env.build_submit(spec_on(c, "after two installs", AAD_MAX, PLD_MAX));
    while (jobs_of(c) > 0) repeat (16) @(posedge env.ctl.clk);
    foreach (held[n]) if (held[n].completed && held[n].matched == 0) n_first_used++;
  endtask

  virtual task body();
    int unsigned vl[$];
    int unsigned others[$];
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.ctxs.valid_list(vl);
    others = {vl[1], vl[2], vl[3]};
    env.gen.ctx_pool = others;
    env.gen.max_aad = 256;
    env.gen.max_pld = 512;
    max_traffic = 24;
    n_overlap = 0;
    n_first_used = 0;
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    for (int unsigned r = 0; r < 6; r++) begin
      env.phase_name = $sformatf("second install of a context during its first, round %0d", r);
      round(vl[0], others);
    end
    gen_stop = 1'b1;
    env.wait_all();
    check_tracked();
    if (!env.key.counts_match()) begin
      jice_tb_log::error($sformatf(
                         "key-load port: %0d requests accepted, %0d responses taken",
                         env.key.n_req_seen,
                         env.key.n_rsp_seen
                         ));
    end
    if (n_overlap == 0) begin
      jice_tb_log::error("no second install waited for the first one's response");
    end
    jice_tb_log::info($sformatf(
                      "%0d of 6 rounds with the second install waiting, %0d jobs on a first key",
                      n_overlap,
                      n_first_used
                      ));
  endtask

endclass : jice_test_reinstall
