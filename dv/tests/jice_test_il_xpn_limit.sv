// jice_test_il_xpn_limit: packet numbers of XPN contexts at the end of the 64-bit PN space
//                         ("Memory and record formats", packet-number rules of XPN contexts
//                         and the context state word; registers, "Context attribute
//                         window", CTX_STATUS).
// Function: every frame's egress and status against jice_macsec_ref in arrival order
//           (env.il_sb), each receive verdict and recovered PN also against xpn_intend() (the
//           rule worked out in the test), and after each phase STATUS.IDLE, the statistics,
//           the PN event FIFO, the attributes (RX_PN, RX_PN_HI, TX_PN, TX_PN_HI) and
//           CTX_STATUS.XPN and CTX_STATUS.RX_EXH (bit 7) of the contexts read back:
//           - receive at the limit, for windows 0, 1, 2^32-1 and 2^20, replay protection on
//             and off: a fresh install (RX_EXH clear), next PN 2^64-3, a good frame with PN
//             2^64-2 and one with PN 2^64-1 alone (RX_EXH set, read back), then back to back
//             PN 2^64-1 again, 2^64-2, the window edge, PNs far below (one whose recovery
//             wraps PN[63:32]) and a forged frame: all REPLAY with protection on, verified by
//             their ICV with it off; next PN written lower over APB (RX_EXH kept): REPLAY
//             again with protection on, next PN kept with it off; a re-install clears
//             RX_EXH and frames pass again;
//           - the same with PN 2^64-1 followed directly by frames of the context at one beat
//             per cycle (read before its verdict), and frames of another XPN context between
//             them (not affected);
//           - zeroize clears RX_EXH (CTX_STATUS read back: not valid, RX_EXH clear); after a
//             new install frames pass;
//           - a 32-bit PN context: a receive frame with PN 2^32-1 (next PN 2^32) and with
//             PN 2^64-1 (PN_INVALID) leave RX_EXH clear;
//           - transmit at the limit: last PN 2^64-3, PN 2^64-2 and 2^64-1 pass, then PN
//             2^64-1, 2^64-2, 1, 0 and 2^32 + 5 PN_INVALID with the egress zeroed after the
//             header and a zero ICV (checked byte by byte as well), alone and back to back;
//             transmit of a context whose receive PN is exhausted passes, and receive of a
//             context whose transmit PN is exhausted passes.
class jice_test_il_xpn_limit extends jice_test_il_base;

  localparam logic [PN_W-1:0] P32 = 64'h1_0000_0000;
  localparam logic [PN_W-1:0] PN_MAX = '1;

  int unsigned cx;  // XPN context at the limit
  int unsigned co;  // another XPN context
  int unsigned cn;  // 32-bit PN context
  int unsigned n_exh_set;

  function new(string n, jice_env e);
    super.new(n, e);
    n_exh_set = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Attributes, frames, flags
  // ---------------------------------------------------------------------------------------
  function jice_il_frame xr(int unsigned c, logic [PN_W-1:0] t, bit forged, string name);
    return xpn_rx(c, t, forged, forged ? sec_len() + 8 : sec_len(), name);
  endfunction

  // One frame alone in the engine, then STATUS.IDLE.
  task alone(jice_il_frame f);
    env.il_seq.submit(f);
    env.il_seq.wait_done();
    wait_idle(f.name);
  endtask

  // CTX_STATUS of context c after a READ: VALID, XPN and RX_EXH as given.
  task expect_status(int unsigned c, bit valid, bit xpn, bit exh, string what);
    ctx_state_t st;
    logic [31:0] s;
    env.il_seq.read_attrs(c, st, s);
    if (s[CTXST_VALID_BIT] !== valid || s[jice_il_seq::CTX_STATUS_XPN_BIT] !== xpn ||
        s[jice_il_seq::CTX_STATUS_RX_EXH_BIT] !== exh) begin
      jice_tb_log::error($sformatf(
                         "context %0d %s: CTX_STATUS %h, expected VALID %0d XPN %0d RX_EXH %0d",
                         c,
                         what,
                         s,
                         valid,
                         xpn,
                         exh
                         ));
    end
    if (env.ctxs.rx_exh(c) !== exh && valid) begin
      jice_tb_log::error($sformatf(
                         "test construction: context %0d %s: the model's RX_EXH is %0d, not %0d",
                         c,
                         what,
                         env.ctxs.rx_exh(
                             c
                         ),
                         exh
                         ));
    end
  endtask

  task reinstall(int unsigned c);
    env.install_xpn(c, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
  endtask

  // Egress of a frame failing a check before the crypto: the header, then zeros up to the
  // body's end and on transmit 16 zero bytes (checked from the rule, beside the model).
  function void check_zeroed(jice_il_frame f);
    int unsigned hdr;
    int unsigned n;
    if (f.egress == null) return;
    hdr = int'(f.sb.aad_len);
    n   = f.ingress.size() + (f.is_tx() ? 16 : 0) - (f.is_tx() ? 0 : 16);
    if (f.egress.data.size() != n) begin
      jice_tb_log::error(
          $sformatf("%s: %0d egress bytes, expected %0d", f.describe(), f.egress.data.size(), n));
    end
    foreach (f.egress.data[k]) begin
      if ((k < hdr && k < f.ingress.size() && f.egress.data[k] != f.ingress[k]) ||
          (k >= hdr && f.egress.data[k] != 8'h00)) begin
        jice_tb_log::error($sformatf(
                           "%s: egress byte %0d is %02h, header kept and zeros expected",
                           f.describe(),
                           k,
                           f.egress.data[k]
                           ));
        break;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Receive at the limit
  // ---------------------------------------------------------------------------------------
  // Frames after the receive PN is exhausted, back to back: PN 2^64-1 again, 2^64-2, the
  // window edge, a PN far below, one whose recovery wraps PN[63:32] (PN[31] clear while
  // LPN[31] is set), a PN 2^32 below and a forged frame.
  function void after_limit(ref jice_il_frame fs[$], input logic [WINDOW_W-1:0] w,
                            input string what);
    fs.push_back(xr(cx, PN_MAX, 1'b0, {what, ", PN 2^64-1 again"}));
    fs.push_back(xr(cx, PN_MAX - 64'd1, 1'b0, {what, ", PN 2^64-2"}));
    fs.push_back(xr(cx, PN_MAX - PN_W'(w), 1'b0, {what, ", window edge"}));
    fs.push_back(xr(cx, PN_MAX - 64'h1000, 1'b0, {what, ", far below"}));
    fs.push_back(xr(cx, 64'h5, 1'b0, {what, ", PN[31] clear"}));
    fs.push_back(xr(cx, PN_MAX - P32, 1'b0, {what, ", 2^32 below"}));
    fs.push_back(xr(cx, PN_MAX - 64'd1, 1'b1, {what, ", forged"}));
  endfunction

  // PN 2^64-1 is reached with window w, or for a window of 2^31 or more (whose LPN cannot
  // reach the last 2^31 block of the PN space below next PN 2^64-1, so PN 2^64-1 is never
  // recovered) with window 2 and then w written over APB.
  task phase_rx_limit(logic [WINDOW_W-1:0] w, bit en, bit b2b);
    jice_il_frame fs[$];
    logic [WINDOW_W-1:0] w_reach;
    string what;
    what = $sformatf("receive limit, window %h, replay %0d", w, en);
    if (b2b) what = {what, ", back to back"};
    env.phase_name = {"il_xpn_limit: ", what};
    w_reach = (w >= 32'h8000_0000) ? 32'd2 : w;
    reinstall(cx);
    expect_status(cx, 1'b1, 1'b1, 1'b0, {what, ": after the install"});
    set_rx(cx, PN_MAX - 64'd2, w_reach, en);
    if (!b2b) begin
      alone(xr(cx, PN_MAX - 64'd1, 1'b0, {what, ", PN 2^64-2"}));
      expect_status(cx, 1'b1, 1'b1, 1'b0, {what, ": after PN 2^64-2"});
      alone(xr(cx, PN_MAX, 1'b0, {what, ", PN 2^64-1"}));
      expect_status(cx, 1'b1, 1'b1, 1'b1, {what, ": after PN 2^64-1"});
    end else begin
      // PN 2^64-1 with frames of the context right behind it (read before its verdict),
      // and frames of another XPN context between them.
      fs.push_back(xr(cx, PN_MAX - 64'd1, 1'b0, {what, ", PN 2^64-2"}));
      fs.push_back(xr(cx, PN_MAX, 1'b0, {what, ", PN 2^64-1"}));
      if (w_reach != w) begin
        fs.push_back(xr(cx, PN_MAX, 1'b0, {what, ", PN 2^64-1 again, window 2"}));
        fs.push_back(xr(cx, PN_MAX - 64'd1, 1'b0, {what, ", PN 2^64-2, window 2"}));
        burst(fs);
        phase_end({what, ", window 2"}, '{cx});
        fs = {};
      end
    end
    if (w_reach != w) set_rx(cx, env.il_seq.attr(cx).rx_next_pn, w, en);
    after_limit(fs, w, what);
    if (b2b) begin
      fs.insert(fs.size() - 4, xr(
                co, env.il_seq.attr(co).rx_next_pn, 1'b0, {what, ", other context"}));
      fs.insert(fs.size() - 2, tx_pn_rule(co, env.il_seq.next_tx_pn(co), {what, ", other context"}
                ));
      fs.push_back(tx_pn_rule(cx, env.il_seq.next_tx_pn(cx), {what, ", transmit of the context"}));
    end
    if (!env.ctxs.rx_exh(cx)) begin
      jice_tb_log::error({"test construction: the model does not exhaust the receive PN, ", what});
    end else begin
      n_exh_set++;
    end
    burst(fs);
    phase_end(what, '{cx, co});
    expect_status(cx, 1'b1, 1'b1, 1'b1, {what, ": after the frames"});
    // Next PN written lower over APB: RX_EXH stays.
    set_rx(cx, 64'h1000, w, en);
    expect_status(cx, 1'b1, 1'b1, 1'b1, {what, ": after RX_PN written"});
    fs = {};
    fs.push_back(xr(cx, 64'h1000, 1'b0, {what, ", RX_PN written, at next PN"}));
    fs.push_back(xr(cx, 64'h2000, 1'b0, {what, ", RX_PN written, above"}));
    fs.push_back(xr(cx, 64'h2000, 1'b0, {what, ", RX_PN written, duplicate"}));
    burst(fs);
    phase_end({what, ", next PN written lower"}, '{cx});
    // A re-install clears RX_EXH: frames pass again.
    reinstall(cx);
    expect_status(cx, 1'b1, 1'b1, 1'b0, {what, ": after the re-install"});
    fs = {};
    fs.push_back(xr(cx, env.il_seq.attr(cx).rx_next_pn, 1'b0, {what, ", re-installed"}));
    fs.push_back(xr(cx, env.il_seq.attr(cx).rx_next_pn + 64'd3, 1'b0, {what, ", re-installed"}));
    burst(fs);
    phase_end({what, ", re-installed"}, '{cx});
  endtask

  // Zeroize clears RX_EXH; a new install on the zeroed context (attributes zero) passes.
  task phase_zeroize();
    jice_il_frame fs[$];
    env.phase_name = "il_xpn_limit: zeroize";
    reinstall(cx);
    set_rx(cx, PN_MAX - 64'd1, 32'd2, 1'b1);
    alone(xr(cx, PN_MAX, 1'b0, "zeroize, PN 2^64-1"));
    expect_status(cx, 1'b1, 1'b1, 1'b1, "before the zeroize");
    env.zeroize(cx);
    env.il_seq.zeroized(cx);
    expect_status(cx, 1'b0, 1'b0, 1'b0, "after the zeroize");
    phase_end("zeroize", '{cx});
    reinstall(cx);
    expect_status(cx, 1'b1, 1'b1, 1'b0, "after the install on the zeroed context");
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, PN_MAX, PN_MAX - 64'd8, 32'd4, 1'b1);
    fs.push_back(xr(cx, PN_MAX - 64'd8, 1'b0, "zeroize, installed again"));
    fs.push_back(xr(cx, PN_MAX - 64'd6, 1'b0, "zeroize, installed again"));
    fs.push_back(xr(cx, PN_MAX - 64'd7, 1'b0, "zeroize, installed again"));
    burst(fs);
    phase_end("installed after the zeroize", '{cx});
  endtask

  // A 32-bit PN context never sets RX_EXH: PN 2^32-1 exhausts its 32-bit space (next PN
  // 2^32), PN 2^64-1 is PN_INVALID.
  task phase_pn32();
    jice_il_frame fs[$];
    env.phase_name = "il_xpn_limit: 32-bit PN context";
    env.il_seq.set_attrs(cn, {$urandom, $urandom}, 64'd10, PN_MAX, 64'hFFFF_FFF0, 32'd4, 1'b1);
    fs.push_back(rx(
                 cn,
                 64'hFFFF_FFFF,
                 sec_len(),
                 pick_mode(),
                 0,
                 rand_aad(),
                 jice_il_gen::FORGE_NONE,
                 "32-bit, PN 2^32-1"
                 ));
    intend(fs[0], ST_OK);
    fs.push_back(rx(
                 cn,
                 PN_MAX,
                 sec_len(),
                 pick_mode(),
                 0,
                 rand_aad(),
                 jice_il_gen::FORGE_NONE,
                 "32-bit, PN 2^64-1"
                 ));
    intend(fs[1], ST_PN_INVALID);
    fs.push_back(rx(
                 cn,
                 64'hFFFF_FFF8,
                 sec_len(),
                 pick_mode(),
                 0,
                 rand_aad(),
                 jice_il_gen::FORGE_NONE,
                 "32-bit, below 2^32 after it"
                 ));
    intend(fs[2], ST_REPLAY);
    burst(fs);
    phase_end("32-bit PN context", '{cn});
    expect_status(cn, 1'b1, 1'b0, 1'b0, "32-bit PN context after PN 2^32-1");
    check_zeroed(fs[1]);
  endtask

  // ---------------------------------------------------------------------------------------
  // Transmit at the limit
  // ---------------------------------------------------------------------------------------
  task phase_tx_limit(bit b2b);
    jice_il_frame fs[$];
    jice_il_frame bad[$];
    logic [PN_W-1:0] pns[$];
    string what;
    if (b2b) what = "transmit limit, back to back";
    else what = "transmit limit, one at a time";
    env.phase_name = {"il_xpn_limit: ", what};
    set_tx(cx, PN_MAX - 64'd2, PN_MAX);
    pns = '{PN_MAX - 64'd1, PN_MAX, PN_MAX, PN_MAX - 64'd1, 64'd1, 64'd0, P32 + 64'd5};
    foreach (pns[i]) begin
      fs.push_back(tx_pn_rule(cx, pns[i], what));
      if (i >= 2) bad.push_back(fs[i]);
    end
    // The receive side of the context is not affected by the transmit exhaustion.
    fs.push_back(xr(cx, env.il_seq.attr(cx).rx_next_pn, 1'b0, {what, ", receive"}));
    if (b2b) burst(fs);
    else foreach (fs[i]) alone(fs[i]);
    phase_end(what, '{cx});
    foreach (bad[i]) check_zeroed(bad[i]);
    if (env.il_seq.attr(cx).tx_pn != PN_MAX) begin
      jice_tb_log::error($sformatf(
                         "the model gives last PN %h after PN 2^64-1", env.il_seq.attr(cx).tx_pn));
    end
  endtask

  // Transmit of a context whose receive PN is exhausted passes.
  task phase_tx_with_rx_exh();
    jice_il_frame fs[$];
    env.phase_name = "il_xpn_limit: transmit with RX_EXH set";
    reinstall(cx);
    set_tx(cx, 64'h7_0000_0000, PN_MAX);
    set_rx(cx, PN_MAX, 32'd0, 1'b1);
    fs.push_back(xr(cx, PN_MAX, 1'b0, "transmit with RX_EXH, receive PN 2^64-1"));
    fs.push_back(tx_pn_rule(cx, 64'h7_0000_0001, "transmit with RX_EXH"));
    fs.push_back(xr(cx, PN_MAX, 1'b0, "transmit with RX_EXH, receive again"));
    fs.push_back(tx_pn_rule(cx, 64'h7_0000_0002, "transmit with RX_EXH"));
    burst(fs);
    phase_end("transmit with RX_EXH set", '{cx});
    expect_status(cx, 1'b1, 1'b1, 1'b1, "transmit with RX_EXH set");
  endtask

  // ---------------------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------------------
  virtual task body();
    logic [WINDOW_W-1:0] ws[$];
    env.phase_name = "il_xpn_limit: set-up";
    il_start();
    cx = cfg.num_ctx - 1;
    co = cfg.num_ctx - 3;
    cn = 3;
    env.install_xpn(cx, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install_xpn(co, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install(cn, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, PN_MAX, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(co, {$urandom, $urandom}, 64'h9_0000_0000, PN_MAX, 64'h9_0000_0100, 32'd16,
                         1'b1);
    ws = '{32'd0, 32'd1, 32'hFFFF_FFFF, 32'h0010_0000};
    foreach (ws[i]) begin
      phase_rx_limit(ws[i], 1'b1, 1'b0);
      phase_rx_limit(ws[i], 1'b0, 1'b0);
      phase_rx_limit(ws[i], 1'b1, 1'b1);
      phase_rx_limit(ws[i], 1'b0, 1'b1);
    end
    phase_zeroize();
    phase_pn32();
    phase_tx_limit(1'b0);
    phase_tx_limit(1'b1);
    phase_tx_with_rx_exh();
    il_expect(250);
    if (n_exh_set != 4 * ws.size()) begin
      jice_tb_log::error(
          $sformatf(
          "the receive PN was exhausted in %0d phases, %0d intended", n_exh_set, 4 * ws.size()));
    end
    expect_verdicts('{ST_OK, ST_REPLAY, ST_AUTH_FAIL, ST_PN_INVALID});
  endtask

endclass : jice_test_il_xpn_limit
