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

  task setup_perf(bit hold);
    logic  [255:0] k1;
    logic  [255:0] k2;
    krsp_e         st;
    perf_memory();
    env.irq_on();
    jice_test_xts::rand_pair(KS_256, k1, k2);
    env.install_xts(0, KS_256, k1, k2, st);
    if (st != KRSP_DONE) jice_tb_log::error($sformatf("perf_xts: XTS install: %s", st.name()));
    perf_queue0(hold);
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
    int unsigned  n;
    jice_job_spec s;
    jice_job      j;
    n = cfg.jobs_given ? cfg.jobs : 24;
    if (n < 6) begin
      jice_tb_log::error($sformatf("perf_xts: %0d jobs leave no steady-state window", n));
      return;
    end
    setup_perf(1'b1);
    for (int unsigned k = 0; k < n; k++) begin
      s     = xts(dir, PLD_BYTES, DU_512, $sformatf("perf XTS 4 KiB job %0d", k));
      s.irq = (k == n - 1);
      j     = env.gen.build(s);
      env.sb.add_pld_range(j.dst_segs[0].addr, j.dst_segs[0].addr + 64'(PLD_BYTES) - 1);
      env.submit(j);
    end
    perf_stream({"perf_xts_", which}, n, PLD_BYTES / cfg.axi_bytes, MIN_RATE);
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
