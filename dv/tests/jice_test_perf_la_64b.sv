// jice_test_perf_la_64b: small-job target of the requirement at zonal-gateway: jobs of
//                        64-byte payload and 16-byte AAD, with the key changing on every job
//                        across eight queues, complete one per 10 cycles against the memory
//                        with 50-cycle read latency.
// Function: memory with a fixed 50-cycle read latency, no jitter, no backpressure and no
//           reordering; 64 contexts with random keys (AES-128, -192 and -256 in turn);
//           +JOBS=N encryption jobs (default 384) spread over the eight queues, job k on
//           queue k mod 8 and context k mod 64, so that two jobs next to each other in any
//           dispatch order have different keys; 96-bit inline IV, 16-byte tag, 64-byte
//           aligned buffers; each queue posts its jobs with one doorbell, equal WRR weights.
//           Every job is checked against the reference model. Measured: the cycles of the W
//           beats that write completion records (the beat with the record's phase bit),
//           sorted; the steady-state window leaves out the first and the last 32
//           completions; cycles per completion = window cycles / completions in it. Fails
//           above 10 cycles per completion, on another configuration, and when not every
//           completion write was seen.
class jice_test_perf_la_64b extends jice_test_base;

  localparam int unsigned PLD_BYTES = 64;
  localparam int unsigned AAD_BYTES = 16;
  localparam int unsigned NUM_JOB_CTX = 64;
  localparam int unsigned SKIP = 32;
  localparam real MAX_CYCLES = 10.0;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned     n;
    jice_job_spec    s;
    key_size_e       sizes   [$];
    longint unsigned t       [$];
    longint unsigned t0;
    longint unsigned t1;
    real             per_job;
    n = cfg.jobs_given ? cfg.jobs : 384;
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"perf_la_64b: the target is defined at zonal-gateway, not ", cfg.name});
      return;
    end
    if (n < 2 * SKIP + 16 || n > 63 * cfg.num_queues) begin
      jice_tb_log::error(
          $sformatf("perf_la_64b: +JOBS=%0d outside %0d..%0d", n, 2 * SKIP + 16, 63 * cfg.num_queues
          ));
      return;
    end
    perf_memory();
    env.irq_on();
    for (int k = 0; k < 3; k++) if (cfg.ks_ok(key_size_e'(k))) sizes.push_back(key_size_e'(k));
    for (int unsigned c = 0; c < NUM_JOB_CTX; c++) begin
      env.install(c, sizes[c%sizes.size()], jice_ctx_table::rand_key());
    end
    foreach (env.q[k]) begin
      env.q[k].setup(6, 7, 4, 3'b000, 4'b0011);
      env.q[k].batch_all   = 1'b1;
      env.q[k].hold_submit = 1'b1;
    end
    if (!env.queues_running) begin
      foreach (env.q[k]) env.q[k].run();
      env.queues_running = 1'b1;
    end
    env.regs.engine_enable(1'b1);
    for (int unsigned k = 0; k < n; k++) begin
      s           = new();
      s.label     = $sformatf("perf 64-byte job %0d", k);
      s.qid       = k % cfg.num_queues;
      s.ctx       = k % NUM_JOB_CTX;
      s.dir       = DIR_ENC;
      s.iv        = jice_job_gen::rand_bytes(12);
      s.iv_inline = 1'b1;
      s.aad       = jice_job_gen::rand_bytes(AAD_BYTES);
      s.pld       = jice_job_gen::rand_bytes(PLD_BYTES);
      s.tag_len   = 16;
      s.irq       = 1'b0;
      s.align     = 64;
      void'(env.build_submit(s));
    end
    env.sb.count_beats = 1'b1;
    profile_reads();
    env.phase_name = "perf_la_64b: jobs";
    foreach (env.q[k]) env.q[k].hold_submit = 1'b0;
    env.wait_all(40_000 + 200 * longint'(n));
    env.sb.count_beats = 1'b0;
    prof_on = 1'b0;
    t = env.sb.cpl_cyc;
    if (t.size() != n) begin
      jice_tb_log::error(
          $sformatf("perf_la_64b: %0d completion record writes seen for %0d jobs", t.size(), n));
      return;
    end
    t.sort();
    t0      = t[SKIP];
    t1      = t[n-1-SKIP];
    per_job = real'(t1 - t0) / real'(n - 1 - 2 * SKIP);
    jice_tb_log::info($sformatf(
                      {
                        "PERF perf_la_64b: completions %0d..%0d of %0d between cycles %0d and ",
                        "%0d: %0.2f cycles per completion, target <= %0.1f"
                      },
                      SKIP,
                      n - 1 - SKIP,
                      n,
                      t0,
                      t1,
                      per_job,
                      MAX_CYCLES
                      ));
    jice_tb_log::info($sformatf(
                      {
                        "PERF perf_la_64b: whole run %0d completions from cycle %0d to %0d ",
                        "(%0.2f cycles each)"
                      },
                      n,
                      t[0],
                      t[n-1],
                      real'(t[n-1] - t[0]) / real'(n - 1)
                      ));
    report_reads("perf_la_64b", t0, t1);
    if (per_job > MAX_CYCLES) begin
      jice_tb_log::error(
          $sformatf(
          "perf_la_64b: %0.2f cycles per completion, above the target of %0.1f", per_job, MAX_CYCLES
          ));
    end
  endtask

endclass : jice_test_perf_la_64b
