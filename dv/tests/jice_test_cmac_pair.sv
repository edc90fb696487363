// jice_test_cmac_pair: directed AES-CMAC cases that random traffic reaches only by chance
//                      ("AES-CMAC in the chain unit"; "Memory and record formats", "CMAC
//                      descriptor (ALG 1)").
// Function: the performance tests' memory (exact timing, no jitter); one CMAC context per
//           key size of the configuration. 1. Pairs: per round, one queue gets four
//           one-block (16-byte) generate jobs of one context with one doorbell, so that
//           their descriptors come in one burst and their chains open, read and finish
//           close together (each ends at its MAC token: its result comes from the tag
//           unit); every queue, every key size in turn. 2. MACs across a 4 KB page: generate jobs whose MAC
//           destination starts 1, 6 or 11 bytes before a 4 KB boundary, for every MAC
//           length 4 .. 16 longer than that, so the MAC write is split at the page. Each is
//           checked against the model by the scoreboard (completion record and the MAC
//           bytes at DSTPTR, nothing written outside them). Fails when the configuration
//           builds no CMAC, or when fewer CMAC jobs were checked than submitted.
class jice_test_cmac_pair extends jice_test_cmac_base;

  localparam int unsigned PAIR_JOBS = 4;
  localparam int unsigned PAGE_BYTES = 4096;

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Four one-block generates on queue q and context c, rung with one doorbell.
  task pair_round(int unsigned q, int unsigned c, int unsigned r);
    jice_job_spec s;
    env.q[q].hold_submit = 1'b1;
    for (int unsigned k = 0; k < PAIR_JOBS; k++) begin
      s = env.gen.cmac_spec(q, c, DIR_ENC, 16, 16);
      void'(submit_cmac(s, ST_OK, $sformatf("cmac pair round %0d job %0d", r, k)));
    end
    env.q[q].hold_submit = 1'b0;
    wait_mine();
  endtask

  virtual task body();
    int unsigned  ctx[$];
    int unsigned  c;
    int unsigned  r;
    jice_job_spec s;
    if (!require_cmac()) return;
    perf_memory();
    bringup(2);
    for (int k = 0; k < 3; k++) begin
      if (!cfg.ks_ok(key_size_e'(k))) continue;
      new_cmac(key_size_e'(k), c);
      ctx.push_back(c);
    end
    foreach (env.q[k]) env.q[k].batch_all = 1'b1;
    env.regs.engine_enable(1'b1);
    // 1. Pairs.
    env.phase_name = "cmac pair: one-block generates rung together";
    r = 0;
    foreach (env.q[qi]) begin
      foreach (ctx[i]) begin
        pair_round(qi, ctx[i], r);
        r++;
      end
    end
    // 2. MACs across a 4 KB page.
    env.phase_name = "cmac pair: MAC writes across a 4 KB page";
    for (int unsigned tl = 4; tl <= 16; tl++) begin
      for (int unsigned lead = 1; lead < tl; lead += 5) begin
        s = env.gen.cmac_spec(r % cfg.num_queues, ctx[r%ctx.size()], DIR_ENC, $urandom_range(64, 0),
                              tl);
        s.mac_page_ofs = PAGE_BYTES - lead;
        void'(submit_cmac(
            s, ST_OK, $sformatf("cmac MAC %0d bytes, %0d before the page end", tl, lead)
        ));
        r++;
      end
    end
    wait_mine();
    env.wait_all(200_000);
    check_perf_memory("cmac_pair");
    expect_cmac_checked(n_cmac);
    jice_tb_log::info($sformatf("cmac_pair: %0d CMAC jobs submitted and checked", n_cmac));
  endtask

endclass : jice_test_cmac_pair
