// jice_test_perf_xts: the AES-XTS performance targets at zonal-gateway ("AES-XTS: tweak
//                     chains and ciphertext stealing", "Budget at zonal-gateway"), against the
//                     memory with a 50-cycle read latency (no jitter, no backpressure, no
//                     reordering).
// Function: +PERF=<case> selects the target; each prints its figure beside the target (a
//           line "PERF perf_xts_<case>: ...") and fails when it is missed:
//           4k_enc  XTS-AES-256 encryption of 4 KiB jobs of 512-byte data units (+JOBS=N,
//                   default 24, queue 0, one doorbell, 4 KiB-aligned buffers): the W beats of
//                   output payload from the first payload beat of job 2 to the last payload
//                   beat of job N-3, divided by the cycles of that window (as
//                   top_perf_la_4k measures GCM): at least 0.92 output beats per cycle;
//           4k_dec  the same for decryption;
//           cts     one job of one 4 KiB unit (DU_SIZE 4 KiB) alone, PLDLEN 4,096 and then
//                   4,095 (a stolen block), each direction: the cycles from the doorbell (the
//                   cycle the DR_PROD write ended) to the W beat of the completion record; the
//                   4,095-byte job may take at most L + 8 cycles more than the 4,096-byte
//                   one, L the AES latency of the configuration (the unrolled pipeline's fixed
//                   latency, else 1 + 4 x 14 for AES-256 on the iterative unit).
//           Every job is checked against the reference model. Fails on another configuration,
//           where XTS_EN is 0, and when not every payload beat or completion write was seen.
class jice_test_perf_xts extends jice_test_base;

  localparam int unsigned PLD_BYTES = 4096;
  localparam real MIN_RATE = 0.92;
  localparam int unsigned CTS_MARGIN = 8;

  string which;
  logic [127:0] tweak;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // The AES latency L of an AES-256 token in this configuration (specification, "AES
  // pipeline", "Latency and throughput").
  function int unsigned aes_lat();
    if (cfg.aes_unrolled != 0) return AES_UNROLLED_LAT;
    return 1 + AES_ROUND_STAGES * 14;
  endfunction

  // Agent cycle of a bench cycle (the memory agent counts from its own start).
  function longint unsigned agent_cycle(longint unsigned bench_cycle);
    return bench_cycle - (env.ctl.cycle - env.axi.cyc);
  endfunction

  task setup_perf(bit hold);
    logic  [255:0] k1;
    logic  [255:0] k2;
    krsp_e         st;
    perf_memory();
    env.irq_on();
    jice_test_xts::rand_pair(KS_256, k1, k2);
    env.install_xts(0, KS_256, k1, k2, st);
    if (st != KRSP_DONE) jice_tb_log::error($sformatf("perf_xts: XTS install: %s", st.name()));
    env.q[0].setup(6, 6, 1, 3'b000, 4'b0011);
    env.q[0].batch_all   = 1'b1;
    env.q[0].hold_submit = hold;
    if (!env.queues_running) begin
      foreach (env.q[k]) env.q[k].run();
      env.queues_running = 1'b1;
    end
    env.regs.engine_enable(1'b1);
  endtask

  function jice_job_spec xts(dir_e dir, int unsigned n, du_size_e du, string label);
    jice_job_spec s;
    s       = env.gen.xts_spec(0, 0, dir, jice_job_gen::rand_bytes(n), tweak, du);
    tweak   = tweak + 128'(32'(n / 512) + 32'd1);
    s.irq   = 1'b0;
    s.align = 4096;
    s.label = label;
    return s;
  endfunction

  task stream(dir_e dir);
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
    if (n < 6) begin
      jice_tb_log::error($sformatf("perf_xts: %0d jobs leave no steady-state window", n));
      return;
    end
    setup_perf(1'b1);
    beats_job = PLD_BYTES / cfg.axi_bytes;
    for (int unsigned k = 0; k < n; k++) begin
      s     = xts(dir, PLD_BYTES, DU_512, $sformatf("perf XTS 4 KiB job %0d", k));
      s.irq = (k == n - 1);
      j     = env.gen.build(s);
      env.sb.add_pld_range(j.dst_segs[0].addr, j.dst_segs[0].addr + 64'(PLD_BYTES) - 1);
      env.submit(j);
      first_beat.push_back(0);
      last_beat.push_back(0);
      n_beats.push_back(0);
    end
    env.sb.count_beats = 1'b1;
    profile_reads();
    env.phase_name       = {"perf_xts_", which, ": jobs"};
    env.q[0].hold_submit = 1'b0;
    env.wait_all(40_000 + 64 * longint'(n) * longint'(beats_job));
    env.sb.count_beats = 1'b0;
    prof_on = 1'b0;
    foreach (env.sb.pld_cyc[b]) begin
      int unsigned k;
      k = env.sb.pld_rng[b];
      if (n_beats[k] == 0 || env.sb.pld_cyc[b] < first_beat[k]) first_beat[k] = env.sb.pld_cyc[b];
      if (env.sb.pld_cyc[b] > last_beat[k]) last_beat[k] = env.sb.pld_cyc[b];
      n_beats[k]++;
    end
    foreach (n_beats[k]) begin
      if (n_beats[k] != beats_job) begin
        jice_tb_log::error($sformatf(
                           "perf_xts_%s: job %0d has %0d payload W beats, expected %0d",
                           which,
                           k,
                           n_beats[k],
                           beats_job
                           ));
        return;
      end
    end
    t0     = first_beat[2];
    t1     = last_beat[n-3];
    in_win = 0;
    foreach (env.sb.pld_cyc[b]) if (env.sb.pld_cyc[b] >= t0 && env.sb.pld_cyc[b] <= t1) in_win++;
    if (t1 <= t0) begin
      jice_tb_log::error({"perf_xts_", which, ": empty steady-state window"});
      return;
    end
    rate = real'(in_win) / real'(t1 - t0 + 1);
    jice_tb_log::info($sformatf(
                      {
                        "PERF perf_xts_%s: %0d payload W beats in %0d cycles (window: first beat ",
                        "of job 2 at %0d to last beat of job %0d at %0d), %0.3f output beats per ",
                        "cycle, target >= %0.2f"
                      },
                      which,
                      in_win,
                      t1 - t0 + 1,
                      t0,
                      n - 3,
                      t1,
                      rate,
                      MIN_RATE
                      ));
    report_reads({"perf_xts_", which}, t0, t1);
    if (rate < MIN_RATE) begin
      jice_tb_log::error($sformatf(
                         "perf_xts_%s: %0.3f output beats per cycle, below the target of %0.2f",
                         which,
                         rate,
                         MIN_RATE
                         ));
    end
  endtask

  // One job of n bytes in one 4 KiB unit alone: doorbell to completion write, in cycles.
  task alone(dir_e dir, int unsigned n, output longint unsigned dt);
    jice_job     j;
    int unsigned n0;
    n0 = env.sb.cpl_cyc.size();
    j = env.build_submit(xts(dir, n, DU_4K, $sformatf("perf XTS %0d bytes alone", n)));
    env.q[0].hold_submit = 1'b0;
    env.wait_all(200_000);
    env.q[0].hold_submit = 1'b1;
    dt = 0;
    if (env.sb.cpl_cyc.size() != n0 + 1) begin
      jice_tb_log::error($sformatf(
                         "perf_xts_cts: the completion write of the %0d-byte job was not seen", n));
      return;
    end
    dt = env.sb.cpl_cyc[n0] - agent_cycle(j.doorbell_done);
  endtask

  task cts();
    longint unsigned d_full;
    longint unsigned d_cts;
    longint          added;
    int unsigned     limit;
    dir_e            dirs   [2];
    limit = aes_lat() + CTS_MARGIN;
    setup_perf(1'b1);
    env.sb.count_beats = 1'b1;
    dirs = '{DIR_ENC, DIR_DEC};
    foreach (dirs[d]) begin
      env.phase_name = $sformatf("perf_xts_cts: %s", dirs[d].name());
      alone(dirs[d], PLD_BYTES, d_full);
      alone(dirs[d], PLD_BYTES - 1, d_cts);
      added = longint'(d_cts) - longint'(d_full);
      jice_tb_log::info($sformatf(
                        {
                          "PERF perf_xts_cts: %s, one 4 KiB unit: 4,096 bytes %0d cycles, ",
                          "4,095 bytes %0d cycles from the doorbell to the completion: %0d ",
                          "cycles added, ",
                          "target <= L + %0d = %0d (L = %0d)"
                        },
                        dirs[d].name(),
                        d_full,
                        d_cts,
                        added,
                        CTS_MARGIN,
                        limit,
                        aes_lat()
                        ));
      if (d_full == 0 || d_cts == 0) continue;
      if (added > longint'(limit)) begin
        jice_tb_log::error($sformatf(
                           "perf_xts_cts: %s: %0d cycles added by stealing, above the target %0d",
                           dirs[d].name(),
                           added,
                           limit
                           ));
      end
    end
    env.sb.count_beats = 1'b0;
  endtask

  virtual task body();
    if (!$value$plusargs("PERF=%s", which)) which = "";
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"perf_xts: the targets are defined at zonal-gateway, not ", cfg.name});
      return;
    end
    if (!cfg.xts_en) begin
      jice_tb_log::error("perf_xts: XTS_EN is 0 (AES-XTS not built): the XTS targets cannot run");
      return;
    end
    for (int k = 0; k < 4; k++) tweak[32*k+:32] = $urandom();
    case (which)
      "4k_enc": stream(DIR_ENC);
      "4k_dec": stream(DIR_DEC);
      "cts":    cts();
      default:  jice_tb_log::error({"perf_xts: unknown +PERF=", which});
    endcase
  endtask

endclass : jice_test_perf_xts
