// jice_il_seq: inline frame sequence of the top-level bench (software and the MAC of the
//              inline port).
// Function: keeps the MACsec attributes of every context as software set them and as the
//           frames moved them, in arrival order (attrs[]: SCI, last transmitted PN, PN
//           threshold, receive next PN, replay window and enable; zero after reset and
//           zeroize, kept by an install); writes and reads them through the context attribute
//           window (the three PNs as 64-bit low/_HI register pairs; attrs_equal() compares a
//           read with attrs[], check_attrs() also CTX_STATUS.XPN and CTX_STATUS.RX_EXH, the
//           latter kept in jice_ctx_table as the frames set it); builds frames and
//           predicts each with jice_macsec_ref from the context as it will be when the frame
//           arrives (key, key size, policy, XPN flag and salt word from jice_ctx_table,
//           attributes from attrs[]), then applies the frame's state change; a receive frame
//           of an XPN context is protected with its 64-bit PN and carries the low 32 bits in
//           the sideband (frame_pn() sets the sideband PN apart);
//           drives the submitted frames in order through jice_axis_master with
//           gap_min..gap_max idle cycles between frames (or the frame's own gap), recording
//           their ingress times; sets and clears CTRL.INLINE_EN.
// Usage:    env.il_seq.enable(1); env.il_seq.set_attrs(c, ...); f = env.il_seq.frame(c, dir,
//           mode, ofs, aad_len, sec_len, pn); env.il_seq.submit(f); ... env.il_seq.wait_done();
//           the scoreboard (env.il_sb) checks each frame; env.il_final_checks() (called by
//           env.final_checks() once a frame was submitted) checks statistics, PN events and
//           the attributes read back. build() takes a frame made elsewhere; add more
//           predictions to a frame (jice_il_frame.add_pred) before submit() when its context
//           may change under it, and then call set_state() with the state the test decides.
//           raise_rx_pn() makes a receive next-PN raise over APB (CTX_CMD RAISE; or
//           raise_load() then raise_go() to time the command write alone) and raise_attr()
//           applies one to attrs[] at the current point of the frame order.
class jice_il_seq;

  jice_tb_cfg            cfg;
  virtual jice_tb_ctl_if ctl;
  jice_reg_seq           regs;
  jice_axis_master       drv;
  jice_axis_slave        mon;
  jice_il_scoreboard     sb;
  jice_ctx_table         ctxs;
  jice_il_gen            gen;
  ctx_state_t            attrs[int unsigned];
  jice_il_frame          pending             [$];
  semaphore              win_lock;
  int unsigned           next_id;
  int unsigned           gap_min;
  int unsigned           gap_max;
  bit                    used;
  bit                    driving;
  bit                    hold;
  longint unsigned       n_sent;
  // traffic(): stops when bg_stop is set; n_bg counts its frames.
  bit                    bg_stop;
  int unsigned           n_bg;

  localparam logic [5:0] WMASK_ALL = 6'b11_1111;
  // CTX_STATUS[6]: the context's XPN flag after a READ command (registers, "Context
  // attribute window").
  localparam int unsigned CTX_STATUS_XPN_BIT = 6;
  // CTX_STATUS[7]: RX_EXH, the receive PN of the XPN context is exhausted (a good receive
  // frame with PN 2^64-1 since the last install or zeroize).
  localparam int unsigned CTX_STATUS_RX_EXH_BIT = 7;

  function new(jice_tb_cfg c, virtual jice_tb_ctl_if v, jice_reg_seq r, jice_axis_master m,
               jice_axis_slave s, jice_il_scoreboard b, jice_ctx_table t);
    cfg      = c;
    ctl      = v;
    regs     = r;
    drv      = m;
    mon      = s;
    sb       = b;
    ctxs     = t;
    gen      = new(c);
    win_lock = new(1);
    next_id  = 1;
    gap_min  = 0;
    gap_max  = 8;
    used     = 1'b0;
    driving  = 1'b0;
    hold     = 1'b0;
    n_sent   = 0;
    bg_stop  = 1'b0;
    n_bg     = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Port enable and context attributes
  // ---------------------------------------------------------------------------------------
  task enable(bit en);
    logic [31:0] v;
    used            = 1'b1;
    mon.expect_idle = 1'b0;
    regs.rd(REG_CTRL, v);
    v[CTRL_INLINE_EN_BIT] = en;
    regs.wr(REG_CTRL, v);
  endtask

  function ctx_state_t attr(int unsigned c);
    if (attrs.exists(c)) return attrs[c];
    return '0;
  endfunction

  // Context c as a frame arriving now meets it (RX_EXH from jice_ctx_table, the
  // attributes from attrs[]).
  function jice_ctx_info_t ctx_info(int unsigned c);
    jice_ctx_info_t x;
    ctx_state_t     a;
    x                  = ctxs.get(c);
    a                  = attr(c);
    x.state.sci        = a.sci;
    x.state.tx_pn      = a.tx_pn;
    x.state.pn_thresh  = a.pn_thresh;
    x.state.rx_next_pn = a.rx_next_pn;
    x.state.replay_win = a.replay_win;
    x.state.replay_en  = a.replay_en;
    return x;
  endfunction

  // A zeroize of c (attributes zero) and a core reset or zeroize-all (every one zero).
  function void zeroized(int unsigned c);
    attrs.delete(c);
  endfunction

  function void clear();
    attrs.delete();
  endfunction

  // Writes the attributes of wmask (CTX_WMASK bit order: SCI, TX_PN, PN_THR, RX_PN, WINDOW,
  // REPLAY) from st into context c through the window, and into attrs[c].
  task write_attrs(int unsigned c, ctx_state_t st, logic [5:0] wmask = WMASK_ALL);
    write_window(c, st, wmask, WMASK_ALL);
  endtask

  // As write_attrs(), but writing only the registers of the fields in wmask before the
  // command (the others keep what an earlier access left in them, which the mask ignores).
  task write_sel(int unsigned c, ctx_state_t st, logic [5:0] wmask);
    write_window(c, st, wmask, wmask);
  endtask

  // The window's registers of the fields in reg_mask written from st, then CTX_WMASK with
  // wmask and the WRITE command; attrs[c] takes the fields of wmask.
  task write_window(int unsigned c, ctx_state_t st, logic [5:0] wmask, logic [5:0] reg_mask);
    ctx_state_t a;
    win_lock.get(1);
    regs.wr(REG_CTX_SEL, 32'(c));
    if (reg_mask[CTXW_SCI_BIT]) begin
      regs.wr(REG_CTX_SCI_LO, st.sci[31:0]);
      regs.wr(REG_CTX_SCI_HI, st.sci[63:32]);
    end
    if (reg_mask[CTXW_TX_PN_BIT]) begin
      regs.wr(REG_CTX_TX_PN, st.tx_pn[31:0]);
      regs.wr(REG_CTX_TX_PN_HI, st.tx_pn[63:32]);
    end
    if (reg_mask[CTXW_PN_THR_BIT]) begin
      regs.wr(REG_CTX_PN_THR, st.pn_thresh[31:0]);
      regs.wr(REG_CTX_PN_THR_HI, st.pn_thresh[63:32]);
    end
    if (reg_mask[CTXW_RX_PN_BIT]) begin
      regs.wr(REG_CTX_RX_PN, st.rx_next_pn[31:0]);
      regs.wr(REG_CTX_RX_PN_HI, st.rx_next_pn[63:32]);
    end
    if (reg_mask[CTXW_WINDOW_BIT]) regs.wr(REG_CTX_WINDOW, st.replay_win);
    if (reg_mask[CTXW_REPLAY_BIT]) regs.wr(REG_CTX_REPLAY, 32'(st.replay_en));
    regs.wr(REG_CTX_WMASK, 32'(wmask));
    regs.wr(REG_CTX_CMD, 32'h1 << CTXCMD_WRITE_BIT);
    win_lock.put(1);
    a = attr(c);
    if (wmask[CTXW_SCI_BIT]) a.sci = st.sci;
    if (wmask[CTXW_TX_PN_BIT]) a.tx_pn = st.tx_pn;
    if (wmask[CTXW_PN_THR_BIT]) a.pn_thresh = st.pn_thresh;
    if (wmask[CTXW_RX_PN_BIT]) a.rx_next_pn = st.rx_next_pn;
    if (wmask[CTXW_WINDOW_BIT]) a.replay_win = st.replay_win;
    if (wmask[CTXW_REPLAY_BIT]) a.replay_en = st.replay_en;
    attrs[c] = a;
  endtask

  task set_attrs(int unsigned c, logic [63:0] sci, logic [PN_W-1:0] tx_pn, logic [PN_W-1:0] pn_thr,
                 logic [PN_W-1:0] rx_next, logic [WINDOW_W-1:0] window, bit replay_en);
    ctx_state_t st;
    st            = '0;
    st.sci        = sci;
    st.tx_pn      = tx_pn;
    st.pn_thresh  = pn_thr;
    st.rx_next_pn = rx_next;
    st.replay_win = window;
    st.replay_en  = replay_en;
    write_attrs(c, st);
  endtask

  // Receive next-PN raise of context c to w ("Registers", "Receive next PN raise"): writes
  // CTX_RX_PN and CTX_RX_PN_HI, then CTX_CMD with RAISE alone, and reads the two registers,
  // which then hold the next PN after the raise (next); t_cmd and t_done are the stream
  // link's cycle counts just before the CTX_CMD write starts and just after it completed
  // (the raise's cycle P lies between). attrs[] is not changed: the caller places the raise
  // in the frame order (raise_attr()) once it knows where it fell.
  task raise_rx_pn(int unsigned c, logic [PN_W-1:0] w, output logic [PN_W-1:0] next,
                   output longint unsigned t_cmd, output longint unsigned t_done);
    raise_load(c, w);
    raise_go(next, t_cmd, t_done);
  endtask

  // The two halves of raise_rx_pn(), for a test that times the CTX_CMD write alone: the
  // window is held (win_lock) from raise_load() to the end of raise_go().
  task raise_load(int unsigned c, logic [PN_W-1:0] w);
    win_lock.get(1);
    regs.wr(REG_CTX_SEL, 32'(c));
    regs.wr(REG_CTX_RX_PN, w[31:0]);
    regs.wr(REG_CTX_RX_PN_HI, w[63:32]);
  endtask

  task raise_go(output logic [PN_W-1:0] next, output longint unsigned t_cmd,
                output longint unsigned t_done);
    logic [31:0] lo;
    logic [31:0] hi;
    t_cmd = drv.vif.cycle;
    regs.wr(REG_CTX_CMD, 32'h1 << CTXCMD_RAISE_BIT);
    t_done = drv.vif.cycle;
    regs.rd(REG_CTX_RX_PN, lo);
    regs.rd(REG_CTX_RX_PN_HI, hi);
    win_lock.put(1);
    next = {hi, lo};
  endtask

  // The raise of context c to w placed at this point of the frame order: next PN =
  // max(next PN, w) unless RX_EXH is set (jice_macsec_ref::raise()).
  function void raise_attr(int unsigned c, logic [PN_W-1:0] w);
    ctx_state_t a;
    a = attr(c);
    if (!ctxs.rx_exh(c) && w > a.rx_next_pn) a.rx_next_pn = w;
    attrs[c] = a;
  endfunction

  // Reads the attributes of context c through the window (READ command, then the ten
  // attribute registers); status is CTX_STATUS.
  task read_attrs(int unsigned c, output ctx_state_t st, output logic [31:0] status);
    logic [31:0] lo;
    logic [31:0] hi;
    st = '0;
    win_lock.get(1);
    regs.wr(REG_CTX_SEL, 32'(c));
    regs.wr(REG_CTX_CMD, 32'h1 << CTXCMD_READ_BIT);
    regs.rd(REG_CTX_STATUS, status);
    regs.rd(REG_CTX_SCI_LO, lo);
    regs.rd(REG_CTX_SCI_HI, hi);
    st.sci = {hi, lo};
    regs.rd(REG_CTX_TX_PN, lo);
    regs.rd(REG_CTX_TX_PN_HI, hi);
    st.tx_pn = {hi, lo};
    regs.rd(REG_CTX_PN_THR, lo);
    regs.rd(REG_CTX_PN_THR_HI, hi);
    st.pn_thresh = {hi, lo};
    regs.rd(REG_CTX_RX_PN, lo);
    regs.rd(REG_CTX_RX_PN_HI, hi);
    st.rx_next_pn = {hi, lo};
    regs.rd(REG_CTX_WINDOW, lo);
    st.replay_win = lo;
    regs.rd(REG_CTX_REPLAY, lo);
    st.replay_en = lo[0];
    win_lock.put(1);
  endtask

  // Compares the attributes read back from context c with attrs[c], CTX_STATUS.XPN with
  // the XPN flag of the context's last install (clear for a context not installed or
  // zeroized) and CTX_STATUS.RX_EXH with the model's; call with none of its frames in
  // flight. Returns 1 when they agree.
  task check_attrs(int unsigned c, string what, output bit ok);
    ctx_state_t got;
    logic [31:0] st;
    read_attrs(c, got, st);
    ok = attrs_equal(c, got, what);
    if (st[CTX_STATUS_RX_EXH_BIT] !== ctxs.rx_exh(c)) begin
      jice_tb_log::error($sformatf(
                         "context %0d %s: CTX_STATUS %h, RX_EXH bit %0d expected %0d",
                         c,
                         what,
                         st,
                         CTX_STATUS_RX_EXH_BIT,
                         ctxs.rx_exh(
                             c
                         )
                         ));
      ok = 1'b0;
    end
    if (st[CTX_STATUS_XPN_BIT] !== ctxs.is_xpn(c)) begin
      jice_tb_log::error($sformatf(
                         "context %0d %s: CTX_STATUS %h, XPN bit %0d expected %0d",
                         c,
                         what,
                         st,
                         CTX_STATUS_XPN_BIT,
                         ctxs.is_xpn(
                             c
                         )
                         ));
      ok = 1'b0;
    end
  endtask

  // Compares attributes read from context c (read_attrs) with attrs[c]; reports a mismatch.
  function bit attrs_equal(int unsigned c, ctx_state_t got, string what);
    ctx_state_t exp;
    exp = attr(c);
    if (got.sci === exp.sci && got.tx_pn === exp.tx_pn && got.pn_thresh === exp.pn_thresh &&
        got.rx_next_pn === exp.rx_next_pn && got.replay_win === exp.replay_win &&
        got.replay_en === exp.replay_en) begin
      return 1'b1;
    end
    jice_tb_log::error($sformatf(
                       {
                         "context %0d attributes %s: read SCI %h TX_PN %h PN_THR %h RX_PN %h ",
                         "WINDOW %h REPLAY %0d, expected SCI %h TX_PN %h PN_THR %h RX_PN %h ",
                         "WINDOW %h REPLAY %0d"
                       },
                       c,
                       what,
                       got.sci,
                       got.tx_pn,
                       got.pn_thresh,
                       got.rx_next_pn,
                       got.replay_win,
                       got.replay_en,
                       exp.sci,
                       exp.tx_pn,
                       exp.pn_thresh,
                       exp.rx_next_pn,
                       exp.replay_win,
                       exp.replay_en
                       ));
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Frames
  // ---------------------------------------------------------------------------------------
  // A frame from its bytes and sideband word, predicted from the context as it will be at
  // the frame's arrival (after every frame built before it); the context's attributes then
  // take the frame's state change.
  function jice_il_frame build(bytes_t ingress, il_sideband_t s, string name = "");
    jice_il_frame   f;
    jice_macsec_ref m;
    f = new(next_id, name, ingress, s);
    next_id++;
    m = f.add_pred(ctx_info(int'(s.ctx)), cfg.eng());
    if (m.state_changed) set_state(int'(s.ctx), m.state);
    return f;
  endfunction

  // Sets the PN fields a frame changed (transmit PN, receive next PN) of context c, and its
  // RX_EXH flag (in jice_ctx_table).
  function void set_state(int unsigned c, ctx_state_t st);
    ctx_state_t a;
    a            = attr(c);
    a.tx_pn      = st.tx_pn;
    a.rx_next_pn = st.rx_next_pn;
    attrs[c]     = a;
    ctxs.set_rx_exh(c, jice_macsec_ref::rx_exh(st));
  endfunction

  // A frame of context c: header of aad_len bytes (SecTAG with the context's SCI for 28, as
  // the transmitter sends it), sec_len bytes of secure data; a receive frame is protected
  // with the context's key, SCI (XPN: SSCI and salt) and the PN first (then optionally
  // forged, jice_il_gen FORGE_*). The sideband carries conf_ofs in every mode (ignored but
  // in mode 3). pn is the frame's PN: the sideband's PN, except on a receive frame of an XPN
  // context, where pn is the 64-bit PN of the transmitter and the sideband carries its low
  // 32 bits (the SecTAG PN), as a MAC passes it.
  function jice_il_frame frame(int unsigned c, dir_e dir, ms_mode_e mode, int unsigned ofs,
                               int unsigned aad_len, int unsigned sec_len, logic [PN_W-1:0] pn,
                               int unsigned forge = 0, string name = "");
    logic [PN_W-1:0] sb_pn;
    sb_pn = pn;
    if (dir == DIR_DEC && ctxs.is_xpn(c)) sb_pn = {{(PN_W - PN32_W) {1'b0}}, pn[PN32_W-1:0]};
    return frame_pn(c, dir, mode, ofs, aad_len, sec_len, pn, sb_pn, forge, name);
  endfunction

  // As frame(), with the sideband PN given apart from the transmitter's PN (pn): a receive
  // frame of an XPN context protected with pn whose sideband carries sb_pn, such as one
  // with PN[63:32] set.
  function jice_il_frame frame_pn(int unsigned c, dir_e dir, ms_mode_e mode, int unsigned ofs,
                                  int unsigned aad_len, int unsigned sec_len, logic [PN_W-1:0] pn,
                                  logic [PN_W-1:0] sb_pn, int unsigned forge = 0, string name = "");
    bytes_t         clear;
    bytes_t         ing;
    il_sideband_t   s;
    jice_ctx_info_t cx;
    cx    = ctx_info(c);
    s     = jice_il_gen::sideband(c, sb_pn, aad_len, mode, ofs, dir);
    clear = jice_il_gen::clear_frame(aad_len, sec_len, cx.state.sci, pn, mode >= MS_CONF);
    ing   = clear;
    if (dir == DIR_DEC && mode != MS_BYPASS) begin
      ing = gen.protect(clear, s, cx, cx.state.xpn ? pn : '0);
      ing = jice_il_gen::forge(ing, forge, aad_len);
    end
    if (name == "") begin
      name =
          $sformatf("%s-%s-%0d-%0d", (dir == DIR_ENC) ? "tx" : "rx", mode.name(), aad_len, sec_len);
    end
    return build(ing, s, name);
  endfunction

  // The next transmit PN of context c in arrival order (the last transmitted PN + 1).
  function logic [PN_W-1:0] next_tx_pn(int unsigned c);
    return attr(c).tx_pn + PN_W'(1);
  endfunction

  // A frame of context c with the PN the context takes next (transmit: the next transmit PN;
  // receive: the receive next PN), a random protection mode other than bypass, an offset of
  // 0..max_ofs bytes, the 28-byte header with SecTAG and SCI and 1..max_sec bytes of secure
  // data.
  function jice_il_frame next_frame(int unsigned c, dir_e dir, int unsigned max_ofs,
                                    int unsigned max_sec, string name);
    logic [PN_W-1:0] pn;
    pn = (dir == DIR_ENC) ? next_tx_pn(c) : attr(c).rx_next_pn;
    return frame(
        c,
        dir,
        ms_mode_e'($urandom_range(
            3, 1
        )),
        $urandom_range(
            max_ofs, 0
        ),
        28,
        $urandom_range(
            max_sec, 1
        ),
        pn,
        jice_il_gen::FORGE_NONE,
        name
    );
  endfunction

  // n frames of next_frame() on XPN context c (offsets up to 30 bytes, secure data up to 200
  // bytes), transmit and receive in turn, after new random attributes (SCI; last transmitted
  // and receive next PN with the upper word in 1..2^16-1; window 16, replay check on): each
  // must pass in the model with a 12-byte IV (test construction). Submitted; returned in fs.
  task xpn_frames(int unsigned c, int unsigned n, string name, output jice_il_frame fs[$]);
    jice_il_frame f;
    // SCI, last transmitted PN, PN threshold, receive next PN, window, replay check.
    set_attrs(c, {$urandom, $urandom}, {32'($urandom_range(32'hFFFF, 1)), $urandom}, '1, {
              32'($urandom_range(32'hFFFF, 1)), $urandom}, 32'd16, 1'b1);
    fs = {};
    for (int unsigned k = 0; k < n; k++) begin
      f = next_frame(c, (k % 2 == 0) ? DIR_ENC : DIR_DEC, 30, 200, name);
      if (f.pred[0].status != ST_OK || f.pred[0].iv_used.size() != 12) begin
        jice_tb_log::error({"test construction: the model does not pass ", f.describe()});
      end
      submit(f);
      fs.push_back(f);
    end
  endtask

  // Inline traffic beside a test: frames of next_frame() on context c (offsets up to 20
  // bytes, secure data up to 300 bytes), transmit and receive in turn, at most three
  // outstanding, until bg_stop is set; n_bg counts them.
  task traffic(int unsigned c, string name);
    int unsigned k;
    k = 0;
    while (!bg_stop) begin
      if (outstanding() < 3) begin
        submit(next_frame(c, (k % 2 == 0) ? DIR_ENC : DIR_DEC, 20, 300, name));
        n_bg++;
        k++;
      end else begin
        repeat (16) @(posedge ctl.clk);
      end
    end
  endtask

  function void submit(jice_il_frame f);
    used = 1'b1;
    sb.expect_frame(f);
    pending.push_back(f);
  endfunction

  function int unsigned outstanding();
    return pending.size() + (driving ? 1 : 0);
  endfunction

  // Driver: the submitted frames in order, with their gaps, while hold is clear.
  task run();
    jice_il_frame f;
    int unsigned  g;
    forever begin
      while (pending.size() == 0 || hold || ctl.rst_n !== 1'b1) @(posedge ctl.clk);
      f       = pending.pop_front();
      driving = 1'b1;
      g       = (f.gap >= 0) ? f.gap : $urandom_range(gap_max, gap_min);
      repeat (g) @(posedge ctl.clk);
      drv.send(f.ingress, f.sb);
      f.t_in_first = drv.t_first;
      f.t_in_last  = drv.t_last;
      f.sent       = !drv.aborted;
      n_sent++;
      driving = 1'b0;
    end
  endtask

  // Waits until every submitted frame has been sent and checked; error after max_cycles.
  task wait_done(longint unsigned max_cycles = 500_000);
    longint unsigned t0;
    t0 = ctl.cycle;
    while (outstanding() > 0 || sb.outstanding() > 0) begin
      if (ctl.cycle - t0 > max_cycles) begin
        jice_tb_log::error($sformatf(
                           "inline: %0d frames not sent and %0d not received after %0d cycles",
                           outstanding(),
                           sb.outstanding(),
                           max_cycles
                           ));
        if (sb.exp.size() > 0) jice_tb_log::info({"  oldest: ", sb.exp[0].describe()});
        return;
      end
      @(posedge ctl.clk);
    end
  endtask

endclass : jice_il_seq
