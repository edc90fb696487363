// jice_test_random: random look-aside jobs across all queues.
// Function: +JOBS=N jobs (default 300) from the job generator: every queue, contexts of every
//           configured key size, IV lengths 1..64 inline or by pointer, AAD and payload up to
//           +max_len bytes (default 1024) with a few up to 9 KiB, every tag length, both
//           directions, SG lists, GMAC-only and empty jobs; random ring sizes, WRR weights and
//           interrupt coalescing; checked against the reference model.
class jice_test_random extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned n;
    n = cfg.jobs_given ? cfg.jobs : 300;
    bringup((cfg.num_ctx < 24) ? cfg.num_ctx : 24);
    random_coalescing();
    env.gen.big_pct = 2;
    run_random(n);
    env.wait_all();
    expect_checked(n);
  endtask

endclass : jice_test_random
