// jice_test_rotation: random key rotation under traffic never mixes keys within a job.
// Function: random jobs on every queue over a pool of three contexts, two of which get new
//           keys of random sizes at random times while the jobs run. A job that raced an
//           install must match one candidate key (the one before or the one installed) in
//           its completion and in every output byte, never a mixture; the ordering rules of
//           the specification ("Memory and record formats", key-load port) are checked over
//           every racing job (jice_test_key_base), with every candidate that explains a
//           job's result considered. At least one job must have a result that only the key
//           it raced explains, or the test did not exercise the rotation.
class jice_test_rotation extends jice_test_key_base;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  virtual task body();
    int unsigned vl[$];
    int unsigned busy[2];
    int unsigned n_ev;
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.ctxs.valid_list(vl);
    busy[0] = vl[0];
    busy[1] = vl[1];
    env.gen.ctx_pool = {vl[0], vl[1], vl[0], vl[1], vl[2]};
    env.gen.max_aad = 256;
    env.gen.max_pld = 512;
    n_ev = 10;
    env.phase_name = "rotation under traffic";
    gen_stop = 1'b0;
    fork
      traffic();
    join_none
    for (int unsigned r = 0; r < n_ev; r++) begin
      repeat ($urandom_range(1200, 200)) @(posedge env.ctl.clk);
      key_event(KCMD_INSTALL, busy[r%2], cfg.rand_ks(), jice_ctx_table::rand_key());
    end
    repeat (500) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    env.wait_all();
    check_tracked();
    if (n_sure_new == 0) begin
      jice_tb_log::error("no job ran with the key installed while it was outstanding");
    end
    jice_tb_log::info($sformatf("%0d installs under traffic", n_ev));
  endtask

endclass : jice_test_rotation
