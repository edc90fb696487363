// jice_test_backpressure: random jobs under heavy random backpressure on every AXI channel.
// Function: AR, AW and W ready and R and B valid high in only 25..50 percent of the cycles
//           (each channel its own rate), R beats of different bursts interleaved on most
//           beats, read latency jitter up to 40 cycles, write responses delayed up to 60
//           cycles; +JOBS=N random jobs (default 150) on every queue, checked against the
//           reference model.
class jice_test_backpressure extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned n;
    n                 = cfg.jobs_given ? cfg.jobs : 150;
    env.axi.ar_rate   = $urandom_range(50, 25);
    env.axi.r_rate    = $urandom_range(50, 25);
    env.axi.aw_rate   = $urandom_range(50, 25);
    env.axi.w_rate    = $urandom_range(50, 25);
    env.axi.b_rate    = $urandom_range(50, 25);
    env.axi.reorder   = 80;
    env.axi.rd_jitter = 40;
    env.axi.b_lat     = 60;
    env.key.rsp_rate  = 30;
    jice_tb_log::info($sformatf(
                      "backpressure: AR %0d%% R %0d%% AW %0d%% W %0d%% B %0d%%",
                      env.axi.ar_rate,
                      env.axi.r_rate,
                      env.axi.aw_rate,
                      env.axi.w_rate,
                      env.axi.b_rate
                      ));
    bringup((cfg.num_ctx < 12) ? cfg.num_ctx : 12);
    random_coalescing();
    run_random(n, 48);
    env.wait_all(4_000_000);
    expect_checked(n);
  endtask

endclass : jice_test_backpressure
