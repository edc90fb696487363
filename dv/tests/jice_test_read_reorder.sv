// jice_test_read_reorder: read bursts answered out of order with random latencies while the
//                         output side holds the formatter back ("Read DMA": IDs, reorder
//                         storage, per-consumer order).
// Function: +JOBS=N (default 400) small jobs on every queue (AAD 0..48 and payload 0..160
//           bytes, any IV length, both directions), most fields as SG lists of 1..4 entries
//           with zero-length entries among them, so that every job issues several short
//           bursts. The memory answers each read burst after 20..20+RD_SPREAD cycles, drawn
//           per burst (RD_SPREAD 300 by default, +rd_jitter), so bursts return far out of
//           AR order; R beats of different bursts interleave on most beats (+reorder) and
//           RVALID has gaps. The write side is throttled and, in random spells of 300..3000
//           cycles, stopped (WREADY low), so the output buffers fill and the formatter stops
//           taking field items while reads keep arriving: read IDs are reused and reorder
//           storage fills and wraps while the formatter lags. Every job must match the
//           model; the read bursts outstanding at the memory never exceed
//           RD_MAX_OUTSTANDING; the test fails unless the write side was stopped with reads
//           outstanding at least once and every job was checked.
class jice_test_read_reorder extends jice_test_base;

  bit          throttle_stop;
  int unsigned n_held;  // write stops that began with reads outstanding

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  function jice_job_spec small_spec();
    jice_job_spec s;
    bytes_t       pt;
    s = env.gen.rand_spec();
    s.aad = jice_job_gen::rand_bytes($urandom_range(48, 0));
    pt = jice_job_gen::rand_bytes($urandom_range(160, 0));
    s.aad_sg_n = ($urandom_range(99, 0) < 70) ? $urandom_range(4, 1) : 0;
    s.src_sg_n = ($urandom_range(99, 0) < 70) ? $urandom_range(4, 1) : 0;
    s.dst_sg_n = ($urandom_range(99, 0) < 50) ? $urandom_range(4, 1) : 0;
    if (s.dir == DIR_DEC) env.gen.make_dec(s, pt);
    else begin
      s.pld  = pt;
      s.etag = {};
    end
    s.label = "small, SG, reordered reads";
    return s;
  endfunction

  // The write side: throttled, with spells in which W is not accepted at all.
  task throttle();
    while (!throttle_stop) begin
      env.axi.w_rate = $urandom_range(40, 10);
      repeat ($urandom_range(2000, 300)) @(posedge env.ctl.clk);
      if (throttle_stop) break;
      if (env.axi.rd_q.size() > 0) n_held++;
      env.axi.w_rate = 0;
      repeat ($urandom_range(3000, 300)) @(posedge env.ctl.clk);
    end
    env.axi.w_rate = 100;
  endtask

  virtual task body();
    int unsigned n;
    n = cfg.jobs_given ? cfg.jobs : 400;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    // Reads: per-burst latency 20..20+spread, beats interleaved, RVALID gaps.
    env.axi.rd_lat             = 20;
    env.axi.rd_jitter          = (cfg.rd_jitter > 8) ? cfg.rd_jitter : 300;
    env.axi.reorder            = (cfg.reorder > 30) ? cfg.reorder : 80;
    env.axi.r_rate             = 85;
    env.axi.ar_rate            = 90;
    // Writes: AW and B slowed as well.
    env.axi.aw_rate            = 50;
    env.axi.b_rate             = 60;
    env.axi.b_lat              = 60;
    env.axi.max_rd_outstanding = 0;
    jice_tb_log::info($sformatf(
                      "memory: read latency %0d..%0d cycles per burst, %0d%% beat switches",
                      env.axi.rd_lat,
                      env.axi.rd_lat + env.axi.rd_jitter,
                      env.axi.reorder
                      ));
    n_held = 0;
    throttle_stop = 1'b0;
    fork
      throttle();
    join_none
    for (int unsigned k = 0; k < n; k++) begin
      while (env.outstanding() >= 64) repeat (16) @(posedge env.ctl.clk);
      void'(env.build_submit(small_spec()));
    end
    env.wait_all(3_000_000);
    throttle_stop = 1'b1;
    repeat (10) @(posedge env.ctl.clk);
    env.axi.set_backpressure(cfg.bp);
    expect_checked(n);
    jice_tb_log::info($sformatf(
                      {
                        "%0d jobs, %0d AR bursts, at most %0d outstanding (limit %0d), %0d write ",
                        "stops with reads outstanding"
                      },
                      n,
                      env.axi.n_ar,
                      env.axi.max_rd_outstanding,
                      cfg.rd_max_out,
                      n_held
                      ));
    if (env.axi.max_rd_outstanding > cfg.rd_max_out) begin
      jice_tb_log::error($sformatf(
                         "%0d read bursts outstanding, over RD_MAX_OUTSTANDING %0d",
                         env.axi.max_rd_outstanding,
                         cfg.rd_max_out
                         ));
    end
    if (n_held == 0) jice_tb_log::error("the write side never stopped with reads outstanding");
  endtask

endclass : jice_test_read_reorder
