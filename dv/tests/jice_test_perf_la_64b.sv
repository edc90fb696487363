// jice_test_perf_la_64b: small-job target of the requirement at zonal-gateway: jobs of
//                        64-byte payload and 16-byte AAD, with the key changing on every job
//                        across eight queues, complete one per 10 cycles.
// Function: perf_memory() (first R beat 50 cycles after the AR handshake, oldest ready burst
//           first at one beat per cycle, no backpressure, B 4 cycles after the last W beat,
//           checked by the agent); 64 contexts with random AES-128, -192 and -256 keys in
//           turn; eight queues with 128-entry descriptor and completion rings, all with WRR
//           weight +WEIGHT=N (default 4; 1 leaves Q_CTRL.WEIGHT at its reset value 0, taken
//           as 1; read back). A round: +JOBS=N encryption jobs (default 320), job k on queue
//           k mod 8 and context k mod 64, each queue's jobs posted with one doorbell; 96-bit
//           inline IV, 16-byte tag; AAD, source and destination buffers at odd multiples of
//           +ALIGN=N bytes (16, 64 or 256; default 64), checked per buffer. +ROUNDS=R rounds
//           one after the other (default 1), new buffers each. Every job is checked against
//           the reference model. Measured per round: the sorted cycles of the W beats that
//           write completion records; (t[N - N/8] - t[N/8]) / (N - 2 x (N/8)), completions 40
//           to 280 of 320. Fails when a round is above 10 cycles per completion, on another
//           configuration, when not every completion write was seen and when the memory
//           timing was not checked.
class jice_test_perf_la_64b extends jice_test_base;

  localparam int unsigned PLD_BYTES = 64;
  localparam int unsigned AAD_BYTES = 16;
  localparam int unsigned NUM_JOB_CTX = 64;
  localparam int unsigned DR_LOG2 = 7;
  localparam int unsigned CR_LOG2 = 7;
  localparam int unsigned JOBS_DEFAULT = 320;
  localparam int unsigned WEIGHT_DEFAULT = 4;
  localparam int unsigned ALIGN_DEFAULT = 64;
  localparam int unsigned ROUNDS_DEFAULT = 1;
  localparam real MAX_CYCLES = 10.0;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Each buffer of job j at an odd multiple of align; counts the 16-byte aligned ones by
  // their offset modulo 64 (ofs16: 16, ofs48: 48) and the buffers that cross a 4 KB line.
  function void check_align(jice_job j, int unsigned align, ref int unsigned ofs16,
                            ref int unsigned ofs48, ref int unsigned cross_4k);
    sg_t             segs[$];
    longint unsigned a;
    segs = {j.aad_segs[0], j.src_segs[0], j.dst_segs[0]};
    foreach (segs[k]) begin
      a = segs[k].addr;
      if ((a & longint'(2 * align - 1)) != longint'(align)) begin
        jice_tb_log::error(
            $sformatf(
            "perf_la_64b: job %0d buffer at %h is not an odd multiple of %0d", j.id, a, align));
      end
      if ((a & 64'h3F) == 64'h10) ofs16++;
      if ((a & 64'h3F) == 64'h30) ofs48++;
      if ((a >> 12) != ((a + 64'(segs[k].len) - 1) >> 12)) cross_4k++;
    end
  endfunction

  // One round: n jobs built and posted (each queue's with one doorbell), run to the end;
  // returns the cycles per completion over completions n/8 to n - n/8 of the round.
  task round(int unsigned r, int unsigned n, int unsigned align, string tag, output real per_job);
    int unsigned            first;
    int unsigned            last;
    int unsigned            ofs16;
    int unsigned            ofs48;
    int unsigned            cross_4k;
    logic            [31:0] v;
    longint unsigned        db0      [$];
    jice_job_spec           s;
    jice_job                j;
    longint unsigned        t        [$];
    longint unsigned        t0;
    longint unsigned        t1;
    per_job  = 0.0;
    ofs16    = 0;
    ofs48    = 0;
    cross_4k = 0;
    // The previous round's descriptors are all fetched: DR_CONS read as software would, so
    // that each queue sees the whole ring free and posts the round with one doorbell.
    foreach (env.q[k]) begin
      env.q[k].hold_submit = 1'b1;
      db0.push_back(env.q[k].n_doorbells);
      env.regs.rd(env.regs.qaddr(k, Q_DR_CONS), v);
      env.q[k].cons_seen = int'(v[15:0]) & env.q[k].dr_mask();
    end
    for (int unsigned k = 0; k < n; k++) begin
      s             = new();
      s.label       = $sformatf("perf 64-byte job %0d of round %0d", k, r);
      s.qid         = k % cfg.num_queues;
      s.ctx         = k % NUM_JOB_CTX;
      s.dir         = DIR_ENC;
      s.iv          = jice_job_gen::rand_bytes(12);
      s.iv_inline   = 1'b1;
      s.aad         = jice_job_gen::rand_bytes(AAD_BYTES);
      s.pld         = jice_job_gen::rand_bytes(PLD_BYTES);
      s.tag_len     = 16;
      s.irq         = 1'b0;
      s.align       = align;
      s.align_exact = 1'b1;
      j             = env.build_submit(s);
      check_align(j, align, ofs16, ofs48, cross_4k);
    end
    jice_tb_log::info($sformatf(
                      {
                        "PERF %s round %0d: %0d buffers at odd multiples of %0d bytes (%0d at ",
                        "16 and %0d at 48 modulo 64), %0d crossing a 4 KB line"
                      },
                      tag,
                      r,
                      3 * n,
                      align,
                      ofs16,
                      ofs48,
                      cross_4k
                      ));
    if (align == 16 && (ofs16 == 0 || ofs48 == 0)) begin
      jice_tb_log::error($sformatf(
                         "%s: 16-byte aligned buffers not at both 16 and 48 modulo 64", tag));
    end
    env.sb.cpl_cyc     = {};
    env.sb.count_beats = 1'b1;
    env.phase_name     = $sformatf("perf_la_64b: jobs of round %0d", r);
    foreach (env.q[k]) env.q[k].hold_submit = 1'b0;
    env.wait_all(40_000 + 200 * longint'(n));
    env.sb.count_beats = 1'b0;
    foreach (env.q[k]) begin
      if (env.q[k].n_doorbells - db0[k] != 1) begin
        jice_tb_log::error($sformatf(
                           "%s: queue %0d posted round %0d with %0d doorbells",
                           tag,
                           k,
                           r,
                           env.q[k].n_doorbells - db0[k]
                           ));
      end
    end
    t = env.sb.cpl_cyc;
    if (t.size() != n) begin
      jice_tb_log::error($sformatf(
                         "%s: %0d completion record writes seen for %0d jobs", tag, t.size(), n));
      return;
    end
    t.sort();
    first   = n / 8;
    last    = n - n / 8;
    t0      = t[first];
    t1      = t[last];
    per_job = real'(t1 - t0) / real'(last - first);
    jice_tb_log::info($sformatf(
                      {
                        "PERF %s round %0d: completions %0d..%0d of %0d between cycles %0d and ",
                        "%0d: %0.2f cycles per completion, target <= %0.1f (whole round %0.2f)"
                      },
                      tag,
                      r,
                      first,
                      last,
                      n,
                      t0,
                      t1,
                      per_job,
                      MAX_CYCLES,
                      real'(t[n-1] - t[0]) / real'(n - 1)
                      ));
    report_reads($sformatf("%s round %0d", tag, r), t0, t1);
  endtask

  virtual task body();
    int unsigned        n;
    int unsigned        weight;
    int unsigned        align;
    int unsigned        rounds;
    logic        [31:0] v;
    key_size_e          sizes   [$];
    real                per_job;
    real                worst;
    real                sum;
    string              tag;
    n = cfg.jobs_given ? cfg.jobs : JOBS_DEFAULT;
    if (!$value$plusargs("WEIGHT=%d", weight)) weight = WEIGHT_DEFAULT;
    if (!$value$plusargs("ALIGN=%d", align)) align = ALIGN_DEFAULT;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = ROUNDS_DEFAULT;
    tag = $sformatf("perf_la_64b_w%0d_a%0d", weight, align);
    if (cfg.name != "zonal-gateway") begin
      jice_tb_log::error({"perf_la_64b: the target is defined at zonal-gateway, not ", cfg.name});
      return;
    end
    if (n < 8 * cfg.num_queues || n > ((1 << DR_LOG2) - 1) * cfg.num_queues) begin
      jice_tb_log::error($sformatf(
                         "perf_la_64b: +JOBS=%0d outside %0d..%0d",
                         n,
                         8 * cfg.num_queues,
                         ((1 << DR_LOG2) - 1) * cfg.num_queues
                         ));
      return;
    end
    if (weight < 1 || weight > 15) begin
      jice_tb_log::error($sformatf("perf_la_64b: +WEIGHT=%0d outside 1..15", weight));
      return;
    end
    if (align != 16 && align != 64 && align != 256) begin
      jice_tb_log::error($sformatf("perf_la_64b: +ALIGN=%0d, not 16, 64 or 256", align));
      return;
    end
    if (rounds < 1 || rounds > 16) begin
      jice_tb_log::error($sformatf("perf_la_64b: +ROUNDS=%0d outside 1..16", rounds));
      return;
    end
    perf_memory();
    env.irq_on();
    for (int k = 0; k < 3; k++) if (cfg.ks_ok(key_size_e'(k))) sizes.push_back(key_size_e'(k));
    for (int unsigned c = 0; c < NUM_JOB_CTX; c++) begin
      env.install(c, sizes[c%sizes.size()], jice_ctx_table::rand_key());
    end
    // Weight 1 as software leaves it: the WEIGHT field at its reset value 0 (registers,
    // Q_CTRL: 0 taken as 1).
    foreach (env.q[k]) begin
      env.q[k].setup(DR_LOG2, CR_LOG2, (weight == 1) ? 0 : weight, 3'b000, 4'b0011);
      env.q[k].batch_all   = 1'b1;
      env.q[k].hold_submit = 1'b1;
      env.regs.rd(env.regs.qaddr(k, Q_CTRL), v);
      if (int'(v[QCTRL_WEIGHT_LSB+:4]) != ((weight == 1) ? 0 : weight)) begin
        jice_tb_log::error(
            $sformatf(
            "perf_la_64b: queue %0d Q_CTRL %h, WEIGHT not %0d", k, v, (weight == 1) ? 0 : weight));
      end
    end
    env.start_queues();
    profile_reads();
    worst = 0.0;
    sum   = 0.0;
    for (int unsigned r = 0; r < rounds; r++) begin
      round(r, n, align, tag, per_job);
      sum += per_job;
      if (per_job > worst) worst = per_job;
    end
    prof_on = 1'b0;
    check_perf_memory(tag);
    jice_tb_log::info($sformatf(
                      {
                        "PERF %s: weight %0d, %0d-byte aligned buffers, %0d rounds of %0d jobs: ",
                        "worst %0.2f, mean %0.2f cycles per completion, target <= %0.1f"
                      },
                      tag,
                      weight,
                      align,
                      rounds,
                      n,
                      worst,
                      sum / real'(rounds),
                      MAX_CYCLES
                      ));
    if (worst > MAX_CYCLES) begin
      jice_tb_log::error($sformatf(
                         {
                           "%s: %0.2f cycles per completion in the worst round, above the target ",
                           "of %0.1f"
                         },
                         tag,
                         worst,
                         MAX_CYCLES
                         ));
    end
  endtask

endclass : jice_test_perf_la_64b
