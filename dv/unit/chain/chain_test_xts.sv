// chain_test_xts: chain unit test chain_xts: random XTS chains.
// Jobs with random Key2, key size (XTS-AES-128, -256), i_0 and number of units (1 .. 70),
// a third of them ending in a stolen block (the generator's XC1 return after the last tweak
// pop), opened back to back so that both tweak buffers are held and a third job waits; the
// generator pops at random times, so buffers fill to XTW_DEPTH. Every tweak token and
// buffer word is checked (chain_xts_env).
class chain_test_xts extends chain_xts_test;

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    super.new(cfg, vif);
    open_gap_max = 6;
  endfunction

  task body();
    chain_xts_job j;
    for (int k = 0; k < int'(n_jobs); k++) begin
      j = rand_job();
      j.cts = ($urandom_range(2) == 0);
      todo.push_back(j);
    end
  endtask

  virtual function void hook(longint c);
    // The generator's pop rate changes every 2,000 cycles: slow pops fill the buffers,
    // fast ones keep the chain issuing.
    if (c % 2000 == 0) pop_pm = $urandom_range(950, 50);
  endfunction

  function void final_checks();
    chk(n_full > 0, "no chain reached XTW_DEPTH words");
    chk(n_wait_buf > 0, "no open waited for a tweak buffer");
    chk(n_cts > 0, "no XC1 return");
  endfunction

endclass : chain_test_xts
