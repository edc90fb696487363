// chain_test_xts_carry: chain unit test chain_xts_carry: tweak values whose increment
// carries. i_0 is chosen so that the jobs' units cross a carry out of word 0, out of words
// 0 and 1, out of words 0, 1 and 2, and 2^128 - 1 wrapping to 0 (the increment's four
// 32-bit steps, "Tweak value increment"); the rest random. Every tweak token must carry
// i_0 + u modulo 2^128 and every word E(Key2, i_0 + u).
class chain_test_xts_carry extends chain_xts_test;

  int unsigned n_carry[4];

  function new(chain_cfg cfg, virtual tb_chain_if vif);
    super.new(cfg, vif);
    open_gap_max = 10;
  endfunction

  task body();
    chain_xts_job j;
    logic [127:0] r;
    for (int k = 0; k < int'(n_jobs); k++) begin
      j = rand_job();
      for (int w = 0; w < 4; w++) r[32*w+:32] = $urandom();
      j.nunits = $urandom_range(7, 2);
      case (k % 6)
        0: j.i0 = {r[127:32], 32'hffff_ffff - 32'($urandom_range(j.nunits - 2))};
        1: j.i0 = {r[127:64], 64'hffff_ffff_ffff_ffff - 64'($urandom_range(j.nunits - 2))};
        2:
        j.i0 = {r[127:96], 96'hffff_ffff_ffff_ffff_ffff_ffff - 96'($urandom_range(j.nunits - 2))};
        3: j.i0 = '1 - 128'($urandom_range(j.nunits - 2));
        4: j.i0 = '1;
        default: j.i0 = r;
      endcase
      for (int u = 0; u + 1 < int'(j.nunits); u++) n_carry[j.carries(u)]++;
      j.cts = (k % 4 == 1);
      todo.push_back(j);
    end
  endtask

  function void final_checks();
    tb_report::info($sformatf(
                    "increments: %0d without a carry, %0d into word 1, %0d into 2, %0d into 3",
                    n_carry[0],
                    n_carry[1],
                    n_carry[2],
                    n_carry[3]
                    ));
    chk(n_carry[1] > 0 && n_carry[2] > 0 && n_carry[3] > 0, "a carry case not reached");
  endfunction

endclass : chain_test_xts_carry
