// jice_test_il_base: base of the inline tests top_il_state, top_il_errors, top_il_keys and
//                    top_il_reset, on the inline environment (env.il_seq builds and predicts
//                    frames with jice_macsec_ref in arrival order, env.il_sb checks them).
// Function: il_start() enables the port; tx() and rx() build a frame of a context with the
//           sequence's prediction, intend() (of jice_test_base) checks that the model gives
//           the status the test is written for (so that a phase meant to show a verdict
//           cannot pass without it), expect_verdicts() that verdicts occurred; raise_place()
//           finds the places of a next-PN raise that explain a round of frames;
//           submit_all() sends frames through the sequence's driver (random gaps), burst()
//           sends them at one beat per cycle (TVALID held high from the first beat of the
//           first frame to the last beat of the last, but for the idle cycles a frame's gap
//           asks before it) and registers them with the scoreboard; phase_end() waits for
//           every frame and for STATUS.IDLE, then checks the statistics, the PN event FIFO and
//           the attributes of the contexts given; xpn_rx() builds a receive frame of an
//           XPN context with the verdict and the recovered PN that xpn_intend() works out
//           from the rule of the specification (PN recovery, replay check, RX_EXH) and
//           checks that the model gives them;
//           reset_watch() reports TVALID of the egress or TREADY of the ingress high while
//           the core reset is asserted. link_cycle() converts a key-driver cycle to the
//           stream links' cycle count, on which the frames' times are.
class jice_test_il_base extends jice_test_key_base;

  longint signed key_to_link;
  bit            watch_on;

  function new(string n, jice_env e);
    super.new(n, e);
    watch_on = 1'b0;
  endfunction

  task il_start(int unsigned gap_max = 4);
    env.il_seq.enable(1'b1);
    env.il_seq.gap_min    = 0;
    env.il_seq.gap_max    = gap_max;
    env.axis_m.valid_rate = 90;
    env.axis_s.ready_rate = 100;
    @(negedge env.ctl.clk);
    key_to_link = longint'(env.axis_m.vif.cycle) - longint'(env.key.cyc);
  endtask

  function longint unsigned link_cycle(longint unsigned key_cyc);
    return longint'(key_cyc) + key_to_link;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------
  function jice_il_frame tx(int unsigned c, logic [PN_W-1:0] pn, int unsigned sec,
                            ms_mode_e mode = MS_CONF, int unsigned ofs = 0, int unsigned aad = 28,
                            string name = "");
    return env.il_seq.frame(c, DIR_ENC, mode, ofs, aad, sec, pn, jice_il_gen::FORGE_NONE, name);
  endfunction

  function jice_il_frame rx(int unsigned c, logic [PN_W-1:0] pn, int unsigned sec,
                            ms_mode_e mode = MS_CONF, int unsigned ofs = 0, int unsigned aad = 28,
                            int unsigned forge = jice_il_gen::FORGE_NONE, string name = "");
    return env.il_seq.frame(c, DIR_DEC, mode, ofs, aad, sec, pn, forge, name);
  endfunction

  static function ms_mode_e pick_mode();
    return ms_mode_e'($urandom_range(3, 1));
  endfunction

  static function int unsigned rand_aad();
    return ($urandom_range(1, 0) == 1) ? 28 : 20;
  endfunction

  // A random secure-data length: mostly 1..32 bytes, a quarter 33..100.
  static function int unsigned sec_len();
    return ($urandom_range(3, 0) == 0) ? $urandom_range(100, 33) : $urandom_range(32, 1);
  endfunction

  // Attribute window writes of one context (CTX_WMASK bits of "Registers", "Context
  // attribute window"): the receive fields, or the transmit PN and its threshold.
  localparam logic [5:0] M_TX = 6'h06;  // TX_PN, PN_THR
  localparam logic [5:0] M_RX = 6'h38;  // RX_PN, WINDOW, REPLAY
  localparam logic [PN_W-1:0] P31 = 64'h8000_0000;  // 2^31

  task set_rx(int unsigned c, logic [PN_W-1:0] next_pn, logic [WINDOW_W-1:0] win, bit en);
    ctx_state_t st;
    st            = '0;
    st.rx_next_pn = next_pn;
    st.replay_win = win;
    st.replay_en  = en;
    env.il_seq.write_sel(c, st, M_RX);
  endtask

  // A transmit frame of context c with PN pn: passes when pn is not 0, above the last
  // transmitted PN and (32-bit PN context) below 2^32, else PN_INVALID.
  function jice_il_frame tx_pn_rule(int unsigned c, logic [PN_W-1:0] pn, string name);
    jice_il_frame f;
    bit           ok;
    ok = (pn != '0) && (pn > env.il_seq.attr(c).tx_pn) &&
        (env.ctxs.is_xpn(c) || pn < 64'h1_0000_0000);
    f = tx(
        c,
        pn,
        sec_len(),
        pick_mode(),
        $urandom_range(
            40, 0
        ),
        rand_aad(),
        $sformatf(
            "%s, PN %h", name, pn)
    );
    intend(f, ok ? ST_OK : ST_PN_INVALID);
    return f;
  endfunction

  task set_tx(int unsigned c, logic [PN_W-1:0] last_pn, logic [PN_W-1:0] thr);
    ctx_state_t st;
    st           = '0;
    st.tx_pn     = last_pn;
    st.pn_thresh = thr;
    env.il_seq.write_sel(c, st, M_TX);
  endtask

  // ---------------------------------------------------------------------------------------
  // XPN receive rule, written here from the specification ("Memory and record formats",
  // packet-number rules of XPN contexts; IEEE Std 802.1AE-2018, 10.6.2)
  // ---------------------------------------------------------------------------------------
  static function logic [PN_W-1:0] xpn_lpn(logic [PN_W-1:0] next_pn, logic [WINDOW_W-1:0] w);
    if (PN_W'(w) >= next_pn) return '0;
    return next_pn - PN_W'(w);
  endfunction

  // PN[63:32] = LPN[63:32] + (LPN[31] AND NOT x[31]) on 32 bits, PN[31:0] = x.
  static function logic [PN_W-1:0] xpn_recover(logic [PN32_W-1:0] x, logic [PN_W-1:0] next_pn,
                                               logic [WINDOW_W-1:0] w);
    logic [  PN_W-1:0] l;
    logic [PN32_W-1:0] hi;
    l  = xpn_lpn(next_pn, w);
    hi = l[PN_W-1:PN32_W] + PN32_W'(l[PN32_W-1] && !x[PN32_W-1]);
    return {hi, x};
  endfunction

  // Verdict of a receive frame of XPN context c protected with PN t (forged: its ICV
  // flipped), from the context as the earlier frames leave it in arrival order: REPLAY with
  // replay protection on when RX_EXH is set or the recovered PN r is below LPN; AUTH_FAIL
  // when r is not t or the frame is forged; else OK.
  function status_e xpn_intend(int unsigned c, logic [PN_W-1:0] t, bit forged,
                               output logic [PN_W-1:0] r);
    ctx_state_t a;
    a = env.il_seq.attr(c);
    r = xpn_recover(t[PN32_W-1:0], a.rx_next_pn, a.replay_win);
    if (a.replay_en && (env.ctxs.rx_exh(c) || r < xpn_lpn(a.rx_next_pn, a.replay_win))) begin
      return ST_REPLAY;
    end
    if (r != t || forged) return ST_AUTH_FAIL;
    return ST_OK;
  endfunction

  // A receive frame of XPN context c protected with PN t, sec bytes of secure data, random
  // mode and offset, a header of aad bytes (random 20 or 28 when negative); the model must
  // give xpn_intend()'s verdict and recovered PN.
  function jice_il_frame xpn_rx(int unsigned c, logic [PN_W-1:0] t, bit forged, int unsigned sec,
                                string name, int aad = -1);
    logic         [PN_W-1:0] r;
    status_e                 st;
    jice_il_frame            f;
    st = xpn_intend(c, t, forged, r);
    f = rx(
        c,
        t,
        sec,
        pick_mode(),
        $urandom_range(
            40, 0
        ),
        (aad < 0) ? rand_aad() : aad,
        forged ? jice_il_gen::FORGE_ICV : jice_il_gen::FORGE_NONE,
        $sformatf(
            "%s, PN %h", name, t)
    );
    intend(f, st);
    if (!f.pred[0].pn_recovered || f.pred[0].pn_full !== r) begin
      jice_tb_log::error($sformatf(
                         "test construction: the model recovers PN %h for %s, the rule gives %h",
                         f.pred[0].pn_full,
                         f.describe(),
                         r
                         ));
    end
    return f;
  endfunction

  function void submit_all(jice_il_frame fs[$]);
    foreach (fs[i]) env.il_seq.submit(fs[i]);
  endfunction

  // Frames back to back at one beat per cycle once the sequence's own driver is idle; a
  // core reset ends the burst (the rest is not sent).
  task burst(jice_il_frame fs[$]);
    virtual jice_tb_axis_if         v;
    int unsigned                    nb;
    int unsigned                    off;
    logic                   [127:0] d;
    logic                   [ 15:0] k;
    v  = env.axis_m.vif;
    nb = cfg.strm_data_w / 8;
    while (env.il_seq.outstanding() > 0) @(posedge env.ctl.clk);
    env.il_seq.used = 1'b1;
    foreach (fs[i]) env.il_sb.expect_frame(fs[i]);
    @(posedge v.clk);
    foreach (fs[i]) begin
      off = 0;
      if (fs[i].gap > 0) begin
        v.tvalid <= 1'b0;
        repeat (fs[i].gap) @(posedge v.clk);
      end
      while (off < fs[i].ingress.size()) begin
        d = '0;
        k = '0;
        for (int unsigned j = 0; j < nb && off + j < fs[i].ingress.size(); j++) begin
          d[8*j+:8] = fs[i].ingress[off+j];
          k[j]      = 1'b1;
        end
        v.tvalid <= 1'b1;
        v.tdata  <= d;
        v.tkeep  <= k;
        v.tlast  <= (off + nb >= fs[i].ingress.size());
        v.tuser  <= (off == 0) ? TUSER_W'(fs[i].sb) : TUSER_W'({$urandom, $urandom, $urandom});
        do begin
          @(posedge v.clk);
          if (v.rst_n !== 1'b1) begin
            v.tvalid <= 1'b0;
            return;
          end
        end while (v.tready !== 1'b1);
        if (off == 0) fs[i].t_in_first = v.cycle;
        fs[i].t_in_last = v.cycle;
        off += nb;
      end
      fs[i].sent = 1'b1;
    end
    v.tvalid <= 1'b0;
    v.tlast  <= 1'b0;
    v.tuser  <= '0;
    if (fs.size() > 0) begin
      jice_tb_log::info($sformatf(
                        "burst of %0d frames: ingress cycles %0d..%0d",
                        fs.size(),
                        fs[0].t_in_first,
                        fs[fs.size()-1].t_in_last
                        ));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Waiting and the register checks
  // ---------------------------------------------------------------------------------------
  // STATUS.IDLE: no job or frame in flight and the PN logs empty.
  task wait_idle(string what, longint unsigned max_cycles = 100_000);
    logic [31:0] v;
    longint unsigned t0;
    t0 = env.ctl.cycle;
    forever begin
      env.regs.rd(REG_STATUS, v);
      if (v[STATUS_IDLE_BIT]) return;
      if (env.ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf("%s: STATUS %h, not idle after %0d cycles", what, v, max_cycles
                           ));
        return;
      end
      repeat (20) @(posedge env.ctl.clk);
    end
  endtask

  task phase_end(string what, int unsigned ctxs[$], bit idle = 1'b1);
    bit ok;
    env.il_seq.wait_done();
    if (idle) wait_idle(what);
    else repeat (300) @(posedge env.ctl.clk);
    env.il_sb.check_stats(what);
    env.il_sb.check_pn_events(what);
    foreach (ctxs[i]) env.il_seq.check_attrs(ctxs[i], what, ok);
  endtask

  // TVALID of the egress and TREADY of the ingress low while rst_ni is low ("Errors and
  // special frames": reset), from the first cycle of the reset; runs while watch_on. The
  // bench drives rst_ni at a falling edge, so the check samples at the rising edges: at the
  // falling edge that asserts it, the design's outputs may not yet have been evaluated.
  task reset_watch();
    int unsigned n;
    watch_on = 1'b1;
    n = 0;
    while (watch_on) begin
      @(posedge env.ctl.clk);
      if (env.ctl.rst_n !== 1'b0) continue;
      n++;
      if (env.axis_s.vif.tvalid !== 1'b0 || env.axis_m.vif.tready !== 1'b0) begin
        jice_tb_log::error($sformatf(
                           "core reset: egress TVALID %b, ingress TREADY %b",
                           env.axis_s.vif.tvalid,
                           env.axis_m.vif.tready
                           ));
      end
    end
    if (n == 0) jice_tb_log::error("reset watch: no cycle of core reset seen");
  endtask

  // ---------------------------------------------------------------------------------------
  // Rounds of receive frames around a next-PN raise
  // ---------------------------------------------------------------------------------------
  // Sets the receive next PN of context c for a round (window w, replay check on) and
  // returns it: 32-bit PNs well inside 1 .. 2^32-1; XPN with LPN in the middle of a 2^31
  // block, so that neither the frames nor the raise move it out.
  task raise_round_rx(int unsigned c, logic [WINDOW_W-1:0] w, output logic [PN_W-1:0] n0);
    if (env.ctxs.is_xpn(c))
      n0 = {32'($urandom), 32'h0} + P31 * 64'($urandom_range(1, 0)) + 64'h2000_0000 + PN_W'(w);
    else n0 = 64'($urandom_range(32'h4000_0000, 32'h0010_0000)) + PN_W'(w);
    set_rx(c, n0, w, 1'b1);
  endtask

  // The places of a raise that explain a round of n frames fs: place k (the raise before
  // frame k; n: after them all) does when the CTX_RX_PN read after the raise (got) and the
  // final RX_PN (rx_fin) are that place's (at_k[k], fin[k]), every frame matched its
  // prediction for that place (index k + 1, 0 for after all) and the port bounds allow it (a
  // frame whose last egress beat came before the CTX_CMD write at t_cmd was before the
  // raise; one whose first ingress beat came after the write's end at t_done, after it).
  // Returns the first such place (-1: none); n_ok counts them.
  function int raise_place(jice_il_frame fs[$], int unsigned n, logic [PN_W-1:0] got,
                           logic [PN_W-1:0] rx_fin, logic [PN_W-1:0] at_k[$],
                           logic [PN_W-1:0] fin[$], longint unsigned t_cmd, longint unsigned t_done,
                           output int unsigned n_ok);
    int k_first;
    k_first = -1;
    n_ok    = 0;
    for (int unsigned k = 0; k <= n; k++) begin
      int pi;
      bit ok;
      ok = (got === at_k[k]) && (rx_fin === fin[k]);
      pi = (k == n) ? 0 : int'(k) + 1;
      foreach (fs[i]) begin
        bit hit;
        hit = 1'b0;
        foreach (fs[i].match_all[j]) if (fs[i].match_all[j] == pi) hit = 1'b1;
        if (!hit) ok = 1'b0;
        if (fs[i].egress != null && fs[i].egress.beat_hs.size() > 0 &&
            fs[i].egress.beat_hs[fs[i].egress.beat_hs.size()-1] < t_cmd && i >= k) begin
          ok = 1'b0;
        end
        if (fs[i].t_in_first > t_done && i < k) ok = 1'b0;
      end
      if (ok) begin
        n_ok++;
        if (k_first < 0) k_first = k;
      end
    end
    return k_first;
  endfunction

  // The prediction indices each frame of fs matched, for messages.
  static function string raise_matches(jice_il_frame fs[$]);
    string s;
    s = "";
    foreach (fs[i]) begin
      s = {s, $sformatf(" [frame %0d matches", i)};
      foreach (fs[i].match_all[j]) s = {s, $sformatf(" %0d", fs[i].match_all[j])};
      s = {s, "]"};
    end
    return s;
  endfunction

  // After a round: the software copy of context c's receive next PN set to v.
  function void set_rx_copy(int unsigned c, logic [PN_W-1:0] v);
    ctx_state_t a;
    a                   = env.il_seq.attr(c);
    a.rx_next_pn        = v;
    env.il_seq.attrs[c] = a;
  endfunction

  // Counts of the checked frames by status (the scoreboard's).
  function longint unsigned n_st(status_e st);
    return env.il_sb.n_status.exists(int'(st)) ? env.il_sb.n_status[int'(st)] : 0;
  endfunction

  // Fails unless every verdict of sts occurred among the checked frames.
  function void expect_verdicts(status_e sts[$]);
    foreach (sts[k]) begin
      if (n_st(sts[k]) == 0) begin
        jice_tb_log::error({"a verdict never occurred: ", env.il_sb.summary()});
        return;
      end
    end
  endfunction

  function void il_expect(int unsigned n_min);
    env.il_expect_checked(n_min);
    if (env.il_sb.n_mismatch != 0) begin
      jice_tb_log::error($sformatf("inline: %0d frames differ from the model", env.il_sb.n_mismatch
                         ));
    end
    jice_tb_log::info(env.il_sb.summary());
  endfunction

endclass : jice_test_il_base
