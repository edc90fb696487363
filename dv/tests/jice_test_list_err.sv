// jice_test_list_err: an SG-list read ended by a bus error, then a good job in the same job
//                     slot ("Read DMA", errors and "A stop belongs to its job"; "Memory and
//                     record formats", status codes and error phases).
// Function: for the AAD list and the source list (gather lists) and the destination list
//           (scatter list), SLVERR and DECERR, on the first, a middle and the last beat of the
//           list's first burst (eight entries; one beat per entry at 128 bits, two at 64): a
//           victim on one queue, then JOB_SLOTS - 1 jobs failing at dispatch (CTX_INVALID),
//           then a good reuse job, which the scheduler's slot FIFO gives the victim's slot
//           (checked at the read DMA's job port). The victim's completion must be the
//           model's: RD_SLVERR or RD_DECERR in phase SG (the prediction is checked to be so),
//           its bytes and destination as the model allows; the reuse job and the fillers
//           bit-exact (scoreboard). The list's second burst is held at the memory from its
//           AR until the reuse job has reached the read DMA (or a time-out), so that the
//           victim's read work outlives its completion: no read of the reuse job may come
//           before that burst's last R beat. After the victim's completion no AXI access may
//           touch any of its buffers, and no write outside the destinations of unchecked
//           jobs may occur (scoreboard). Nothing else runs. Fails unless every reuse job took
//           its victim's slot, every injected error reached the bus, and the intake wait was
//           seen for each of the three lists at least once.
class jice_test_list_err extends jice_test_list_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // One victim with an error on beat pos (0 first, 1 middle, 2 last) of list l's first
  // burst, the fillers, the reuse job.
  task one_group(int unsigned q, int unsigned l, logic [1:0] resp, int unsigned pos);
    jice_job          v;
    jice_job          r;
    jice_job_spec     rs;
    int unsigned      n;
    int unsigned      b;
    longint unsigned  la;
    longint unsigned  a;
    jice_axi_err_rule hold;
    jice_axi_err_rule rw     [$];
    bit               ok;
    bit               waited;
    status_e          exp_st;
    v = env.gen.build(victim_spec(q, l));
    la = list_addr(v, l, n);
    b = (pos == 0) ? 0 : (pos == 1) ? burst_beats() / 2 : burst_beats() - 1;
    a = la + 64'(b * cfg.axi_bytes);
    v.inj = '{PH_SG, resp};
    v.rule = env.axi.add_rule(
        $sformatf(
            "job %0d %s beat %0d", v.id, list_name(l), b
        ),
        1'b0,
        a,
        a + 64'(cfg.axi_bytes) - 1,
        resp,
        1
    );
    env.gen.predict(v);
    exp_st = jice_job_ref::rd_status(resp);
    if (v.refs[0].status != exp_st || v.refs[0].phase != PH_SG) begin
      jice_tb_log::error($sformatf(
                         "%s: the model predicts %s phase %s for a list read error",
                         v.describe(),
                         v.refs[0].status.name(),
                         v.refs[0].phase.name()
                         ));
    end
    // The list's second burst (entries 8 on) is held from its AR on.
    hold = env.axi.add_hold($sformatf("job %0d %s second burst", v.id, list_name(l)), la + 128,
                            la + 64'(16 * n) - 1);
    env.submit(v);
    n_sub++;
    for (int unsigned k = 0; k + 1 < cfg.job_slots; k++) void'(sub(filler_spec(q)));
    rs = reuse_spec(q);
    r  = env.gen.build(rs);
    env.watch(r, rw, 1'b0);  // reads only
    env.submit(r);
    n_sub++;
    // The victim completes while the held burst is outstanding (its work on the lists and
    // the field path has ended with its error); a victim that cannot is released later.
    wait_done(v, 20_000, ok);
    if (!ok) begin
      jice_tb_log::info(
          $sformatf("%s: not complete with the second list burst held; released", v.describe()));
      hold.holding = 1'b0;
      wait_done(v, 200_000, ok);
      if (!ok) jice_tb_log::error($sformatf("%s: no completion", v.describe()));
      waited = 1'b0;
    end else begin
      watch_after(v);
      release_after_reuse(hold, r, 5_000, waited);
    end
    env.wait_all();
    if (v.rule.hits == 0) begin
      jice_tb_log::error($sformatf(
                         "%s: injected %s never reached the bus", v.describe(), v.rule.describe()));
    end
    check_reuse(v, r);
    if (waited) check_intake_wait(hold, r, rw, l);
    env.cov.sample_list(int'(l), (resp == AXI_DECERR) ? 1 : 0, int'(pos),
                        waited ? ((resp == AXI_DECERR) ? 1 : 0) : -1);
    jice_tb_log::info($sformatf(
                      "%s, %s beat %0d resp %0d: %s phase %s; reuse %s; %s",
                      v.describe(),
                      list_name(
                          l
                      ),
                      b,
                      resp,
                      status_e'(v.cpl.status),
                      phase_e'(v.cpl.err_phase),
                      status_e'(r.cpl.status),
                      waited ? "intake wait seen" : "no intake wait"
                      ));
    env.axi.remove_rule(hold);
    remove_rules(rw);
    check_watches();
  endtask

  virtual task body();
    logic [1:0] resps[2];
    int unsigned q;
    resps = '{AXI_SLVERR, AXI_DECERR};
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8, 5, 6, 5, 6);
    find_invalid_ctx();
    jice_probe::rd_on = 1'b1;
    for (int unsigned l = L_AAD; l <= L_DST; l++) begin
      for (int unsigned r = 0; r < 2; r++) begin
        for (int unsigned pos = 0; pos < 3; pos++) begin
          q = $urandom_range(cfg.num_queues - 1, 0);
          env.phase_name =
              $sformatf("list error: %s resp %0d position %0d", list_name(l), resps[r], pos);
          one_group(q, l, resps[r], pos);
        end
      end
    end
    env.phase_name = "list error: random jobs after the errors";
    for (int unsigned k = 0; k < 30; k++) void'(sub(env.gen.rand_spec()));
    env.wait_all();
    jice_probe::rd_on = 1'b0;
    expect_checked(n_sub);
    if (n_reuse != 18) jice_tb_log::error($sformatf("%0d of 18 reuse jobs took the slot", n_reuse));
    foreach (n_wait_list[k]) begin
      if (n_wait_list[k] == 0) begin
        jice_tb_log::error($sformatf("no intake wait seen after an error on the %s", list_name(k)));
      end
    end
    jice_tb_log::info($sformatf(
                      {
                        "18 list read errors, %0d slots reused, intake wait %0d/%0d/%0d ",
                        "(AAD/source/destination)"
                      },
                      n_reuse,
                      n_wait_list[L_AAD],
                      n_wait_list[L_SRC],
                      n_wait_list[L_DST]
                      ));
  endtask

endclass : jice_test_list_err
