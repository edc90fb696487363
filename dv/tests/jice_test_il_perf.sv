// jice_test_il_perf: inline targets of the requirement at zonal-gateway, AES-256 transmit.
// Function: egress always ready, ingress without gaps, memory with the fixed 50-cycle read
//           latency. Measured at the port (edge counts of the stream links):
//           - latency: first ingress beat handshake to the first egress beat valid, on single
//             frames of 64 and 1,518 bytes with the look-aside channel idle, and again while
//             4 KiB AES-256 look-aside jobs on every queue keep the engine saturated (every
//             probe must leave while look-aside jobs are in flight, and the two channels
//             together must give MIN_BUSY output blocks per cycle or more meanwhile); target
//             at most 72;
//           - ICV: from the cycle the last egress beat of payload bytes only is valid (the
//             beat with the last payload byte, or the one before it when that beat also
//             holds ICV bytes and so waits for the tag) to the cycle the beat holding the
//             ICV's last byte is valid, on the same frames; target at most 16;
//           - 64-byte frames back to back: egress frames per cycle from the first egress beat
//             of frame 8 to that of frame N-8; target one frame per 13 cycles;
//           - 1,518-byte frames back to back: egress beats from the first beat of frame 2 to
//             the last beat of frame N-3 over the cycles of that window; target >= 0.92
//             beats per cycle (look-aside idle).
//           Every frame is also checked against the reference model. Each figure is printed
//           (PERF lines) and a miss fails the test. Fails on another configuration (the
//           targets are defined at zonal-gateway).
class jice_test_il_perf extends jice_test_base;

  localparam int unsigned MAX_LATENCY = 72;
  localparam int unsigned MAX_ICV = 16;
  localparam real MAX_CYC_64B = 13.0;
  localparam real MIN_RATE_1518 = 0.92;
  localparam int unsigned HDR = 28;
  localparam int unsigned N_64 = 64;
  localparam int unsigned N_1518 = 16;
  localparam int unsigned LA_JOBS = 48;
  // Output blocks of both channels per cycle (look-aside W beats and inline egress beats, one
  // block each at 128 bits) that count as the engine saturated while the probes run: the
  // look-aside throughput target of the requirement, 0.92.
  localparam real MIN_BUSY = 0.92;

  int unsigned     il_c;
  longint unsigned worst_lat;
  longint unsigned worst_icv;
  bit              la_done;
  bit              la_stop;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  function jice_il_frame tx_frame(int unsigned len, string name);
    return env.il_seq.frame(il_c, DIR_ENC, MS_CONF, 0, HDR, len - HDR, env.il_seq.next_tx_pn(il_c),
                            0, name);
  endfunction

  // Latency and ICV figures of one checked frame.
  function void figures(jice_il_frame f, output longint unsigned lat, output longint unsigned icv);
    int unsigned b_pay;
    int unsigned b_icv;
    lat = 0;
    icv = 0;
    if (f.egress == null || f.egress.beats() == 0) begin
      jice_tb_log::error({"il_perf: no egress record for ", f.describe()});
      return;
    end
    b_pay = f.egress.beat_of(f.eg_payload_bytes() - 1);
    b_icv = f.egress.beat_of(f.egress.data.size() - 1);
    // A beat holding the last payload bytes and the first ICV bytes waits for the tag: count
    // from the beat before it, the last one of payload bytes only.
    if (b_pay > 0 && f.egress.beat_off[b_pay] + f.egress.beat_n[b_pay] > f.eg_payload_bytes()) begin
      b_pay--;
    end
    lat = f.egress.first_valid() - f.t_in_first;
    icv = f.egress.beat_valid[b_icv] - f.egress.beat_valid[b_pay];
  endfunction

  task single(int unsigned len, string what);
    jice_il_frame    f;
    longint unsigned lat;
    longint unsigned icv;
    f     = tx_frame(len, what);
    f.gap = 0;
    env.il_seq.submit(f);
    env.il_seq.wait_done(100_000);
    figures(f, lat, icv);
    jice_tb_log::info($sformatf(
                      {
                        "PERF il_perf: %s, %0d-byte frame: first ingress beat to first egress ",
                        "beat %0d cycles (target <= %0d); last payload beat to the ICV's last ",
                        "byte %0d cycles (target <= %0d)"
                      },
                      what,
                      len,
                      lat,
                      MAX_LATENCY,
                      icv,
                      MAX_ICV
                      ));
    // For information: the last ingress beat to the ICV's last byte (includes the cipher).
    if (f.egress != null && f.egress.beats() > 0) begin
      jice_tb_log::info($sformatf(
                        "il_perf: %s, %0d-byte frame: last ingress beat to the ICV's last byte %0d",
                        what,
                        len,
                        f.egress.last_valid() - f.t_in_last
                        ));
    end
    if (lat > longint'(MAX_LATENCY)) begin
      jice_tb_log::error($sformatf(
                         "il_perf: %s latency %0d cycles above %0d", what, lat, MAX_LATENCY));
    end
    if (icv > longint'(MAX_ICV)) begin
      jice_tb_log::error(
          $sformatf(
          "il_perf: %s ICV %0d cycles after the last payload beat, above %0d", what, icv, MAX_ICV));
    end
    if (lat > worst_lat) worst_lat = lat;
    if (icv > worst_icv) worst_icv = icv;
  endtask

  // 4 KiB AES-256 encryptions on every queue, kept coming until stopped.
  task la_traffic();
    jice_job_spec s;
    int unsigned  k;
    k = 0;
    while (!la_stop && k < LA_JOBS) begin
      while (env.outstanding() >= 4 * cfg.num_queues && !la_stop) @(posedge env.ctl.clk);
      if (la_stop) break;
      s           = new();
      s.label     = $sformatf("saturating 4 KiB job %0d", k);
      s.qid       = k % cfg.num_queues;
      s.ctx       = 1;
      s.dir       = DIR_ENC;
      s.iv        = jice_job_gen::rand_bytes(12);
      s.iv_inline = 1'b1;
      s.aad       = jice_job_gen::rand_bytes(32);
      s.pld       = jice_job_gen::rand_bytes(4096);
      s.tag_len   = 16;
      s.irq       = 1'b0;
      s.align     = 4096;
      void'(env.build_submit(s));
      k++;
    end
    la_done = 1'b1;
  endtask

  // Back-to-back frames of one length; returns the frames.
  task burst(int unsigned len, int unsigned n, string what, ref jice_il_frame fs[$]);
    jice_il_frame f;
    fs = {};
    for (int unsigned k = 0; k < n; k++) begin
      f     = tx_frame(len, $sformatf("%s %0d", what, k));
      f.gap = 0;
      fs.push_back(f);
    end
    foreach (fs[k]) env.il_seq.submit(fs[k]);
    env.il_seq.wait_done(200_000);
    foreach (fs[k]) begin
      if (fs[k].egress == null) begin
        jice_tb_log::error({"il_perf: no egress for ", fs[k].describe()});
        return;
      end
    end
  endtask

  virtual task body();
    jice_il_frame    fs      [$];
    longint unsigned n_w0;
    longint unsigned la_w0;
    longint unsigned la_t0;
    real             la_rate;
    real             busy;
    longint unsigned il_b0;
    int unsigned     nb;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned beats;
    real             cyc;
    real             rate;
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"il_perf: the targets are defined at zonal-gateway, not ", cfg.name});
      return;
    end
    perf_memory();
    env.irq_on();
    il_c = 0;
    env.install(il_c, KS_256, jice_ctx_table::rand_key());
    env.install(1, KS_256, jice_ctx_table::rand_key());
    env.setup_queues(6, 6, 4, 6);
    env.il_seq.enable(1'b1);
    env.il_seq.set_attrs(il_c, {$urandom, $urandom}, 64'd0, 64'hffff_ffff, 64'd1, 32'd0, 1'b0);
    env.axis_m.valid_rate = 100;
    env.axis_s.ready_rate = 100;
    env.il_seq.gap_min    = 0;
    env.il_seq.gap_max    = 0;
    worst_lat             = 0;
    worst_icv             = 0;
    // Latency and ICV, look-aside idle.
    env.phase_name        = "il_perf: latency, look-aside idle";
    for (int k = 0; k < 4; k++) begin
      single(64, "look-aside idle");
      single(1518, "look-aside idle");
    end
    // Latency and ICV with the engine saturated by look-aside jobs.
    env.phase_name = "il_perf: latency, look-aside saturating";
    la_stop        = 1'b0;
    la_done        = 1'b0;
    nb             = 4 * 4096 / cfg.axi_bytes;
    n_w0           = env.axi.n_w + longint'(nb);
    fork
      la_traffic();
    join_none
    // Saturated: four jobs' worth of output written.
    while (env.axi.n_w < n_w0) @(posedge env.ctl.clk);
    la_w0 = env.axi.n_w;
    la_t0 = env.ctl.cycle;
    il_b0 = env.axis_s.n_beats;
    for (int k = 0; k < 4; k++) begin
      if (env.outstanding() == 0) jice_tb_log::error("il_perf: no look-aside job in flight");
      single(64, "look-aside saturating");
      if (env.outstanding() == 0) jice_tb_log::error("il_perf: look-aside jobs ended too early");
      single(1518, "look-aside saturating");
      repeat (100) @(posedge env.ctl.clk);
    end
    la_rate = real'(env.axi.n_w - la_w0) / real'(env.ctl.cycle - la_t0);
    busy    = la_rate + real'(env.axis_s.n_beats - il_b0) / real'(env.ctl.cycle - la_t0);
    jice_tb_log::info($sformatf(
                      {
                        "PERF il_perf: while the probes ran: %0.3f look-aside W beats and %0.3f ",
                        "output blocks of both channels per cycle (saturated: at least %0.2f)"
                      },
                      la_rate,
                      busy,
                      MIN_BUSY
                      ));
    if (busy < MIN_BUSY) begin
      jice_tb_log::error(
          $sformatf("il_perf: %0.3f output blocks per cycle: the engine was not saturated", busy));
    end
    la_stop = 1'b1;
    while (!la_done) @(posedge env.ctl.clk);
    env.wait_all();
    jice_tb_log::info(
        $sformatf(
        "PERF il_perf: worst latency %0d cycles, worst ICV %0d cycles", worst_lat, worst_icv));
    // 64-byte frames back to back.
    env.phase_name = "il_perf: 64-byte frames";
    burst(64, N_64, "64-byte", fs);
    if (fs.size() == N_64 && fs[N_64-9].egress != null) begin
      t0  = fs[8].egress.first_valid();
      t1  = fs[N_64-8].egress.first_valid();
      cyc = real'(t1 - t0) / real'(N_64 - 16);
      jice_tb_log::info($sformatf(
                        {
                          "PERF il_perf: 64-byte frames back to back: %0.2f cycles per frame ",
                          "(frames 8..%0d, %0d cycles), target <= %0.1f"
                        },
                        cyc,
                        N_64 - 8,
                        t1 - t0,
                        MAX_CYC_64B
                        ));
      if (cyc > MAX_CYC_64B) begin
        jice_tb_log::error(
            $sformatf("il_perf: %0.2f cycles per 64-byte frame, above %0.1f", cyc, MAX_CYC_64B));
      end
    end
    // 1,518-byte frames back to back.
    env.phase_name = "il_perf: 1518-byte frames";
    burst(1518, N_1518, "1518-byte", fs);
    if (fs.size() == N_1518 && fs[N_1518-3].egress != null) begin
      t0    = fs[2].egress.first_valid();
      t1    = fs[N_1518-3].egress.last_valid();
      beats = 0;
      for (int unsigned k = 2; k <= N_1518 - 3; k++) beats += longint'(fs[k].egress.beats());
      rate = real'(beats) / real'(t1 - t0 + 1);
      jice_tb_log::info($sformatf(
                        {
                          "PERF il_perf: 1518-byte frames back to back: %0d egress beats in %0d ",
                          "cycles (frames 2..%0d), %0.3f beats per cycle, target >= %0.2f"
                        },
                        beats,
                        t1 - t0 + 1,
                        N_1518 - 3,
                        rate,
                        MIN_RATE_1518
                        ));
      if (rate < MIN_RATE_1518) begin
        jice_tb_log::error($sformatf(
                           "il_perf: %0.3f egress beats per cycle on 1518-byte frames, below %0.2f",
                           rate,
                           MIN_RATE_1518
                           ));
      end
    end
    env.il_expect_checked(8 + 8 + N_64 + N_1518);
  endtask

endclass : jice_test_il_perf
