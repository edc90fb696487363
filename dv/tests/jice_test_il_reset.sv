// jice_test_il_reset: core reset and CTRL.INLINE_EN cleared with inline frames in flight
//                     ("Inline stream unit", "Errors and special frames").
// Function: two rounds of a core reset during inline traffic on three contexts (both
//           directions, every mode, ingress gaps, egress backpressure) and look-aside traffic
//           on every queue: every frame out before the reset matches the model; while rst_ni
//           is low the egress TVALID and the ingress TREADY are low; after it CTRL reads 0
//           (INLINE_EN clear), the statistics and the PN event FIFO are empty, the contexts
//           invalid, a frame offered is not taken (TREADY low) until INLINE_EN is set again,
//           after keys, queues and attributes are set up again; then frames and jobs run and
//           match the model. Then INLINE_EN cleared while long frames stream in: the frame
//           partly taken at the write is taken to its end, no frame starts later, STATUS.IDLE
//           is reached with frames still offered, and after INLINE_EN is set the offered
//           frames pass; all against the model. Ends with random look-aside jobs.
class jice_test_il_reset extends jice_test_il_base;

  bit          il_stop;
  int unsigned il_ctx  [$];

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  task la_traffic();
    while (!gen_stop) begin
      if (env.outstanding() < 32) void'(env.build_submit(env.gen.rand_spec()));
      else repeat (8) @(posedge env.ctl.clk);
    end
  endtask

  // A random frame on one of the inline contexts, PN from the model's state.
  function jice_il_frame rand_frame(int unsigned max_sec);
    int unsigned            c;
    ctx_state_t             a;
    dir_e                   d;
    logic        [PN_W-1:0] pn;
    c  = il_ctx[$urandom_range(il_ctx.size()-1, 0)];
    a  = env.il_seq.attr(c);
    d  = dir_e'($urandom_range(1, 0));
    pn = (d == DIR_ENC) ? env.il_seq.next_tx_pn(c) : a.rx_next_pn + PN_W'($urandom_range(2, 0));
    return env.il_seq.frame(
        c,
        d,
        ms_mode_e'($urandom_range(
            3, 0
        )),
        $urandom_range(
            40, 0
        ),
        rand_aad(),
        env.il_seq.gen.rand_sec_len(
            max_sec
        ),
        pn,
        ($urandom_range(
            9, 0
        ) == 0) ? jice_il_gen::FORGE_ICV : 0,
        "reset test"
    );
  endfunction

  task il_traffic();
    while (!il_stop) begin
      if (env.il_seq.outstanding() < 3) env.il_seq.submit(rand_frame(400));
      else repeat (4) @(posedge env.ctl.clk);
    end
  endtask

  // Keys, queues and the inline contexts' attributes after power-up or a reset.
  task setup();
    int unsigned vl[$];
    bringup((cfg.num_ctx < 8) ? cfg.num_ctx : 8);
    env.ctxs.valid_list(vl);
    il_ctx = '{vl[0], vl[1], vl[2]};
    foreach (il_ctx[i]) begin
      env.il_seq.set_attrs(il_ctx[i], {$urandom, $urandom}, 64'(i), '1, 64'd1, 32'd4, 1'b1);
    end
  endtask

  task reset_round(int unsigned r);
    logic            [31:0] v;
    jice_il_frame           f;
    longint unsigned        n_in;
    env.phase_name = $sformatf("il_reset: traffic %0d", r);
    gen_stop = 1'b0;
    il_stop = 1'b0;
    fork
      la_traffic();
      il_traffic();
    join_none
    repeat ($urandom_range(6000, 2500)) @(posedge env.ctl.clk);
    gen_stop = 1'b1;
    il_stop  = 1'b1;
    @(posedge env.ctl.clk);
    jice_tb_log::info($sformatf(
                      "core reset with %0d jobs and %0d inline frames outstanding; %s",
                      env.outstanding(),
                      env.il_sb.outstanding(),
                      env.il_sb.summary()
                      ));
    if (env.il_sb.outstanding() == 0) jice_tb_log::error("no inline frame in flight at the reset");
    env.phase_name = "il_reset: core reset";
    fork
      reset_watch();
    join_none
    env.core_reset($urandom_range(40, 5));
    watch_on = 1'b0;
    // After the reset: port off, counters and the event FIFO empty, contexts invalid.
    env.regs.rd_check(REG_CTRL, 32'h0, 32'h3, "CTRL after the core reset");
    env.il_sb.check_stats("after the core reset");
    env.il_sb.check_pn_events("after the core reset");
    foreach (il_ctx[i]) begin
      env.regs.ctx_status(il_ctx[i], v);
      if (v[CTXST_VALID_BIT]) begin
        jice_tb_log::error($sformatf("context %0d valid after the core reset", il_ctx[i]));
      end
    end
    // With INLINE_EN clear a frame is offered and not taken.
    n_in = env.axis_m.n_beats;
    f = env.il_seq.frame(0, DIR_ENC, MS_BYPASS, 0, 20, 60, 64'd1, 0, "offered with INLINE_EN 0");
    env.il_seq.submit(f);
    repeat (600) @(posedge env.ctl.clk);
    if (env.axis_m.n_beats != n_in || f.t_in_first != 0) begin
      jice_tb_log::error("a frame was taken in with CTRL.INLINE_EN clear after the core reset");
    end
    env.phase_name = $sformatf("il_reset: after reset %0d", r);
    setup();
    env.il_seq.enable(1'b1);
    for (int k = 0; k < 24; k++) env.il_seq.submit(rand_frame(300));
    run_random(20, 32);
    env.wait_all();
    phase_end($sformatf("after reset %0d", r), il_ctx);
  endtask

  // CTRL.INLINE_EN cleared while long frames stream in.
  task enable_round();
    jice_il_frame           fs        [$];
    longint unsigned        t_w0;
    longint unsigned        t_w1;
    logic            [31:0] v;
    int unsigned            n_partly;
    int unsigned            n_after;
    bit                     idle_seen;
    env.phase_name = "il_reset: INLINE_EN cleared";
    env.axis_m.valid_rate = 100;
    env.axis_s.ready_rate = 90;
    for (int k = 0; k < 14; k++) begin
      fs.push_back(rand_frame(1500));
      fs[k].gap = 0;
      env.il_seq.submit(fs[k]);
    end
    // Into the stream: at least two frames taken.
    while (fs[2].t_in_first == 0) @(posedge env.ctl.clk);
    repeat ($urandom_range(30, 0)) @(posedge env.ctl.clk);
    t_w0 = env.axis_m.vif.cycle;
    env.il_seq.enable(1'b0);
    t_w1 = env.axis_m.vif.cycle;
    // Frames in progress finish; nothing new is taken; the engine becomes idle.
    idle_seen = 1'b0;
    for (int k = 0; k < 100 && !idle_seen; k++) begin
      repeat (50) @(posedge env.ctl.clk);
      env.regs.rd(REG_STATUS, v);
      idle_seen = v[STATUS_IDLE_BIT];
    end
    repeat (500) @(posedge env.ctl.clk);
    n_partly = 0;
    n_after  = 0;
    foreach (fs[k]) begin
      if (fs[k].t_in_first != 0 && fs[k].t_in_first <= t_w1 && fs[k].t_in_last > t_w0) n_partly++;
      if (fs[k].t_in_first > t_w1 + 3) begin
        n_after++;
        jice_tb_log::error($sformatf(
                           "%s: first beat taken at %0d, INLINE_EN cleared by %0d",
                           fs[k].describe(),
                           fs[k].t_in_first,
                           t_w1
                           ));
      end
      if (fs[k].t_in_first != 0 && fs[k].t_in_first <= t_w1 && !fs[k].sent) begin
        jice_tb_log::error(
            $sformatf("%s: started before INLINE_EN was cleared, not finished", fs[k].describe()));
      end
    end
    if (!idle_seen) begin
      jice_tb_log::error($sformatf("STATUS %h: not idle with INLINE_EN clear and frames waiting", v
                         ));
    end
    if (env.il_seq.outstanding() == 0) begin
      jice_tb_log::error("every frame was taken in although INLINE_EN was cleared");
    end
    jice_tb_log::info($sformatf(
                      {
                        "INLINE_EN cleared in cycles %0d..%0d: %0d frames partly taken then, ",
                        "%0d of %0d waiting"
                      },
                      t_w0,
                      t_w1,
                      n_partly,
                      env.il_seq.outstanding(),
                      fs.size()
                      ));
    if (n_partly == 0) jice_tb_log::error("no frame was partly taken when INLINE_EN was cleared");
    env.il_seq.enable(1'b1);
    phase_end("INLINE_EN cleared and set again", il_ctx);
    env.axis_m.valid_rate = 90;
    env.axis_s.ready_rate = 80;
  endtask

  virtual task body();
    il_start(3);
    env.axis_s.ready_rate = 80;
    setup();
    for (int unsigned r = 0; r < 2; r++) reset_round(r);
    enable_round();
    run_random(40, 32);
    env.wait_all();
    il_expect(60);
  endtask

endclass : jice_test_il_reset
