// jice_test_key_latency: latency of key commands on an idle context while other contexts'
//                        jobs run.
// Function: two contexts on which no job is ever posted are installed and zeroized in turn,
//           N_CMDS commands in all (+N_CMDS=<n>, default 80), with the response ready held
//           high, each while other contexts' jobs are being taken: a batch of short jobs on a
//           pool of six other contexts is posted to an idle engine, and the command is given
//           0..40 cycles after the first descriptor beat arrives (a memory of 4 cycles' read
//           latency, no backpressure). Each command's latency, from the cycle its request is
//           accepted to the cycle its response is taken (a zeroize: to the end of its zero
//           write, jice_probe::zero_lat), is checked against the specification's figures for
//           an idle context ("Context store, key-load port and H-power unit", "Timing and
//           latencies": zero write of a zeroize at most ZEROIZE_MAX cycles after acceptance;
//           install at most INSTALL_MAX cycles, stated for the unrolled AES only), which hold
//           with other contexts' jobs running: the drain wait of an idle context ends after
//           its fixed settle and stable samples whatever other contexts do. AXI traffic must
//           have moved during most commands; every job is checked by the scoreboard.
class jice_test_key_latency extends jice_test_base;

  localparam int unsigned ZEROIZE_MAX = 10;
  localparam int unsigned INSTALL_MAX_Q2 = 95;  // GHASH_LANES = 2
  localparam int unsigned INSTALL_MAX_Q4 = 105;  // GHASH_LANES = 4

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // Posts n jobs on the pool once the engine has no job, then waits for the first R beat of
  // a descriptor read: the jobs are taken into the free slots as their descriptors arrive,
  // about one per descriptor's beats (at most 2,000 cycles).
  task post_and_wait_desc(int unsigned n);
    while (env.outstanding() > 0) @(posedge env.ctl.clk);
    // Short random jobs.
    for (int unsigned k = 0; k < n; k++) begin
      void'(env.build_submit(env.gen.short_spec(-1, 16, 16, "job on another context")));
    end
    for (int unsigned t = 0; t < 2000; t++) begin
      @(posedge env.ctl.clk);
      #0.1;
      if (env.axi.r_busy && env.axi.rd_cur != null) begin
        foreach (env.q[k]) begin
          if (env.axi.rd_cur.addr >= env.q[k].dr_base &&
              env.axi.rd_cur.addr < env.q[k].dr_base + 64'(64 << env.q[k].dr_log2))
            return;
        end
      end
    end
  endtask

  virtual task body();
    int unsigned             n_cmds;
    int unsigned             pool        [$];
    int unsigned             tgt         [2];
    bit                      tgt_valid   [2];
    int unsigned             c;
    kcmd_e                   cmd;
    key_size_e               ks;
    krsp_e                   st;
    logic            [255:0] key;
    longint unsigned         acc;
    longint unsigned         lat;
    int unsigned             bound;
    int unsigned             install_max;
    int unsigned             n_busy;
    longint unsigned         worst       [2];
    int unsigned             n_of        [2];
    string                   note;
    if (!$value$plusargs("N_CMDS=%d", n_cmds)) n_cmds = 80;
    install_max = (cfg.aes_unrolled != 0) ? ((cfg.lanes == 2) ? INSTALL_MAX_Q2 :
                                             (cfg.lanes == 4) ? INSTALL_MAX_Q4 : 0) : 0;
    env.irq_on();
    // Traffic contexts 0..5, targets the two highest indices.
    for (int unsigned k = 0; k < 6 && k < cfg.num_ctx - 2; k++) begin
      env.install(k, cfg.ks_ok(KS_128) ? KS_128 : KS_256, jice_ctx_table::rand_key());
      pool.push_back(k);
    end
    tgt[0]             = cfg.num_ctx - 1;
    tgt[1]             = cfg.num_ctx - 2;
    tgt_valid          = '{1'b0, 1'b0};
    env.gen.ctx_pool   = pool;
    env.gen.sg_pct     = 0;
    env.gen.ptr_iv_pct = 0;
    env.gen.iv96_pct   = 90;
    env.setup_queues();
    // A fast memory: descriptors arrive back to back, so takes follow each other closely.
    env.axi.set_backpressure(0);
    env.axi.rd_lat    = 4;
    env.axi.rd_jitter = 0;
    env.axi.b_lat     = 2;
    env.key.rsp_rate  = 100;
    n_busy            = 0;
    worst             = '{0, 0};
    n_of              = '{0, 0};
    for (int unsigned i = 0; i < n_cmds; i++) begin
      c   = tgt[i%2];
      cmd = tgt_valid[i%2] ? KCMD_ZEROIZE : KCMD_INSTALL;
      ks  = ((i / 2) % 2 == 0 && cfg.ks_ok(KS_128)) ? KS_128 : KS_256;
      // While other contexts' jobs are being taken: the command's drain wait, a few cycles
      // after its acceptance, sweeps over the takes.
      post_and_wait_desc(cfg.job_slots);
      repeat ($urandom_range(40, 0)) @(posedge env.ctl.clk);
      key = jice_ctx_table::rand_key();
      jice_probe::zero_lat.delete();
      env.key.run_cmd(cmd, c, ks, key, jice_ctx_table::allow_all(), st, acc);
      lat = env.key.last_activity - acc;
      // A zeroize is bounded up to the end of its zero write: the key-material steps after
      // it (scrub, AES flush, GHASH scrub) do not depend on the drain.
      if (cmd == KCMD_ZEROIZE) begin
        if (jice_probe::zero_lat.size() != 1) begin
          jice_tb_log::error(
              $sformatf(
              "zeroize of context %0d: %0d zero writes seen, not 1", c, jice_probe::zero_lat.size()
              ));
          lat = '1;
        end else begin
          lat = jice_probe::zero_lat[0];
        end
      end
      env.cov.sample_key(cmd, st);
      if (st != KRSP_DONE) continue;  // reported by the driver
      if (cmd == KCMD_INSTALL) env.ctxs.installed(c, ks, key, jice_ctx_table::allow_all());
      else env.ctxs.zeroized(c);
      tgt_valid[i%2] = (cmd == KCMD_INSTALL);
      if (env.axi.last_activity >= acc) n_busy++;
      bound = (cmd == KCMD_ZEROIZE) ? ZEROIZE_MAX : install_max;
      if (lat > worst[cmd==KCMD_ZEROIZE]) worst[cmd==KCMD_ZEROIZE] = lat;
      n_of[cmd==KCMD_ZEROIZE]++;
      jice_tb_log::debug(1, $sformatf("%s of context %0d: %0d cycles", cmd.name(), c, lat));
      if (bound != 0 && lat > longint'(bound)) begin
        jice_tb_log::error($sformatf(
                           "%s of idle context %0d took %0d cycles under traffic, at most %0d",
                           cmd.name(),
                           c,
                           lat,
                           bound
                           ));
      end
    end
    env.wait_all();
    if (n_busy * 4 < n_cmds * 3) begin
      jice_tb_log::error($sformatf(
                         "traffic moved during only %0d of %0d key commands", n_busy, n_cmds));
    end
    note = (install_max == 0) ? ": none stated for this AES" : "";
    jice_tb_log::info($sformatf(
                      {
                        "%0d installs (worst %0d cycles, bound %0d%s), %0d zeroizes (worst ",
                        "%0d cycles, bound %0d) of idle contexts; traffic during %0d"
                      },
                      n_of[0],
                      worst[0],
                      install_max,
                      note,
                      n_of[1],
                      worst[1],
                      ZEROIZE_MAX,
                      n_busy
                      ));
    expect_checked(32);
  endtask

endclass : jice_test_key_latency
