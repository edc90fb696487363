// chain_test_xts_cts: chain unit test chain_xts_cts: the stealing return.
// Every job ends in a stolen block: after the generator popped the last unit's tweak it
// issues the XC1 token itself (a look-aside token with comp.ret, comp.chain = the job's
// chain and comp.data = T1, forward or inverse cipher under a Key1), a block the chain did
// not issue. Its return (AES output XOR T1) must come into the job's buffer after the
// tweaks, at the head by two cycles after the return; the chain must not count it as one
// of its tokens (the chain frees at the release, with no token outstanding).
class chain_test_xts_cts extends chain_xts_test;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    super.new(cfg, vif);
    open_gap_max = 8;
  endfunction

  task body();
    chain_xts_job j;
    for (int k = 0; k < int'(n_jobs); k++) begin
      j = rand_job();
      j.nunits = $urandom_range(6, 1);
      j.cts    = 1'b1;
      todo.push_back(j);
    end
  endtask

  function void final_checks();
    chk(n_cts == n_jobs, $sformatf("%0d XC1 returns for %0d jobs", n_cts, n_jobs));
  endfunction

endclass : chain_test_xts_cts
