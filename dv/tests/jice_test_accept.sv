// jice_test_accept: the acceptance run of the requirement: 10,000 random look-aside jobs
//                   (+JOBS=N to change) across all queues, key sizes, IV lengths 1..64, AAD
//                   and payload 0..9 KiB and every tag length, matched against the reference
//                   model. Longer than the CI budget: run by the acceptance suite.
class jice_test_accept extends jice_test_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned n;
    n = cfg.jobs_given ? cfg.jobs : 10_000;
    bringup((cfg.num_ctx < 64) ? cfg.num_ctx : 64);
    random_coalescing();
    env.gen.max_aad = 9216;
    env.gen.max_pld = 9216;
    env.gen.big_pct = 5;
    run_random(n, 96);
    env.wait_all(20_000_000);
  endtask

endclass : jice_test_accept
