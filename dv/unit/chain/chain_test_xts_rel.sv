// chain_test_xts_rel: chain unit test chain_xts_rel: XTS chains released mid-job.
// Half of the jobs are released early (an abort or a read error of the job in XT0 or
// XDATA): after a random number of pops and a random delay of 0 .. 90 cycles, so the
// release finds tweak tokens in flight, words in the buffer and candidates offered. Returns
// after the release must be dropped, the buffer must show nothing and be zeroed, the chain
// and the buffer must be free again within the bench bound once the last return is in, and
// the next job on the same chain and buffer (opened at once) must see only its own words.
class chain_test_xts_rel extends chain_xts_test;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    super.new(cfg, vif);
    open_gap_max = 3;
  endfunction

  task body();
    chain_xts_job j;
    for (int k = 0; k < int'(n_jobs); k++) begin
      j = rand_job();
      if (k % 2 == 0) begin
        if (j.nunits < 6) j.nunits = $urandom_range(40, 6);
        plan_release(j, $urandom_range(j.nunits - 1), $urandom_range(90));
      end else begin
        j.cts = ($urandom_range(3) == 0);
      end
      todo.push_back(j);
    end
  endtask

  function void final_checks();
    chk(n_rel_early > 0, "no early release");
    chk(n_dropped_ret > 0, "no return came after a release");
  endfunction

endclass : chain_test_xts_rel
