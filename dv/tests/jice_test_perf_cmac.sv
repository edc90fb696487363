// jice_test_perf_cmac: the AES-CMAC performance targets at zonal-gateway ("AES-CMAC in the
//                      chain unit", "Budget at zonal-gateway"), against the memory with a
//                      50-cycle read latency (no jitter, no backpressure, no reordering).
// Function: +PERF=<case> selects the target; each prints its figure beside the target (a
//           line "PERF perf_cmac_<case>: ...") and fails when it is missed:
//           16b   AES-128-CMAC generate of 16-byte messages, a new key each job (64 CMAC
//                 contexts, job k on queue k mod 8 and context k mod 64), eight queues, one
//                 doorbell per queue, equal weights: cycles per completion over the sorted
//                 completion-record writes, the first and last 32 left out: at most 12;
//           64b   the same with 64-byte messages: at most 20;
//           4k    one 4 KiB message alone: from the doorbell (the cycle the DR_PROD write
//                 ended) to the W beat of its completion record: at most 256 x (L + 4) + 300
//                 with L = 57, the AES-128 latency of the specification's budget (15,916);
//           4k8   one 4 KiB message alone (as 4k), then eight at once on eight queues (one
//                 doorbell each): the last completion within 1.25 x the time of the one alone;
//           mix   one 4 KiB CMAC job on queue 0 and 64-byte GCM jobs (16-byte AAD, a new key
//                 each job) on the seven other queues: the mean spacing of the completions
//                 written between the first and the last R beat of the CMAC message (the
//                 bench's view of the CMAC job's first and last step, which it cannot see):
//                 at most 12 cycles.
//           Every job is checked against the reference model. Fails on another configuration,
//           where CMAC_EN is 0, and when not every completion write was seen.
class jice_test_perf_cmac extends jice_test_base;

  localparam int unsigned NUM_JOB_CTX = 64;
  localparam int unsigned SKIP = 32;
  localparam int unsigned AES_L = 57;  // the budget's AES-128 latency
  localparam int unsigned MSG_4K = 4096;

  string which;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task setup_perf(bit hold);
    perf_memory();
    env.irq_on();
    foreach (env.q[k]) begin
      env.q[k].setup(6, 7, 4, 3'b000, 4'b0011);
      env.q[k].batch_all   = 1'b1;
      env.q[k].hold_submit = hold;
    end
    env.start_queues();
  endtask

  function jice_job_spec cmac(int unsigned q, int unsigned c, int unsigned n, string label);
    jice_job_spec s;
    s       = env.gen.cmac_spec(q, c, DIR_ENC, n, 16);
    s.irq   = 1'b0;
    s.align = 64;
    s.label = label;
    return s;
  endfunction

  function void check_limit(string tag, real got, real limit, string unit);
    jice_tb_log::info($sformatf(
                      "PERF perf_cmac_%s: %0.2f %s, target <= %0.2f", tag, got, unit, limit));
    if (got > limit) begin
      jice_tb_log::error(
          $sformatf("perf_cmac_%s: %0.2f %s, above the target of %0.2f", tag, got, unit, limit));
    end
  endfunction

  // 16b and 64b: small messages, a new key each job.
  task small_msgs(int unsigned msg, real limit);
    int unsigned     n;
    longint unsigned t   [$];
    real             per;
    n = cfg.jobs_given ? cfg.jobs : 384;
    for (int unsigned c = 0; c < NUM_JOB_CTX; c++) begin
      env.install_pol(c, KS_128, jice_ctx_table::rand_key(), jice_ctx_table::allow_all(), 1'b0, '0,
                      USE_CMAC);
    end
    setup_perf(1'b1);
    for (int unsigned k = 0; k < n; k++) begin
      void'(env.build_submit(
          cmac(
              k % cfg.num_queues,
              k % NUM_JOB_CTX,
              msg,
              $sformatf(
                  "perf CMAC %0d-byte job %0d", msg, k))
      ));
    end
    env.sb.count_beats = 1'b1;
    env.phase_name = $sformatf("perf_cmac_%s: jobs", which);
    foreach (env.q[k]) env.q[k].hold_submit = 1'b0;
    env.wait_all(40_000 + 200 * longint'(n));
    env.sb.count_beats = 1'b0;
    t = env.sb.cpl_cyc;
    if (t.size() != n) begin
      jice_tb_log::error(
          $sformatf("perf_cmac_%s: %0d completion writes seen for %0d jobs", which, t.size(), n));
      return;
    end
    t.sort();
    per = real'(t[n-1-SKIP] - t[SKIP]) / real'(n - 1 - 2 * SKIP);
    jice_tb_log::info($sformatf(
                      "PERF perf_cmac_%s: completions %0d..%0d of %0d between cycles %0d and %0d",
                      which,
                      SKIP,
                      n - 1 - SKIP,
                      n,
                      t[SKIP],
                      t[n-1-SKIP]
                      ));
    check_limit(which, per, limit, "cycles per completion");
  endtask

  // One 4 KiB message alone on queue q: doorbell to completion write, in cycles.
  task alone(int unsigned q, int unsigned c, output longint unsigned dt);
    jice_job     j;
    int unsigned n0;
    n0 = env.sb.cpl_cyc.size();
    j = env.build_submit(cmac(q, c, MSG_4K, "perf CMAC 4 KiB job alone"));
    env.q[q].hold_submit = 1'b0;
    env.wait_all(200_000);
    env.q[q].hold_submit = 1'b1;
    dt = 0;
    if (env.sb.cpl_cyc.size() != n0 + 1) begin
      jice_tb_log::error("perf_cmac: the completion write of the 4 KiB job was not seen");
      return;
    end
    dt = env.sb.cpl_cyc[n0] - agent_cycle(j.doorbell_done);
    jice_tb_log::info($sformatf("PERF perf_cmac: one 4 KiB message alone: %0d cycles", dt));
  endtask

  task large_msgs();
    longint unsigned dt;
    longint unsigned t0;
    longint unsigned t1;
    jice_job         jobs  [$];
    real             limit;
    for (int unsigned c = 0; c < 8; c++) begin
      env.install_pol(c, KS_128, jice_ctx_table::rand_key(), jice_ctx_table::allow_all(), 1'b0, '0,
                      USE_CMAC);
    end
    setup_perf(1'b1);
    env.sb.count_beats = 1'b1;
    alone(0, 0, dt);
    if (which == "4k") begin
      limit = real'(256 * (AES_L + 4) + 300);
      check_limit("4k", real'(dt), limit, "cycles from the doorbell to the completion");
      env.sb.count_beats = 1'b0;
      return;
    end
    // 4k8: eight at once.
    env.sb.cpl_cyc = {};
    for (int unsigned q = 0; q < 8; q++) begin
      jobs.push_back(env.build_submit(cmac(q, q, MSG_4K, "perf CMAC 4 KiB job, eight at once")));
    end
    foreach (env.q[k]) env.q[k].hold_submit = 1'b0;
    env.wait_all(400_000);
    env.sb.count_beats = 1'b0;
    if (env.sb.cpl_cyc.size() != 8) begin
      jice_tb_log::error("perf_cmac_4k8: not every completion write seen");
      return;
    end
    t0 = agent_cycle(jobs[0].doorbell_done);
    foreach (jobs[k])
      if (agent_cycle(jobs[k].doorbell_done) < t0) t0 = agent_cycle(jobs[k].doorbell_done);
    env.sb.cpl_cyc.sort();
    t1 = env.sb.cpl_cyc[7];
    jice_tb_log::info(
        $sformatf(
        "PERF perf_cmac_4k8: eight 4 KiB messages in %0d cycles, one alone %0d", t1 - t0, dt));
    check_limit("4k8", real'(t1 - t0) / real'(dt), 1.25, "x the time of one alone");
  endtask

  task mix_gcm();
    jice_job_spec     s;
    jice_job          cj;
    jice_axi_err_rule w;
    longint unsigned  t     [$];
    longint unsigned  ta;
    longint unsigned  tb;
    int unsigned      n_gcm;
    key_size_e        ks_l  [$];
    int unsigned      n_in;
    n_gcm = cfg.jobs_given ? cfg.jobs : 2000;
    for (int k = 0; k < 3; k++) if (cfg.ks_ok(key_size_e'(k))) ks_l.push_back(key_size_e'(k));
    for (int unsigned c = 0; c < NUM_JOB_CTX; c++) begin
      env.install(c + 1, ks_l[c%ks_l.size()], jice_ctx_table::rand_key());
    end
    env.install_pol(0, KS_128, jice_ctx_table::rand_key(), jice_ctx_table::allow_all(), 1'b0, '0,
                    USE_CMAC);
    setup_perf(1'b1);
    cj = env.build_submit(cmac(0, 0, MSG_4K, "perf CMAC 4 KiB job among GCM jobs"));
    w = env.axi.add_rule(
        "CMAC message watch",
        1'b0,
        cj.src_segs[0].addr,
        cj.src_segs[0].addr + 64'(MSG_4K) - 1,
        AXI_OKAY,
        0
    );
    for (int unsigned k = 0; k < n_gcm; k++) begin
      s           = new();
      s.label     = $sformatf("perf 64-byte GCM job %0d beside a CMAC job", k);
      s.qid       = 1 + (k % 7);
      s.ctx       = 1 + (k % NUM_JOB_CTX);
      s.dir       = DIR_ENC;
      s.iv        = jice_job_gen::rand_bytes(12);
      s.iv_inline = 1'b1;
      s.aad       = jice_job_gen::rand_bytes(16);
      s.pld       = jice_job_gen::rand_bytes(64);
      s.tag_len   = 16;
      s.irq       = 1'b0;
      s.align     = 64;
      void'(env.build_submit(s));
    end
    env.sb.count_beats = 1'b1;
    env.phase_name = "perf_cmac_mix: jobs";
    env.q[0].hold_submit = 1'b0;
    for (int unsigned q = 1; q < 8; q++) env.q[q].hold_submit = 1'b0;
    env.wait_all(400_000 + 200 * longint'(n_gcm));
    env.sb.count_beats = 1'b0;
    env.axi.remove_rule(w);
    if (w.hits == 0 || !cj.completed) begin
      jice_tb_log::error("perf_cmac_mix: the CMAC message was not read or the job not completed");
      return;
    end
    ta = w.first_hit_cycle + 64'(cfg.rd_lat);
    t  = env.sb.cpl_cyc;
    t.sort();
    tb   = w.rd_done_cycle;
    n_in = 0;
    begin
      longint unsigned first;
      longint unsigned last;
      first = 0;
      last  = 0;
      foreach (t[k]) begin
        if (t[k] < ta || t[k] > tb) continue;
        if (n_in == 0) first = t[k];
        last = t[k];
        n_in++;
      end
      jice_tb_log::info($sformatf(
                        {
                          "PERF perf_cmac_mix: %0d completions between cycles %0d and %0d (the ",
                          "CMAC message reads)"
                        },
                        n_in,
                        ta,
                        tb
                        ));
      if (n_in < 100) begin
        jice_tb_log::error(
            $sformatf("perf_cmac_mix: %0d completions during the CMAC job, too few to measure", n_in
            ));
        return;
      end
      check_limit("mix", real'(last - first) / real'(n_in - 1), 12.0,
                  "cycles between GCM completions while the CMAC job runs");
    end
  endtask

  virtual task body();
    if (!$value$plusargs("PERF=%s", which)) which = "";
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"perf_cmac: the targets are defined at zonal-gateway, not ", cfg.name});
      return;
    end
    if (!cfg.cmac_en) begin
      jice_tb_log::error("perf_cmac: CMAC_EN = 0: the configuration builds no AES-CMAC");
      return;
    end
    case (which)
      "16b": small_msgs(16, 12.0);
      "64b": small_msgs(64, 20.0);
      "4k", "4k8": large_msgs();
      "mix": mix_gcm();
      default: jice_tb_log::error({"perf_cmac: +PERF=16b, 64b, 4k, 4k8 or mix, not ", which});
    endcase
  endtask

endclass : jice_test_perf_cmac
