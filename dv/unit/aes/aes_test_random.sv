// aes_test_random: AES unit test aes_random: random tokens, throughput and latency.
// 1. Per supported key size, back-to-back cipher tokens under a new random key each:
//    unrolled, one token taken and one leaving every cycle; iterative, in steady state any
//    four consecutive blocks taken and leaving within 4*Nr cycles (four blocks per 4*Nr
//    cycles). The measured figures are printed.
// 2. A random key and a random supported key size on every token, bypass tokens mixed in,
//    no gaps: unrolled, one token per cycle in and out.
// 3. Random tokens with random input gaps and bypass rates, phase by phase.
// 4. A burst of bypass tokens into the idle unit: each at the least latency, one per cycle.
// 5. Iterative: five blocks of one key size, then a bypass token and more tokens, offered
//    back to back: with the four round slots and stage 0 taken, in_ready_o stays low (also
//    for the bypass token) until the oldest block frees its slot, 4*Nr cycles later.
// Every token's block, companion field and latency are checked by the scoreboard.
class aes_test_random extends aes_test;

  function new(aes_cfg cfg, virtual tb_aes_if vif);
    super.new(cfg, vif);
  endfunction

  // Pushes n tokens (bypass at bypass_pm per mille, random supported key sizes, or only ks
  // when fixed) and returns them.
  function void make(int unsigned n, int unsigned bypass_pm, bit fixed, key_size_e ks,
                     ref aes_tok toks[$]);
    aes_tok t;
    toks = {};
    for (int unsigned k = 0; k < n; k++) begin
      if ($urandom_range(999) < bypass_pm) t = aes_tok::rand_bypass();
      else t = aes_tok::rand_cipher(fixed ? ks : cfg.rand_ks());
      drv.push(t);
      toks.push_back(t);
    end
  endfunction

  // Every token taken (or leaving) one cycle after the previous one.
  function void check_rate1(string what, aes_tok toks[$]);
    int unsigned gaps_in;
    int unsigned gaps_out;
    gaps_in  = 0;
    gaps_out = 0;
    for (int unsigned k = 1; k < toks.size(); k++) begin
      if (toks[k].acc_cycle != toks[k-1].acc_cycle + 1) gaps_in++;
      if (toks[k].out_cycle != toks[k-1].out_cycle + 1) gaps_out++;
    end
    tb_report::info($sformatf(
                    "%s: %0d tokens in %0d cycles, out in %0d cycles",
                    what,
                    toks.size(),
                    toks[$].acc_cycle - toks[0].acc_cycle + 1,
                    toks[$].out_cycle - toks[0].out_cycle + 1
                    ));
    tb_report::check(
        gaps_in == 0 && gaps_out == 0, $sformatf(
        "%s: %0d input and %0d output gaps, expected one token per cycle", what, gaps_in, gaps_out
        ));
  endfunction

  // Iterative steady state: any four consecutive blocks within 4*Nr cycles, in and out.
  function void check_rate_iter(string what, aes_tok toks[$], key_size_e ks);
    int unsigned nr;
    longint      worst_in;
    longint      worst_out;
    nr        = aes_rounds(ks);
    worst_in  = 0;
    worst_out = 0;
    for (int unsigned k = 8; k + 4 < toks.size(); k++) begin
      if (toks[k+4].acc_cycle - toks[k].acc_cycle > worst_in) begin
        worst_in = toks[k+4].acc_cycle - toks[k].acc_cycle;
      end
      if (toks[k+4].out_cycle - toks[k].out_cycle > worst_out) begin
        worst_out = toks[k+4].out_cycle - toks[k].out_cycle;
      end
    end
    tb_report::info($sformatf(
                    "%s: %0d blocks in %0d cycles; 4 blocks in <= %0d, out <= %0d (4*Nr %0d)",
                    what,
                    toks.size(),
                    toks[$].acc_cycle - toks[0].acc_cycle + 1,
                    worst_in,
                    worst_out,
                    4 * nr
                    ));
    tb_report::check(worst_in <= 4 * nr && worst_out <= 4 * nr, $sformatf(
                     "%s: four blocks in %0d cycles in, %0d out; the specification gives %0d",
                     what,
                     worst_in,
                     worst_out,
                     4 * nr
                     ));
  endfunction

  task body();
    aes_tok      toks [$];
    aes_tok      toks2[$];
    aes_tok      t;
    int unsigned n;
    // 1. Back-to-back blocks of one key size.
    for (int k = 0; k < 3; k++) begin
      key_size_e ks;
      ks = key_size_e'(k);
      if (!cfg.supports(ks)) continue;
      drv.gap_pm = 0;
      make(cfg.unrolled ? 1000 : 64, 0, 1'b1, ks, toks);
      drain(100000);
      if (cfg.unrolled) check_rate1({"back to back, ", aes_cfg::ks_name(ks)}, toks);
      else check_rate_iter({"back to back, ", aes_cfg::ks_name(ks)}, toks, ks);
    end
    // 2. Mixed key sizes and bypass tokens on every cycle.
    make(cfg.tokens, 250, 1'b0, KS_128, toks);
    drain(1000000);
    if (cfg.unrolled) begin
      check_rate1("mixed key sizes and bypass tokens", toks);
    end else begin
      tb_report::info($sformatf(
                      "mixed key sizes and bypass tokens: %0d tokens in %0d cycles",
                      toks.size(),
                      toks[$].acc_cycle - toks[0].acc_cycle + 1
                      ));
    end
    // 3. Random gaps and bypass rates.
    for (int unsigned p = 0; p < 4; p++) begin
      drv.gap_pm = $urandom_range(600);
      make(cfg.tokens / 4, $urandom_range(500), 1'b0, KS_128, toks);
      while (drv.busy()) cycle();
    end
    drain(1000000);
    // 4. Bypass burst into the idle unit.
    drv.gap_pm = 0;
    make(200, 1000, 1'b0, KS_128, toks);
    drain(10000);
    n = 0;
    foreach (toks[k]) begin
      if (toks[k].out_cycle - toks[k].acc_cycle != longint'(cfg.lat_min(1'b0, KS_128))) n++;
    end
    tb_report::check(
        n == 0, $sformatf(
        "bypass burst: %0d tokens not at the least latency %0d", n, cfg.lat_min(1'b0, KS_128)));
    check_rate1("bypass burst", toks);
    // 5. Iterative: four round slots and stage 0 taken; the unit takes nothing more, not
    //    even a bypass token, until the oldest block frees its slot after 4*Nr cycles.
    if (!cfg.unrolled) begin
      for (int k = 2; k >= 0; k--) begin
        key_size_e ks;
        ks = key_size_e'(k);
        if (!cfg.supports(ks)) continue;
        n = drv.n_not_ready;
        make(5, 0, 1'b1, ks, toks);
        t = aes_tok::rand_bypass();
        drv.push(t);
        make(20, 500, 1'b0, KS_128, toks2);
        drain(10000);
        tb_report::info($sformatf(
                        "five %s blocks, then a bypass token: taken %0d cycles after the first",
                        aes_cfg::ks_name(
                            ks
                        ),
                        t.acc_cycle - toks[0].acc_cycle
                        ));
        tb_report::check(t.acc_cycle - toks[0].acc_cycle >= 4 * aes_rounds(ks), $sformatf(
                         "bypass token behind a waiting block taken %0d after 5 %s blocks, < %0d",
                         t.acc_cycle - toks[0].acc_cycle,
                         aes_cfg::ks_name(
                             ks
                         ),
                         4 * aes_rounds(
                             ks
                         )
                         ));
        tb_report::check(drv.n_not_ready > n, "five blocks: in_ready_o never low");
      end
    end
  endtask

endclass : aes_test_random
