// gh_test_ivh_side: GHASH unit test ghash_ivh_side: IV hashes and side-port products.
// 1. Unit otherwise idle: IV hashes of every IV length from 1 to 64 bytes but 12, then
//    single side-port requests, then a continuous stream of side-port requests.
// 2. Full data load on both channels (a token every cycle, jobs of whole groups so lane 0 is
//    taken as often as the schedule allows), look-aside jobs with IVs that are not 96 bits
//    (J0 checked against jice_ghash_ref::j0, the job's data after its J0), and the side
//    port offered a request in every cycle: every product checked, and every wait bounded
//    (no user of the spare lane starved).
// 3. The same with random job sizes and random gaps on the IV-hash port.
class gh_test_ivh_side extends gh_test;

  function new(gh_cfg cfg, virtual tb_ghash_if vif);
    super.new(cfg, vif);
  endfunction

  function void add_iv(gh_job j);
    int unsigned n;
    do n = $urandom_range(64, 1); while (n == 12);
    j.iv = gh_job::rand_bytes(n);
  endfunction

  task body();
    gh_job       j;
    int unsigned nb;
    int unsigned na;
    int unsigned side0;
    // 1. Idle unit.
    str.mix        = gh_stream::MIX_LA;
    str.prep_depth = 1;
    for (int unsigned len = 1; len <= 64; len++) begin
      if (len == 12) continue;
      j = new_job(CH_LA, $urandom_range(40), $urandom_range(40));
      j.iv = gh_job::rand_bytes(len);
      str.push(j);
    end
    run_until_idle();
    drain(20000);
    tb_report::check(ivh.n_done == 63, $sformatf("%0d of 63 IV hashes done", ivh.n_done));
    mul.rate_pm = 1000;
    for (int unsigned k = 0; k < 20; k++) begin
      mul.n_left = 1;
      drain(1000);
    end
    tb_report::info($sformatf("side port alone: latency %0d .. %0d", mul.lat_lo, mul.lat_hi));
    mul.n_left = 200;
    drain(20000);
    // 2. Full load: whole groups on both channels, IVs, side port every cycle.
    side0          = mul.n_rsp;
    str.mix        = gh_stream::MIX_ALT;
    str.prep_depth = 2;
    mul.n_left     = 100000;
    for (int unsigned k = 0; k < cfg.jobs; k++) begin
      nb = cfg.lanes * $urandom_range(6, 1) - 1;  // data blocks; with LEN whole groups
      na = $urandom_range(nb);
      j  = new_job(chan_e'(k % 2), 16 * na, 16 * (nb - na));
      if (j.chan == CH_LA && $urandom_range(1) == 1) add_iv(j);
      str.push(j);
    end
    run_until_idle();
    mul.n_left = 0;
    drain(20000);
    tb_report::check(mul.n_rsp - side0 > cfg.jobs, $sformatf(
                     "only %0d side-port products under full load", mul.n_rsp - side0));
    tb_report::info(
        $sformatf("full load: %0d side-port products, IV hashes %0d", mul.n_rsp - side0, ivh.n_done
        ));
    // 3. Random sizes, gaps on the IV-hash port, side port at 70 %.
    str.mix     = gh_stream::MIX_RANDOM;
    ivh.gap_pm  = 300;
    mul.rate_pm = 700;
    mul.n_left  = 100000;
    for (int unsigned k = 0; k < cfg.jobs; k++) begin
      j = rand_job(chan_e'($urandom_range(1)), 100, 50, 50, 0);
      if (j.chan == CH_LA && $urandom_range(2) != 0) add_iv(j);
      str.push(j);
    end
    run_until_idle();
    mul.n_left = 0;
  endtask

endclass : gh_test_ivh_side
