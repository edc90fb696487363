// jice_test_il_state: MACsec state of the inline port ("Inline stream unit", "MACsec state:
//                     logs, forwarding and order", and the PN rules of the 64-bit PN fields).
// Function: frames of a context sent back to back at one beat per cycle, egress always ready
//           (burst()), so that later frames are read and checked while the PN writes of
//           earlier ones are in the read pipeline, the logs or the per-frame copies; each
//           frame's egress and status against jice_macsec_ref run in arrival order (env.il_sb),
//           and after each phase STATUS.IDLE, the statistics, the PN event FIFO and the
//           context's attributes (64-bit PNs) read back against the model; every attribute
//           write is made with the frames received back and STATUS.IDLE set (the inline
//           unit's idle: no PN write pending):
//           - transmit: PN above, equal to and below the last transmitted PN in one run, then
//             a long run of one context (coalesced writes);
//           - PN 0 and PNs above 2^32-1 in both directions (PN_INVALID), bypass frames with
//             such PNs (no check); transmit PN 2^32-1, then equal and larger PNs;
//           - threshold reached (PN equal to it) and crossed by a jump; PN_EVT read back,
//             IRQ_STATUS[16] and irq_o with only that source enabled, cleared after the FIFO
//             is read; a 64-bit threshold above every 32-bit PN; threshold 0;
//           - replay window edges (next PN - window accepted, one below REPLAY), duplicate
//             and out-of-order PNs inside the window, forged frames in the run (AUTH_FAIL, no
//             update), a forged frame below the window (REPLAY ranks above AUTH_FAIL); window
//             0 (strict order); replay protection off;
//           - receive PN 2^32-1: next PN 2^32 (RX_PN 0, RX_PN_HI 1), later PNs REPLAY unless
//             the window reaches them or protection is off;
//           - transmit pairs of one-beat frames with the same PN, back to back (the second
//             PN_INVALID through the read pipeline's snoop of the first one's push);
//           - receive pairs with the same PN, window 0, the gap between them swept over the
//             first frame's latency (the second REPLAY whether its read comes before, in or
//             after the first one's verdict: the per-frame copy, the read pipeline's snoop of
//             the RX push, the RX log);
//           - six contexts in turn (more than a PN log holds): transmit, receive and mixed,
//             then frames of one or two beats (transmit frames shorter than the header,
//             genuine 16-byte receive frames with no egress byte) at the highest rate;
//           - a random mix on three contexts with ingress gaps and egress backpressure.
class jice_test_il_state extends jice_test_il_base;

  int unsigned c0;
  status_e     no_sts[$];  // a run with no status intended per frame
  int unsigned no_pos[$];  // a run with no forged frame

  function new(string n, jice_env e);
    super.new(n, e);
  endfunction

  // This test's secure-data lengths: 0..32 bytes, a quarter 33..120.
  static function int unsigned sec_len();
    return ($urandom_range(3, 0) == 0) ? $urandom_range(120, 33) : $urandom_range(32, 0);
  endfunction

  function jice_il_frame tx_one(int unsigned c, logic [PN_W-1:0] pn, string name);
    return tx(c, pn, sec_len(), pick_mode(), $urandom_range(40, 0), rand_aad(), name);
  endfunction

  function jice_il_frame rx_one(int unsigned c, logic [PN_W-1:0] pn, int unsigned forge,
                                string name);
    return rx(c, pn, sec_len(), pick_mode(), $urandom_range(40, 0), rand_aad(), forge, name);
  endfunction

  // A run of frames of one context with the PNs given and the statuses the test is written
  // for, back to back.
  task tx_run(int unsigned c, logic [PN_W-1:0] pns[$], status_e sts[$], string name);
    jice_il_frame fs[$];
    foreach (pns[i]) begin
      fs.push_back(tx_one(c, pns[i], name));
      if (i < sts.size()) intend(fs[i], sts[i]);
    end
    burst(fs);
  endtask

  // forged: positions of the run whose ICV is forged.
  task rx_run(int unsigned c, logic [PN_W-1:0] pns[$], int unsigned forged[$], status_e sts[$],
              string name);
    jice_il_frame fs [$];
    int unsigned  fg;
    foreach (pns[i]) begin
      fg = jice_il_gen::FORGE_NONE;
      foreach (forged[k]) if (forged[k] == i) fg = jice_il_gen::FORGE_ICV;
      fs.push_back(rx_one(c, pns[i], fg, name));
      if (i < sts.size()) intend(fs[i], sts[i]);
    end
    burst(fs);
  endtask

  // One attribute group of c (CTX_WMASK bits m) from a state word.
  task set_some(int unsigned c, logic [5:0] m, logic [PN_W-1:0] tx_pn, logic [PN_W-1:0] thr,
                logic [PN_W-1:0] rx_next, logic [WINDOW_W-1:0] win, bit rep);
    ctx_state_t st;
    st            = '0;
    st.tx_pn      = tx_pn;
    st.pn_thresh  = thr;
    st.rx_next_pn = rx_next;
    st.replay_win = win;
    st.replay_en  = rep;
    env.il_seq.write_attrs(c, st, m);
  endtask

  task phase_tx_order();
    logic    [PN_W-1:0] pns[$];
    status_e            sts[$];
    env.phase_name = "il_state: transmit PN order";
    env.il_seq.set_attrs(c0, 64'h1215_3524_C089_5E81, 64'd100, '1, 64'd1, 32'd0, 1'b1);
    pns = '{64'd101, 64'd102, 64'd102, 64'd101, 64'd103, 64'd110, 64'd110, 64'd109, 64'd111};
    sts = '{
        ST_OK,
        ST_OK,
        ST_PN_INVALID,
        ST_PN_INVALID,
        ST_OK,
        ST_OK,
        ST_PN_INVALID,
        ST_PN_INVALID,
        ST_OK
    };
    for (int k = 0; k < 12; k++) begin
      pns.push_back(64'd112 + 64'(k));
      sts.push_back(ST_OK);
    end
    tx_run(c0, pns, sts, "transmit order");
    phase_end("transmit PN order", '{c0});
  endtask

  task phase_pn_range();
    logic [PN_W-1:0] bad[$];
    jice_il_frame    fs [$];
    jice_il_frame    f;
    env.phase_name = "il_state: PN range";
    bad = '{64'd0, 64'h1_0000_0000, 64'h0000_0100_0000_0007, '1, 64'h8000_0000_0000_0001};
    env.il_seq.set_attrs(c0, 64'hA5A5_0102_0304_0506, 64'd5, '1, 64'd3, 32'd8, 1'b1);
    foreach (bad[i]) begin
      fs.push_back(tx_one(c0, bad[i], "transmit PN out of range"));
      intend(fs[fs.size()-1], ST_PN_INVALID);
      fs.push_back(rx_one(c0, bad[i], jice_il_gen::FORGE_NONE, "receive PN out of range"));
      intend(fs[fs.size()-1], ST_PN_INVALID);
      f = env.il_seq.frame(
          c0,
          dir_e'($urandom_range(
              1, 0
          )),
          MS_BYPASS,
          0,
          20,
          sec_len(),
          bad[i],
          jice_il_gen::FORGE_NONE,
          "bypass, PN out of range"
      );
      intend(f, ST_OK);
      fs.push_back(f);
    end
    fs.push_back(tx(c0, 64'd6, 10, MS_CONF, 0, 28, "transmit after the range errors"));
    intend(fs[fs.size()-1], ST_OK);
    fs.push_back(
        rx(c0, 64'd3, 10, MS_CONF, 0, 28, jice_il_gen::FORGE_NONE, "receive after the range errors"
        ));
    intend(fs[fs.size()-1], ST_OK);
    burst(fs);
    phase_end("PN range", '{c0});
    env.phase_name = "il_state: transmit PN 2^32-1";
    tx_run(c0, '{64'hFFFF_FFFE, 64'hFFFF_FFFF, 64'hFFFF_FFFF, 64'h1_0000_0000, 64'd7},
           '{ST_OK, ST_OK, ST_PN_INVALID, ST_PN_INVALID, ST_PN_INVALID}, "transmit PN 2^32-1");
    phase_end("transmit PN 2^32-1", '{c0});
  endtask

  // Before an attribute write of the PN fields: every frame received back and STATUS.IDLE,
  // which includes the inline unit's idle (no frame recorded, no context read pending, both
  // PN logs empty, no PN update in progress: "Inline stream unit", "MACsec state: logs,
  // forwarding and order"), so that no PN write of an earlier frame lands after the
  // attribute write ("Errors and special frames": software changes CTX_TX_PN only with none
  // of the context's frames in flight).
  task quiesce(string what);
    env.il_seq.wait_done();
    wait_idle(what);
  endtask

  task phase_threshold();
    env.phase_name = "il_state: PN threshold";
    // Reached: PNs up to and past the threshold, back to back (the previous PN of each check
    // is the forwarded one).
    set_some(c0, M_TX, 64'd1000, 64'd1010, '0, '0, 1'b0);
    tx_run(c0, '{64'd1008, 64'd1009, 64'd1010, 64'd1011, 64'd1012}, no_sts, "threshold reached");
    quiesce("threshold reached");
    // Crossed by a jump.
    set_some(c0, M_TX, 64'd2000, 64'd2005, '0, '0, 1'b0);
    tx_run(c0, '{64'd2001, 64'd2010, 64'd2009, 64'd2011}, no_sts, "threshold crossed by a jump");
    env.il_seq.wait_done();
    if (env.il_sb.evt_exp.size() != 2) begin
      jice_tb_log::error(
          $sformatf(
          "the model gives %0d threshold crossings where the test has 2", env.il_sb.evt_exp.size()
          ));
    end
    if (env.il_sb.stat_exp[6] != 5) begin
      jice_tb_log::error(
          $sformatf("the model counts %0d exhausted PNs where the test has 5", env.il_sb.stat_exp[6]
          ));
    end
    // The events raise IRQ_STATUS[16]; irq_o with only that source enabled; low again once
    // the FIFO is read empty and the bit written 1.
    wait_idle("threshold");
    env.regs.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_PN_BIT);
    repeat (10) @(posedge env.ctl.clk);
    if (env.ctl.irq !== 1'b1) begin
      jice_tb_log::error(
          $sformatf("irq_o %b with PN events in the FIFO and IRQ_ENABLE[16] set", env.ctl.irq));
    end
    phase_end("threshold", '{c0});
    repeat (10) @(posedge env.ctl.clk);
    if (env.ctl.irq !== 1'b0) begin
      jice_tb_log::error($sformatf("irq_o %b after the PN event FIFO was read empty", env.ctl.irq));
    end
    env.regs.wr(REG_IRQ_ENABLE, 32'h0);
    // A 64-bit threshold above every 32-bit PN: never reached. Threshold 0: every PN at or
    // above it, never crossed (the last PN is never below 0).
    set_some(c0, M_TX, 64'd3000, 64'h1_0000_0000, '0, '0, 1'b0);
    tx_run(c0, '{64'd3001, 64'hFFFF_FFF0}, '{ST_OK, ST_OK}, "threshold above 2^32-1");
    quiesce("threshold above 2^32-1");
    set_some(c0, M_TX, 64'd4000, 64'd0, '0, '0, 1'b0);
    tx_run(c0, '{64'd4001, 64'd4002}, '{ST_OK, ST_OK}, "threshold 0");
    phase_end("threshold 0 and above 2^32-1", '{c0});
  endtask

  task phase_replay();
    env.phase_name = "il_state: replay window";
    set_some(c0, M_RX, '0, '0, 64'd5000, 32'd16, 1'b1);
    rx_run(c0,
           '{
               64'd4984,  // next - window: accepted, no update
               64'd4983,  // one below
               64'd5000,  // next: next becomes 5001
               64'd5000,  // duplicate inside the window
               64'd5010,  // ahead: next becomes 5011
               64'd5003,  // out of order inside the window
               64'd4995,  // new next - window
               64'd4994,  // one below
               64'd5020,  // forged: no update
               64'd5020,  // genuine: next becomes 5021
               64'd4990  // forged and below the window
           },
           '{8, 10},
           '{
               ST_OK,
               ST_REPLAY,
               ST_OK,
               ST_OK,
               ST_OK,
               ST_OK,
               ST_OK,
               ST_REPLAY,
               ST_AUTH_FAIL,
               ST_OK,
               ST_REPLAY
           },
           "replay window 16");
    phase_end("replay window", '{c0});
    set_some(c0, M_RX, '0, '0, 64'd7000, 32'd0, 1'b1);
    rx_run(c0, '{64'd7000, 64'd7000, 64'd6999, 64'd7002, 64'd7001, 64'd7003, 64'd7004}, '{5},
           '{ST_OK, ST_REPLAY, ST_REPLAY, ST_OK, ST_REPLAY, ST_AUTH_FAIL, ST_OK}, "window 0");
    phase_end("window 0", '{c0});
    set_some(c0, M_RX, '0, '0, 64'd9000, 32'd0, 1'b0);
    rx_run(c0, '{64'd10, 64'd9000, 64'd8999, 64'd9000, 64'd2}, '{4},
           '{ST_OK, ST_OK, ST_OK, ST_OK, ST_AUTH_FAIL}, "replay protection off");
    phase_end("replay off", '{c0});
  endtask

  task phase_rx_wrap();
    ctx_state_t a;
    env.phase_name = "il_state: receive PN 2^32-1";
    set_some(c0, M_RX, '0, '0, 64'hFFFF_FF00, 32'h100, 1'b1);
    rx_run(c0, '{64'hFFFF_FFFF, 64'hFFFF_FFF0, 64'hFFFF_FF00, 64'hFFFF_FEFF, 64'd5}, no_pos,
           '{ST_OK, ST_OK, ST_OK, ST_REPLAY, ST_REPLAY}, "receive PN 2^32-1 and after");
    phase_end("receive PN 2^32-1", '{c0});
    a = env.il_seq.attr(c0);
    if (a.rx_next_pn != 64'h1_0000_0000) begin
      jice_tb_log::error($sformatf("the model gives next PN %h after PN 2^32-1", a.rx_next_pn));
    end
    set_some(c0, 6'h20, '0, '0, '0, '0, 1'b0);
    rx_run(c0, '{64'd7, 64'hFFFF_FFFF}, no_pos, '{ST_OK, ST_OK},
           "after 2^32-1, replay protection off");
    phase_end("receive after 2^32-1, protection off", '{c0});
  endtask

  // Frames of the contexts in turn: every PN write is for another context than the one
  // before it, so nothing coalesces and the logs fill.
  task phase_many(int unsigned ctxs[$]);
    logic [PN_W-1:0] txpn[$];
    logic [PN_W-1:0] rxpn[$];
    jice_il_frame    fs  [$];
    env.phase_name = "il_state: many contexts";
    foreach (ctxs[i]) begin
      env.il_seq.set_attrs(ctxs[i], {$urandom, $urandom}, 64'(100 * i + 1), 64'(100 * i + 7),
                           64'(50 * i + 1), 32'(i), 1'b1);
      txpn.push_back(64'(100 * i + 1));
      rxpn.push_back(64'(50 * i + 1));
    end
    for (int r = 0; r < 4; r++) begin
      foreach (ctxs[i]) begin
        txpn[i] += 64'($urandom_range(3, 1));
        fs.push_back(
            tx(ctxs[i], txpn[i], $urandom_range(8, 0), MS_CONF, 0, 20, "contexts in turn, transmit"
            ));
        intend(fs[fs.size()-1], ST_OK);
      end
    end
    burst(fs);
    phase_end("many contexts, transmit", ctxs);
    fs = {};
    for (int r = 0; r < 4; r++) begin
      foreach (ctxs[i]) begin
        fs.push_back(rx(
                     ctxs[i],
                     rxpn[i],
                     $urandom_range(
                         8, 0
                     ),
                     MS_CONF,
                     0,
                     20,
                     jice_il_gen::FORGE_NONE,
                     "contexts in turn, receive"
                     ));
        intend(fs[fs.size()-1], ST_OK);
        rxpn[i] += 64'($urandom_range(2, 1));
      end
    end
    burst(fs);
    phase_end("many contexts, receive", ctxs);
    fs = {};
    for (int r = 0; r < 6; r++) begin
      foreach (ctxs[i]) begin
        if ($urandom_range(1, 0) == 1) begin
          txpn[i] += 64'($urandom_range(2, 0));
          fs.push_back(
              tx(
              ctxs[i], txpn[i], $urandom_range(8, 0), pick_mode(), 4, 20, "contexts in turn, mixed"
              ));
        end else begin
          rxpn[i] += 64'($urandom_range(2, 0));
          fs.push_back(rx(
                       ctxs[i],
                       rxpn[i],
                       $urandom_range(
                           8, 0
                       ),
                       pick_mode(),
                       4,
                       20,
                       ($urandom_range(
                           5, 0
                       ) == 0) ? jice_il_gen::FORGE_ICV : jice_il_gen::FORGE_NONE,
                       "contexts in turn, mixed"
                       ));
        end
      end
    end
    burst(fs);
    phase_end("many contexts, mixed", ctxs);
  endtask

  // Frames of at most 16 bytes (one or two beats) of the contexts in turn: transmit frames
  // shorter than the header (A is the whole frame) at the admission rate, then genuine
  // receive frames of exactly 16 bytes (an ICV over no byte: one egress beat with no byte),
  // whose verdicts and RX PN writes come one or two cycles apart.
  task phase_short(int unsigned ctxs[$]);
    jice_il_frame   fs [$];
    il_sideband_t   sb;
    jice_ctx_info_t cx;
    bytes_t         b;
    env.phase_name = "il_state: short frames";
    for (int r = 0; r < 4; r++) begin
      foreach (ctxs[i]) begin
        sb = jice_il_gen::sideband(ctxs[i], env.il_seq.next_tx_pn(ctxs[i]), 20, pick_mode(), 0,
                                   DIR_ENC);
        fs.push_back(env.il_seq.build(
                     jice_il_gen::rand_bytes($urandom_range(16, 1)), sb, "short transmit frame"));
        intend(fs[fs.size()-1], ST_OK);
      end
    end
    burst(fs);
    phase_end("short transmit frames", ctxs);
    fs = {};
    for (int r = 0; r < 4; r++) begin
      foreach (ctxs[i]) begin
        cx = env.il_seq.ctx_info(ctxs[i]);
        sb = jice_il_gen::sideband(ctxs[i], cx.state.rx_next_pn, 20, pick_mode(), 0, DIR_DEC);
        b  = env.il_seq.gen.protect(jice_il_gen::rand_bytes(0), sb, cx);
        fs.push_back(env.il_seq.build(b, sb, "receive frame of 16 bytes"));
        intend(fs[fs.size()-1], ST_OK);
      end
    end
    burst(fs);
    phase_end("receive frames of 16 bytes", ctxs);
  endtask

  // One context, frames of one beat at ZG (two at body-controller) back to back, every PN
  // twice: the second of each pair is checked one frame after the first, against the PN the
  // first one pushed in the cycle before (the read pipeline's snoop of the TX push).
  task phase_tx_pairs();
    jice_il_frame    fs[$];
    il_sideband_t    sb;
    logic [PN_W-1:0] pn;
    env.phase_name = "il_state: transmit pairs";
    set_some(c0, M_TX, 64'd6000, '1, '0, '0, 1'b0);
    pn = 64'd6000;
    for (int k = 0; k < 24; k++) begin
      if (k % 2 == 0) pn += 64'($urandom_range(2, 1));
      sb = jice_il_gen::sideband(c0, pn, 20, pick_mode(), 0, DIR_ENC);
      fs.push_back(env.il_seq.build(
                   jice_il_gen::rand_bytes($urandom_range(16, 1)), sb, "transmit pair, one beat"));
      intend(fs[fs.size()-1], (k % 2 == 0) ? ST_OK : ST_PN_INVALID);
    end
    burst(fs);
    phase_end("transmit pairs", '{c0});
  endtask

  // Receive pairs of one context with the same PN, window 0: the second is a replay only if
  // it sees the first one's update. The gap between the two sweeps over the first frame's
  // latency, so that the second frame's context read falls before, in (the read pipeline's
  // snoop) and after the cycle of the first one's verdict and RX push; every gap 0..max_gap
  // once a round, the frames' lengths drawn anew.
  task phase_rx_pairs(int unsigned max_gap, int unsigned rounds);
    jice_il_frame            f;
    jice_il_frame            pairs[$];
    logic         [PN_W-1:0] pn;
    int unsigned             n;
    longint                  d;
    longint                  lo;
    longint                  hi;
    env.phase_name = "il_state: receive pairs";
    set_some(c0, M_RX, '0, '0, 64'd8000, 32'd0, 1'b1);
    pn = 64'd8000;
    for (int unsigned g = 0; g <= max_gap * rounds + rounds - 1; g++) begin
      n = $urandom_range(12, 0);
      f = rx(c0, pn, n, MS_CONF, 0, 20, jice_il_gen::FORGE_NONE, "receive pair, first");
      f.gap = max_gap + 150;
      intend(f, ST_OK);
      pairs.push_back(f);
      n = $urandom_range(12, 0);
      f = rx(c0, pn, n, MS_CONF, 0, 20, jice_il_gen::FORGE_NONE, "receive pair, second");
      f.gap = g % (max_gap + 1);
      intend(f, ST_REPLAY);
      pairs.push_back(f);
      pn += 64'd1;
    end
    burst(pairs);
    phase_end("receive pairs", '{c0});
    // The sweep's reach: the second frame's first ingress beat against the first one's last
    // egress beat (about its verdict), in cycles.
    lo = 0;
    hi = 0;
    for (int k = 0; k + 1 < pairs.size(); k += 2) begin
      if (pairs[k].egress == null) continue;
      d = longint'(pairs[k+1].t_in_first) -
          longint'(pairs[k].egress.beat_hs[pairs[k].egress.beats()-1]);
      if (k == 0 || d < lo) lo = d;
      if (k == 0 || d > hi) hi = d;
    end
    jice_tb_log::info($sformatf(
                      "receive pairs: second first beat %0d..%0d cycles from the verdict", lo, hi));
    if (lo > -4 || hi < 4) begin
      jice_tb_log::error($sformatf("receive pairs: the sweep (%0d..%0d) misses the verdict", lo, hi
                         ));
    end
  endtask

  // Random frames on three contexts, PNs close to the state so that every verdict occurs,
  // through the sequence's driver with gaps and egress backpressure.
  task phase_random(int unsigned ctxs[$], int unsigned n);
    logic        [PN_W-1:0] txpn[$];
    logic        [PN_W-1:0] rxpn[$];
    int unsigned            i;
    int unsigned            fg;
    env.phase_name = "il_state: random mix";
    foreach (ctxs[k]) begin
      env.il_seq.set_attrs(ctxs[k], {$urandom, $urandom}, 64'd10, 64'd10 + 64'($urandom_range(40, 10
                           )), 64'd10, 32'($urandom_range(3, 0)), $urandom_range(3, 0) != 0);
      txpn.push_back(64'd10);
      rxpn.push_back(64'd10);
    end
    env.axis_s.ready_rate = 60;
    for (int unsigned k = 0; k < n; k++) begin
      i = $urandom_range(ctxs.size() - 1, 0);
      if ($urandom_range(1, 0) == 1) begin
        txpn[i] = txpn[i] + 64'($urandom_range(3, 0)) - 64'($urandom_range(1, 0));
        env.il_seq.submit(tx_one(ctxs[i], txpn[i], "random mix, transmit"));
      end else begin
        rxpn[i] = rxpn[i] + 64'($urandom_range(3, 0)) - 64'($urandom_range(2, 0));
        fg = ($urandom_range(7, 0) == 0) ? $urandom_range(3, 1) : 0;
        env.il_seq.submit(rx_one(ctxs[i], rxpn[i], fg, "random mix, receive"));
      end
    end
    phase_end("random mix", ctxs);
    env.axis_s.ready_rate = 100;
  endtask

  virtual task body();
    int unsigned many[$];
    int unsigned n_many;
    env.phase_name = "il_state: set-up";
    il_start();
    c0 = cfg.num_ctx - 1;
    env.install(c0, cfg.rand_ks(), jice_ctx_table::rand_key());
    phase_tx_order();
    phase_pn_range();
    phase_threshold();
    phase_replay();
    phase_rx_wrap();
    phase_tx_pairs();
    phase_rx_pairs((cfg.aes_unrolled != 0) ? 120 : 300, (cfg.aes_unrolled != 0) ? 2 : 1);
    n_many = (cfg.num_ctx > 7) ? 6 : cfg.num_ctx - 1;
    for (int unsigned k = 0; k < n_many; k++) begin
      many.push_back(k * (cfg.num_ctx / 8) + 1);
      env.install(many[k], cfg.rand_ks(), jice_ctx_table::rand_key());
    end
    phase_many(many);
    phase_short(many);
    phase_random('{many[0], many[1], c0}, 60);
    il_expect(180);
    expect_verdicts('{ST_OK, ST_PN_INVALID, ST_REPLAY, ST_AUTH_FAIL});
  endtask

endclass : jice_test_il_state
