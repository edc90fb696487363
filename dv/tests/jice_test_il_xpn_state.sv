// jice_test_il_xpn_state: packet-number state of contexts with extended packet numbers on the
//                         inline port ("Memory and record formats": the packet-number rules
//                         of XPN contexts, key-load port, context state and salt words;
//                         registers, "Context attribute window").
// Function: every frame's egress and status against jice_macsec_ref in arrival order
//           (env.il_sb), the model's verdict and recovered PN against the ones the test is
//           written for (intend_rx(), from the rule of IEEE Std 802.1AE-2018, 10.6.2), and
//           after each phase STATUS.IDLE, the statistics, the PN event FIFO, the attributes
//           (64-bit PNs) and CTX_STATUS.XPN of the contexts read back:
//           - PN recovery, one frame in flight at a time: next PN and window set over APB so
//             that LPN lies just below and just above k * 2^32 and k * 2^32 + 2^31 (k = 1, a
//             random k, 2^32 - 2), frames whose PN lies on either side of that boundary, at
//             the far end of the recovery range and past it, replay protection on and off;
//           - back-to-back frames of one context across those boundaries, every PN within the
//             window (so no frame meets the 2^31 case of the specification), with duplicates,
//             out-of-order PNs, PNs below the window and forged frames; transmit runs across
//             the same boundaries;
//           - transmit exhaustion: last PN 2^64 - 2, then 2^64 - 1 (passes), 2^64 - 1 again,
//             0 and lower PNs (PN_INVALID), one at a time and back to back; a threshold above
//             2^32 reached and crossed by a jump (PN_EVT, IRQ_STATUS[16], IL_PN_EXHAUST);
//           - receive next PN saturation at 2^64 - 1 (window 4 and 0), the receive PN
//             exhausted after it (RX_EXH: every later frame REPLAY, also back to back behind
//             the frame that set it), a PN whose recovery wraps PN[63:32]; a re-install
//             clears RX_EXH (top_il_xpn_limit tests the limit in full);
//           - an XPN and a 32-bit PN context interleaved frame by frame in both directions,
//             the 32-bit context crossing 2^32 - 1 (PN_INVALID above it);
//           - XPN receive frames with sideband PN[63:32] set: PN_INVALID, egress zeroed after
//             the header (checked byte by byte as well), no state change;
//           - CTX_STATUS.XPN after installs: XPN install, install without XPN on the same
//             context (flag clear, frames under the SCI-based IV and 32-bit rules), XPN
//             install with a new salt.
class jice_test_il_xpn_state extends jice_test_il_base;

  localparam logic [5:0] M_SCI = 6'h01;
  localparam logic [PN_W-1:0] P32 = 64'h1_0000_0000;
  localparam logic [PN_W-1:0] PN_MAX = '1;

  int unsigned cx;  // XPN context
  int unsigned cn;  // 32-bit PN context
  int unsigned cy;  // XPN, then without XPN, then XPN again
  int unsigned n_intend_err;

  function new(string n, jice_env e);
    super.new(n, e);
    n_intend_err = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Attributes and frames
  // ---------------------------------------------------------------------------------------
  // The lowest acceptable PN of the context as software and the earlier frames left it.
  function logic [PN_W-1:0] lpn_of(int unsigned c);
    ctx_state_t a;
    a = env.il_seq.attr(c);
    if (PN_W'(a.replay_win) >= a.rx_next_pn) return '0;
    return a.rx_next_pn - PN_W'(a.replay_win);
  endfunction

  // The verdict this test is written for, for a receive frame of XPN context c protected
  // with PN t (forged: one bit flipped), from the context before the frame: PN[63:32] is
  // LPN[63:32], plus one when LPN bit 31 is set and t bit 31 clear (IEEE Std 802.1AE-2018,
  // 10.6.2); a recovered PN below the window, or any PN once the context's receive PN is
  // exhausted (RX_EXH), is a replay (protection on); a recovered PN other than t gives
  // another IV, so the ICV fails.
  function status_e intend_rx(int unsigned c, logic [PN_W-1:0] t, bit forged,
                              output logic [PN_W-1:0] r);
    ctx_state_t              a;
    logic       [  PN_W-1:0] l;
    logic       [PN32_W-1:0] hi;
    a  = env.il_seq.attr(c);
    l  = lpn_of(c);
    hi = l[PN_W-1:PN32_W] + PN32_W'(l[PN32_W-1] && !t[PN32_W-1]);
    r  = {hi, t[PN32_W-1:0]};
    if (a.replay_en && (env.ctxs.rx_exh(c) || r < l)) return ST_REPLAY;
    if (r != t || forged) return ST_AUTH_FAIL;
    return ST_OK;
  endfunction

  // A receive frame of XPN context c protected with PN t; the model must give the verdict
  // and the recovered PN the test is written for.
  function jice_il_frame xrx(int unsigned c, logic [PN_W-1:0] t, bit forged, string name);
    logic         [PN_W-1:0] r;
    status_e                 st;
    jice_il_frame            f;
    st = intend_rx(c, t, forged, r);
    f = rx(
        c,
        t,
        forged ? sec_len() + 8 : sec_len(),
        pick_mode(),
        $urandom_range(
            40, 0
        ),
        rand_aad(),
        forged ? jice_il_gen::FORGE_ICV : jice_il_gen::FORGE_NONE,
        $sformatf(
            "%s, PN %h", name, t)
    );
    intend(f, st);
    intend_pn(f, r);
    return f;
  endfunction

  function void intend_pn(jice_il_frame f, logic [PN_W-1:0] r);
    if (!f.pred[0].pn_recovered || f.pred[0].pn_full !== r) begin
      n_intend_err++;
      jice_tb_log::error($sformatf(
                         "test construction: the model recovers PN %h (recovered %0d) for %s, %s",
                         f.pred[0].pn_full,
                         f.pred[0].pn_recovered,
                         f.describe(),
                         $sformatf(
                             "the test intends %h", r
                         )
                         ));
    end
  endfunction

  // A receive frame of a 32-bit PN context: PN_INVALID above 2^32 - 1, a replay below the
  // window, else OK.
  function jice_il_frame nrx(int unsigned c, logic [PN_W-1:0] pn, string name);
    jice_il_frame f;
    status_e      st;
    st = ST_OK;
    if (pn == '0 || pn >= P32) st = ST_PN_INVALID;
    else if (env.il_seq.attr(c).replay_en && pn < lpn_of(c)) st = ST_REPLAY;
    f = rx(
        c,
        pn,
        sec_len(),
        pick_mode(),
        $urandom_range(
            40, 0
        ),
        rand_aad(),
        jice_il_gen::FORGE_NONE,
        $sformatf(
            "%s, PN %h", name, pn)
    );
    intend(f, st);
    return f;
  endfunction

  // One frame alone in the engine: sent, then waited for, and STATUS.IDLE (no PN write of
  // it left in the inline unit's logs, so an attribute write after it cannot be overtaken).
  task alone(jice_il_frame f);
    env.il_seq.submit(f);
    env.il_seq.wait_done();
    wait_idle(f.name);
  endtask

  static function bit same_bytes(bytes_t x, bytes_t y);
    if (x.size() != y.size()) return 1'b0;
    foreach (x[k]) if (x[k] != y[k]) return 1'b0;
    return 1'b1;
  endfunction

  // CTX_STATUS after a READ: VALID set and XPN as the test installed the context.
  task expect_flag(int unsigned c, bit xpn, string what);
    ctx_state_t st;
    logic [31:0] s;
    env.il_seq.read_attrs(c, st, s);
    if (s[0] !== 1'b1 || s[6] !== xpn) begin
      jice_tb_log::error(
          $sformatf("context %0d %s: CTX_STATUS %h, expected VALID 1 and XPN %0d", c, what, s, xpn
          ));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // PN recovery, one frame at a time
  // ---------------------------------------------------------------------------------------
  // For each boundary B (k * 2^32 and k * 2^32 + 2^31), LPN at B + d for d = -2..1, each
  // frame with next PN and window written first: PNs B - 2 .. B + 2, the far end of the
  // recovery range (LPN + 2^31 - 1) and one past it (2^32 above the first PN of LPN's
  // 2^31 block, recovered 2^32 lower).
  task phase_recovery_alone(logic [PN32_W-1:0] k);
    logic [PN_W-1:0] b;
    logic [PN_W-1:0] l;
    logic [PN_W-1:0] blk;
    logic [PN_W-1:0] ts[$];
    logic [WINDOW_W-1:0] win;
    bit en;
    int n;
    env.phase_name = $sformatf("il_xpn_state: recovery at k = %h", k);
    n = 0;
    for (int h = 0; h < 2; h++) begin
      b = {k, 32'h0} + ((h == 1) ? P31 : '0);
      for (int d = -2; d <= 1; d++) begin
        l   = b + PN_W'(longint'(d));
        blk = {l[PN_W-1:31], 31'h0};
        ts  = '{b - 64'd2, b - 64'd1, b, b + 64'd1, b + 64'd2, l + P31 - 64'd1, blk + P32 + 64'd1};
        foreach (ts[i]) begin
          if (ts[i] == '0) continue;
          // Windows 0, small and large (next PN = LPN + window); replay off on one in five.
          case (n % 3)
            0: win = 32'd0;
            1: win = 32'($urandom_range(64, 1));
            default: win = 32'h0010_0000;
          endcase
          en = (n % 5 != 4);
          set_rx(cx, l + PN_W'(win), win, en);
          alone(xrx(cx, ts[i], 1'b0, $sformatf("recovery, LPN %h", l)));
          n++;
        end
      end
    end
    phase_end($sformatf("recovery at k = %h, one frame at a time", k), '{cx});
  endtask

  // ---------------------------------------------------------------------------------------
  // Back to back across a boundary
  // ---------------------------------------------------------------------------------------
  // Receive: next PN B - 6, window 4; PNs climbing across B with duplicates, out-of-order
  // PNs inside the window and forged frames. Every PN is at or above the LPN that the frames
  // before it leave: a PN below the window while LPN crosses the boundary with frames in
  // flight is the 2^31 case of the specification, which the engine resolves otherwise than
  // the standard (and the model). Transmit: last PN B - 4, PNs across B and repeats.
  task phase_boundary_burst(logic [PN_W-1:0] b, string what);
    jice_il_frame            fs   [$];
    logic         [PN_W-1:0] t;
    int                      steps[$];
    env.phase_name = {"il_xpn_state: back to back across ", what};
    set_rx(cx, b - 64'd6, 32'd4, 1'b1);
    set_tx(cx, b - 64'd4, PN_MAX);
    // Steps of the receive PN from B - 6; 99: a forged copy of the PN before it.
    steps = '{0, 1, 1, 0, 2, -1, 1, 1, 99, 1, 0, -3, 1, 2, -1, 1, 99, 1, 1, 1, -3, 1, 1, 1};
    t = b - 64'd6;
    foreach (steps[i]) begin
      if (steps[i] == 99) begin
        fs.push_back(xrx(cx, t, 1'b1, {"forged, ", what}));
      end else begin
        t = t + PN_W'(longint'(steps[i]));
        if (t < lpn_of(cx)) begin
          jice_tb_log::error($sformatf(
                             "test construction: PN %h below LPN %h in a run", t, lpn_of(cx)));
        end
        fs.push_back(xrx(cx, t, 1'b0, {"receive run, ", what}));
      end
      if (i % 3 == 1)
        fs.push_back(tx_pn_rule(cx, env.il_seq.next_tx_pn(cx), {"transmit run, ", what}));
      if (i % 7 == 3)
        fs.push_back(tx_pn_rule(cx, env.il_seq.attr(cx).tx_pn, {"transmit repeat, ", what}));
    end
    burst(fs);
    phase_end({"back to back across ", what}, '{cx});
  endtask

  // ---------------------------------------------------------------------------------------
  // Replay and forgery above 2^32
  // ---------------------------------------------------------------------------------------
  // Back to back with next PN in the middle of a 2^31 block above 2^32 (LPN crosses no
  // multiple of 2^31, so PNs below the window are recovered as sent): window edges,
  // duplicates and out-of-order PNs inside the window, forged frames (no update), a forged
  // frame below the window (REPLAY ranks above AUTH_FAIL); then window 0 and replay
  // protection off.
  task phase_replay(logic [PN32_W-1:0] k);
    jice_il_frame    fs[$];
    logic [PN_W-1:0] n0;
    env.phase_name = "il_xpn_state: replay and forgery";
    n0 = {k, 32'h4000_1000};
    set_rx(cx, n0, 32'd16, 1'b1);
    fs.push_back(xrx(cx, n0 - 64'd16, 1'b0, "replay, window edge"));
    fs.push_back(xrx(cx, n0 - 64'd17, 1'b0, "replay, one below"));
    fs.push_back(xrx(cx, n0, 1'b0, "replay, next PN"));
    fs.push_back(xrx(cx, n0, 1'b0, "replay, duplicate"));
    fs.push_back(xrx(cx, n0 + 64'd10, 1'b0, "replay, ahead"));
    fs.push_back(xrx(cx, n0 + 64'd3, 1'b0, "replay, out of order"));
    fs.push_back(xrx(cx, n0 - 64'd5, 1'b0, "replay, new window edge"));
    fs.push_back(xrx(cx, n0 - 64'd6, 1'b0, "replay, one below the new edge"));
    fs.push_back(xrx(cx, n0 + 64'd20, 1'b1, "replay, forged ahead"));
    fs.push_back(xrx(cx, n0 + 64'd20, 1'b0, "replay, genuine ahead"));
    fs.push_back(xrx(cx, n0 - 64'd30, 1'b1, "replay, forged below the window"));
    fs.push_back(xrx(cx, n0 - P32, 1'b0, "replay, 2^32 below"));
    burst(fs);
    phase_end("replay and forgery above 2^32", '{cx});
    fs = {};
    set_rx(cx, n0, 32'd0, 1'b1);
    fs.push_back(xrx(cx, n0, 1'b0, "window 0"));
    fs.push_back(xrx(cx, n0, 1'b0, "window 0, duplicate"));
    fs.push_back(xrx(cx, n0 - 64'd1, 1'b0, "window 0, below"));
    fs.push_back(xrx(cx, n0 + 64'd2, 1'b0, "window 0, ahead"));
    fs.push_back(xrx(cx, n0 + 64'd1, 1'b0, "window 0, late"));
    fs.push_back(xrx(cx, n0 + 64'd3, 1'b1, "window 0, forged"));
    burst(fs);
    phase_end("window 0 above 2^32", '{cx});
    fs = {};
    set_rx(cx, n0, 32'd0, 1'b0);
    fs.push_back(xrx(cx, n0 - 64'd100, 1'b0, "replay off, below"));
    fs.push_back(xrx(cx, n0, 1'b0, "replay off, next"));
    fs.push_back(xrx(cx, n0, 1'b0, "replay off, duplicate"));
    fs.push_back(xrx(cx, n0 - 64'd7, 1'b1, "replay off, forged"));
    burst(fs);
    phase_end("replay off above 2^32", '{cx});
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit exhaustion and the 64-bit threshold
  // ---------------------------------------------------------------------------------------
  task phase_exhaustion();
    jice_il_frame fs[$];
    env.phase_name = "il_xpn_state: transmit exhaustion";
    set_tx(cx, PN_MAX - 64'd1, P32);
    alone(tx_pn_rule(cx, PN_MAX, "exhaustion, last PN"));
    alone(tx_pn_rule(cx, PN_MAX, "exhaustion, last PN again"));
    alone(tx_pn_rule(cx, 64'd0, "exhaustion, PN 0"));
    alone(tx_pn_rule(cx, 64'd1, "exhaustion, PN 1"));
    alone(tx_pn_rule(cx, PN_MAX - 64'd1, "exhaustion, PN below"));
    phase_end("transmit exhaustion, one at a time", '{cx});
    if (env.il_seq.attr(cx).tx_pn != PN_MAX) begin
      jice_tb_log::error($sformatf(
                         "the model gives last PN %h after PN 2^64-1", env.il_seq.attr(cx).tx_pn));
    end
    set_tx(cx, PN_MAX - 64'd3, PN_MAX);
    fs.push_back(tx_pn_rule(cx, PN_MAX - 64'd2, "exhaustion run"));
    fs.push_back(tx_pn_rule(cx, PN_MAX, "exhaustion run"));
    fs.push_back(tx_pn_rule(cx, PN_MAX, "exhaustion run"));
    fs.push_back(tx_pn_rule(cx, 64'd0, "exhaustion run"));
    fs.push_back(tx_pn_rule(cx, P32 + 64'd5, "exhaustion run"));
    fs.push_back(tx_pn_rule(cx, PN_MAX - 64'd1, "exhaustion run"));
    burst(fs);
    phase_end("transmit exhaustion, back to back", '{cx});
  endtask

  task phase_threshold();
    jice_il_frame fs      [$];
    int unsigned  n_cross;
    int unsigned  n_exh;
    env.phase_name = "il_xpn_state: 64-bit threshold";
    // Reached: PNs up to and past a threshold above 2^32, back to back; then a jump across
    // another threshold.
    set_tx(cx, 64'h4_FFFF_FFF0, 64'h5_0000_0002);
    fs.push_back(tx_pn_rule(cx, 64'h4_FFFF_FFFF, "threshold below"));
    fs.push_back(tx_pn_rule(cx, 64'h5_0000_0000, "threshold below"));
    fs.push_back(tx_pn_rule(cx, 64'h5_0000_0002, "threshold reached"));
    fs.push_back(tx_pn_rule(cx, 64'h5_0000_0003, "threshold above"));
    fs.push_back(tx_pn_rule(cx, 64'h5_0000_0001, "threshold, PN below the last"));
    burst(fs);
    env.il_seq.wait_done();
    wait_idle("threshold reached");
    set_tx(cx, 64'h7_0000_0000, 64'h7_0000_0100);
    fs.push_back(tx_pn_rule(cx, 64'h8_0000_0000, "threshold crossed by a jump"));
    alone(fs[fs.size()-1]);
    n_cross = 0;
    n_exh   = 0;
    foreach (fs[i]) begin
      n_cross += int'(fs[i].pred[0].pn_crossed);
      n_exh += int'(fs[i].pred[0].pn_event);
    end
    if (n_cross != 2 || n_exh != 3) begin
      jice_tb_log::error($sformatf(
                         {
                           "the model gives %0d threshold crossings and %0d exhausted PNs, ",
                           "the test 2 and 3"
                         },
                         n_cross,
                         n_exh
                         ));
    end
    wait_idle("64-bit threshold");
    env.regs.wr(REG_IRQ_ENABLE, 32'h1 << IRQ_PN_BIT);
    repeat (10) @(posedge env.ctl.clk);
    if (env.ctl.irq !== 1'b1) begin
      jice_tb_log::error($sformatf("irq_o %b with PN events of a 64-bit threshold", env.ctl.irq));
    end
    phase_end("64-bit threshold", '{cx});
    repeat (10) @(posedge env.ctl.clk);
    if (env.ctl.irq !== 1'b0) begin
      jice_tb_log::error($sformatf("irq_o %b after the PN event FIFO was read empty", env.ctl.irq));
    end
    env.regs.wr(REG_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive next PN saturation
  // ---------------------------------------------------------------------------------------
  // A new XPN key on context c (attributes kept): clears RX_EXH.
  task reinstall_xpn(int unsigned c);
    env.install_xpn(c, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
  endtask

  task phase_saturation();
    jice_il_frame fs[$];
    env.phase_name = "il_xpn_state: receive next PN saturation";
    set_rx(cx, PN_MAX - 64'd2, 32'd4, 1'b1);
    // LPN stays in the last 2^31 block of the PN space, so PNs below the window are safe
    // with frames in flight. After PN 2^64-1 the receive PN is exhausted (RX_EXH): every
    // later frame is a replay, whatever its PN.
    fs.push_back(xrx(cx, PN_MAX - 64'd1, 1'b0, "saturation"));
    fs.push_back(xrx(cx, PN_MAX, 1'b0, "saturation, PN 2^64-1"));
    fs.push_back(xrx(cx, PN_MAX, 1'b0, "saturation, PN 2^64-1 again, window 4"));
    fs.push_back(xrx(cx, PN_MAX - 64'd4, 1'b0, "saturation, window edge"));
    fs.push_back(xrx(cx, PN_MAX - 64'd5, 1'b0, "saturation, below the window"));
    fs.push_back(xrx(cx, PN_MAX - 64'd3, 1'b1, "saturation, forged"));
    burst(fs);
    phase_end("receive saturation, window 4", '{cx});
    if (env.il_seq.attr(cx).rx_next_pn != PN_MAX || !env.ctxs.rx_exh(cx)) begin
      jice_tb_log::error($sformatf(
                         "the model gives next PN %h, RX_EXH %0d after PN 2^64-1",
                         env.il_seq.attr(
                             cx
                         ).rx_next_pn,
                         env.ctxs.rx_exh(
                             cx
                         )
                         ));
    end
    // Re-installed (RX_EXH clear), next PN 2^64-1 written, window 0: PN 2^64-1 passes once
    // (and exhausts the receive PN again); then PN 2^64-2 and a PN with PN[31] clear, whose
    // PN[63:32] = 2^32-1 + 1 wraps to 0: replays.
    reinstall_xpn(cx);
    set_rx(cx, PN_MAX, 32'd0, 1'b1);
    alone(xrx(cx, PN_MAX, 1'b0, "saturation, PN 2^64-1, window 0"));
    alone(xrx(cx, PN_MAX - 64'd1, 1'b0, "saturation, window 0, below"));
    alone(xrx(cx, 64'd3, 1'b0, "saturation, PN[63:32] wraps"));
    phase_end("receive saturation, window 0", '{cx});
    // Replay protection off: the wrapped recovery is verified by its ICV (the sender used
    // another PN, so it fails), PN 2^64-2 passes; a re-install clears RX_EXH for the phases
    // after this one.
    set_rx(cx, PN_MAX, 32'd0, 1'b0);
    alone(xrx(cx, 64'd3, 1'b0, "saturation, replay off, PN[63:32] wraps"));
    alone(xrx(cx, PN_MAX - 64'd1, 1'b0, "saturation, replay off, below"));
    phase_end("receive saturation, replay off", '{cx});
    reinstall_xpn(cx);
    expect_flag(cx, 1'b1, "after the re-install that clears RX_EXH");
    phase_end("receive saturation, re-installed", '{cx});
  endtask

  // ---------------------------------------------------------------------------------------
  // XPN and 32-bit PN contexts interleaved
  // ---------------------------------------------------------------------------------------
  task phase_interleave();
    jice_il_frame    fs [$];
    logic [PN_W-1:0] xr;
    logic [PN_W-1:0] nr;
    env.phase_name = "il_xpn_state: XPN and 32-bit contexts interleaved";
    set_tx(cx, 64'h2_FFFF_FFF8, PN_MAX);
    set_rx(cx, 64'h2_FFFF_FFFA, 32'd8, 1'b1);
    set_tx(cn, 64'hFFFF_FFF8, PN_MAX);
    set_rx(cn, 64'hFFFF_FFFA, 32'd8, 1'b1);
    xr = 64'h2_FFFF_FFFA;
    nr = 64'hFFFF_FFFA;
    for (int i = 0; i < 12; i++) begin
      fs.push_back(tx_pn_rule(cx, env.il_seq.next_tx_pn(cx), "interleave, XPN transmit"));
      fs.push_back(tx_pn_rule(cn, env.il_seq.next_tx_pn(cn), "interleave, 32-bit transmit"));
      fs.push_back(xrx(cx, xr, 1'b0, "interleave, XPN receive"));
      fs.push_back(nrx(cn, nr, "interleave, 32-bit receive"));
      xr += 64'd1;
      nr += 64'd1;
      if (i % 4 == 2) begin
        // The same PN above 2^32 - 1 on both: valid for the XPN context only.
        fs.push_back(tx_pn_rule(
                     cn, env.il_seq.attr(cx).tx_pn + 64'd1, "interleave, 32-bit above 2^32-1"));
        fs.push_back(tx_pn_rule(cx, env.il_seq.attr(cx).tx_pn + 64'd1, "interleave, XPN same PN"));
        fs.push_back(nrx(cn, 64'h1_0000_0000 + 64'(i), "interleave, 32-bit receive above"));
      end
    end
    burst(fs);
    phase_end("interleave", '{cx, cn});
  endtask

  // ---------------------------------------------------------------------------------------
  // Receive sideband PN[63:32] set
  // ---------------------------------------------------------------------------------------
  // Every egress byte after the header is zero and the ICV is stripped (checked here from
  // the specification's rule as well as by the model's prediction).
  function void check_zeroed(jice_il_frame f);
    int unsigned hdr;
    if (f.egress == null) return;
    hdr = int'(f.sb.aad_len);
    if (f.egress.data.size() + 16 != f.ingress.size()) begin
      jice_tb_log::error($sformatf(
                         "%s: %0d egress bytes, expected the %0d ingress bytes less the ICV",
                         f.describe(),
                         f.egress.data.size(),
                         f.ingress.size()
                         ));
    end
    foreach (f.egress.data[k]) begin
      if (k >= hdr && f.egress.data[k] != 8'h00) begin
        jice_tb_log::error(
            $sformatf("%s: egress byte %0d is %02h, not zeroed", f.describe(), k, f.egress.data[k]
            ));
        break;
      end
    end
  endfunction

  function jice_il_frame hi_set(logic [PN32_W-1:0] hi, logic [PN_W-1:0] t);
    jice_il_frame f;
    f = env.il_seq.frame_pn(
        cx,
        DIR_DEC,
        pick_mode(),
        4,
        rand_aad(),
        $urandom_range(
            60, 17
        ),
        t,
        {
          hi, t[PN32_W-1:0]
        },
        jice_il_gen::FORGE_NONE,
        $sformatf(
            "receive, sideband PN[63:32] %h", hi)
    );
    intend(f, ST_PN_INVALID);
    return f;
  endfunction

  task phase_sideband_hi();
    jice_il_frame fs[$];
    jice_il_frame bad[$];
    logic [PN_W-1:0] t;
    env.phase_name = "il_xpn_state: receive sideband PN[63:32] set";
    t = 64'h3_0000_0010;
    set_rx(cx, t, 32'd16, 1'b1);
    bad.push_back(hi_set(32'h0000_0003, t));
    alone(bad[0]);
    bad.push_back(hi_set(32'hFFFF_FFFF, t + 64'd1));
    alone(bad[1]);
    bad.push_back(hi_set(32'h0000_0002, t + 64'd2));
    alone(bad[2]);
    // Between good frames, back to back: no state change by the refused ones.
    fs.push_back(xrx(cx, t, 1'b0, "before the refused frames"));
    bad.push_back(hi_set(32'h8000_0000, t + 64'd2));
    fs.push_back(bad[3]);
    fs.push_back(xrx(cx, t + 64'd1, 1'b0, "between the refused frames"));
    bad.push_back(hi_set(32'h0000_0001, t + 64'd3));
    fs.push_back(bad[4]);
    fs.push_back(xrx(cx, t + 64'd2, 1'b0, "after the refused frames"));
    burst(fs);
    phase_end("receive sideband PN[63:32] set", '{cx});
    foreach (bad[i]) check_zeroed(bad[i]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Installs: XPN flag and salt
  // ---------------------------------------------------------------------------------------
  task phase_reinstall();
    jice_il_frame   f;
    jice_il_frame   fs     [$];
    jice_ctx_info_t cxi;
    bytes_t         iv_exp;
    env.phase_name = "il_xpn_state: XPN flag on installs";
    env.install_xpn(cy, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    expect_flag(cy, 1'b1, "after an XPN install");
    env.il_seq.set_attrs(cy, {$urandom, $urandom}, 64'h1_2345_0000, PN_MAX, 64'h1_2345_0100, 32'd8,
                         1'b1);
    fs.push_back(tx_pn_rule(cy, 64'h1_2345_0001, "XPN install"));
    fs.push_back(xrx(cy, 64'h1_2345_0100, 1'b0, "XPN install"));
    fs.push_back(tx_pn_rule(cy, 64'h1_2345_0002, "XPN install"));
    burst(fs);
    phase_end("XPN install", '{cy});
    // The same context without XPN: flag clear, salt zero, SCI-based IV and 32-bit rules
    // (the attributes are kept by the install, so the PNs are set below 2^32 first).
    env.install(cy, cfg.rand_ks(), jice_ctx_table::rand_key());
    expect_flag(cy, 1'b0, "after an install without XPN");
    set_tx(cy, 64'd100, PN_MAX);
    set_rx(cy, 64'd200, 32'd8, 1'b1);
    f = tx_pn_rule(cy, 64'd101, "after the install without XPN");
    cxi = env.ctxs.get(cy);
    iv_exp = jice_macsec_ref::iv(env.il_seq.attr(cy).sci, 64'd101);
    if (cxi.state.xpn || cxi.salt != '0 || !same_bytes(f.pred[0].iv_used, iv_exp)) begin
      jice_tb_log::error({
                         "test construction: the frame after the install without XPN is not ",
                         "predicted with the SCI-based IV"
                         });
    end
    fs = {};
    fs.push_back(f);
    fs.push_back(nrx(cy, 64'd200, "after the install without XPN"));
    fs.push_back(tx_pn_rule(cy, 64'h1_0000_0001, "after the install without XPN, above 2^32-1"));
    fs.push_back(nrx(cy, 64'h1_0000_0001, "after the install without XPN, above 2^32-1"));
    fs.push_back(tx_pn_rule(cy, 64'd102, "after the install without XPN"));
    burst(fs);
    phase_end("install without XPN", '{cy});
    // XPN again with a new salt: frames under the new SSCI and salt.
    env.install_xpn(cy, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    expect_flag(cy, 1'b1, "after a second XPN install");
    fs = {};
    fs.push_back(tx_pn_rule(cy, 64'h2_0000_0000, "second XPN install"));
    fs.push_back(xrx(cy, 64'd201, 1'b0, "second XPN install"));
    fs.push_back(tx_pn_rule(cy, 64'h2_0000_0001, "second XPN install"));
    burst(fs);
    phase_end("second XPN install", '{cy});
  endtask

  // ---------------------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------------------
  virtual task body();
    logic [PN32_W-1:0] k;
    env.phase_name = "il_xpn_state: set-up";
    il_start();
    cx = cfg.num_ctx - 1;
    cn = 1;
    cy = cfg.num_ctx / 2;
    env.install_xpn(cx, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install(cn, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, PN_MAX, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(cn, {$urandom, $urandom}, 64'd0, PN_MAX, 64'd1, 32'd0, 1'b1);
    expect_flag(cx, 1'b1, "after the XPN install");
    expect_flag(cn, 1'b0, "after the install without XPN");
    k = 32'($urandom_range(32'h7FFF_FFFF, 2));
    phase_recovery_alone(32'd1);
    phase_recovery_alone(k);
    phase_recovery_alone(32'hFFFF_FFFE);
    phase_boundary_burst({k, 32'h0}, "k * 2^32");
    phase_boundary_burst({k, 32'h0} + P31, "k * 2^32 + 2^31");
    phase_boundary_burst(P32, "2^32");
    phase_replay(k);
    phase_exhaustion();
    phase_threshold();
    phase_saturation();
    phase_interleave();
    phase_sideband_hi();
    phase_reinstall();
    il_expect(390);
    expect_verdicts('{ST_OK, ST_PN_INVALID, ST_REPLAY, ST_AUTH_FAIL});
    if (env.il_sb.n_xpn < 300) begin
      jice_tb_log::error($sformatf("only %0d frames of XPN contexts checked", env.il_sb.n_xpn));
    end
  endtask

endclass : jice_test_il_xpn_state
