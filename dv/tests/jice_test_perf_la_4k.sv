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
    int unsigned  n;
    jice_job_spec s;
    jice_job      j;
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
    perf_queue0(1'b1);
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
    end
    perf_stream("perf_la_4k", n, PLD_BYTES / cfg.axi_bytes, MIN_RATE);
  endtask

endclass : jice_test_perf_la_4k
