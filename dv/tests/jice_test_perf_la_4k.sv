// jice_test_perf_la_4k: look-aside throughput target of the requirement at zonal-gateway:
//                       AES-256-GCM on 4 KiB jobs with 32-byte AAD sustains at least 0.92
//                       output beats per cycle against the memory with 50-cycle read latency.
// Function: memory with a fixed 50-cycle read latency, no jitter, no backpressure and no
//           reordering; one AES-256 context; +JOBS=N encryption jobs (default 24) on queue 0,
//           each 4096 bytes of payload and 32 bytes of AAD, 96-bit inline IV, 16-byte tag,
//           4 KiB-aligned buffers, posted with one doorbell. Every job is checked against the
//           reference model. Measured: the W beats of output payload from the first payload
//           beat of job 2 to the last payload beat of job N-3 (the steady-state window, which
//           leaves out the first descriptor fetch and the drain), divided by the cycles of the
//           window. Fails below 0.92 beats per cycle, on another configuration (the target is
//           defined at zonal-gateway) and when not every payload beat was seen.
class jice_test_perf_la_4k extends jice_test_base;

  localparam int unsigned PLD_BYTES = 4096;
  localparam int unsigned AAD_BYTES = 32;
  localparam real MIN_RATE = 0.92;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned     n;
    int unsigned     beats_job;
    jice_job_spec    s;
    jice_job         j;
    longint unsigned first_beat[$];
    longint unsigned last_beat [$];
    int unsigned     n_beats   [$];
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned in_win;
    real             rate;
    n = cfg.jobs_given ? cfg.jobs : 24;
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"perf_la_4k: the target is defined at zonal-gateway, not ", cfg.name});
      return;
    end
    if (n < 6) begin
      jice_tb_log::error($sformatf("perf_la_4k: %0d jobs leave no steady-state window", n));
      return;
    end
    perf_memory();
    env.irq_on();
    env.install(0, KS_256, jice_ctx_table::rand_key());
    env.q[0].setup(6, 6, 1, 3'b000, 4'b0011);
    env.q[0].batch_all   = 1'b1;
    env.q[0].hold_submit = 1'b1;
    if (!env.queues_running) begin
      foreach (env.q[k]) env.q[k].run();
      env.queues_running = 1'b1;
    end
    env.regs.engine_enable(1'b1);
    beats_job = PLD_BYTES / cfg.axi_bytes;
    for (int unsigned k = 0; k < n; k++) begin
      s           = new();
      s.label     = $sformatf("perf 4 KiB job %0d", k);
      s.qid       = 0;
      s.ctx       = 0;
      s.dir       = DIR_ENC;
      s.iv        = jice_job_gen::rand_bytes(12);
      s.iv_inline = 1'b1;
      s.aad       = jice_job_gen::rand_bytes(AAD_BYTES);
      s.pld       = jice_job_gen::rand_bytes(PLD_BYTES);
      s.tag_len   = 16;
      s.irq       = (k == n - 1);
      s.align     = 4096;
      j           = env.gen.build(s);
      env.sb.add_pld_range(j.dst_segs[0].addr, j.dst_segs[0].addr + 64'(PLD_BYTES) - 1);
      env.submit(j);
      first_beat.push_back(0);
      last_beat.push_back(0);
      n_beats.push_back(0);
    end
    env.sb.count_beats = 1'b1;
    profile_reads();
    env.phase_name       = "perf_la_4k: jobs";
    env.q[0].hold_submit = 1'b0;
    env.wait_all(40_000 + 64 * longint'(n) * longint'(beats_job));
    env.sb.count_beats = 1'b0;
    prof_on = 1'b0;
    // Per-job first and last payload beat.
    foreach (env.sb.pld_cyc[b]) begin
      int unsigned k;
      k = env.sb.pld_rng[b];
      if (n_beats[k] == 0 || env.sb.pld_cyc[b] < first_beat[k]) first_beat[k] = env.sb.pld_cyc[b];
      if (env.sb.pld_cyc[b] > last_beat[k]) last_beat[k] = env.sb.pld_cyc[b];
      n_beats[k]++;
    end
    foreach (n_beats[k]) begin
      if (n_beats[k] != beats_job) begin
        jice_tb_log::error(
            $sformatf(
            "perf_la_4k: job %0d has %0d payload W beats, expected %0d", k, n_beats[k], beats_job));
        return;
      end
    end
    t0     = first_beat[2];
    t1     = last_beat[n-3];
    in_win = 0;
    foreach (env.sb.pld_cyc[b]) if (env.sb.pld_cyc[b] >= t0 && env.sb.pld_cyc[b] <= t1) in_win++;
    if (t1 <= t0) begin
      jice_tb_log::error("perf_la_4k: empty steady-state window");
      return;
    end
    rate = real'(in_win) / real'(t1 - t0 + 1);
    jice_tb_log::info($sformatf(
                      {
                        "PERF perf_la_4k: %0d payload W beats in %0d cycles (window: first beat ",
                        "of job 2 at %0d to last beat of job %0d at %0d), %0.3f output beats per ",
                        "cycle, target >= %0.2f"
                      },
                      in_win,
                      t1 - t0 + 1,
                      t0,
                      n - 3,
                      t1,
                      rate,
                      MIN_RATE
                      ));
    jice_tb_log::info($sformatf(
                      {
                        "PERF perf_la_4k: whole run %0d beats from cycle %0d to %0d (%0.3f per ",
                        "cycle)"
                      },
                      env.sb.pld_cyc.size(),
                      first_beat[0],
                      last_beat[n-1],
                      real'(env.sb.pld_cyc.size()) / real'(last_beat[n-1] - first_beat[0] + 1)
                      ));
    report_reads("perf_la_4k", t0, t1);
    if (rate < MIN_RATE) begin
      jice_tb_log::error(
          $sformatf(
          "perf_la_4k: %0.3f output beats per cycle, below the target of %0.2f", rate, MIN_RATE));
    end
  endtask

endclass : jice_test_perf_la_4k
