// jice_il_scoreboard: inline scoreboard of the top-level bench.
// Function: run() takes every frame the egress port gives (jice_axis_slave) and compares it
//           with the oldest submitted frame not yet seen, so the order is the arrival order:
//           the egress bytes exactly, the status and context of TUSER on the last beat and
//           its reserved bits zero, against each prediction of the frame (any one may match
//           entirely; every one that does is listed in the frame's match_all) and against the frame's independent expectation when it has one. A
//           frame with no submitted frame left is an error. For the frame that matched it
//           adds the statistics increments (stat_exp, since the last read) and, for a frame
//           whose transmit PN crossed its context's threshold, the context index to the model
//           of the PN event FIFO (depth 16, new events dropped and OVERFLOW set when full).
//           check_stats() reads the seven RC statistics counters, compares them with
//           stat_exp and clears them with a write (RC: read-only, a write clears);
//           check_pn_events() reads PN_EVT_CNT, IRQ_STATUS[16] and pops every event through
//           PN_EVT, in order. Both
//           only with no frame in flight. A mismatch message gives the frame, the first
//           differing byte offset and the expected and seen bytes around it.
//           Each matched frame is sampled by the coverage (jice_coverage sample_il and
//           sample_xpn, with the context kind of the frame before it).
// Usage:    jice_il_seq.submit() calls expect_frame(); checked frames are in done[] in order
//           (egress times in their egress record); tests read n_checked, n_xpn (frames of
//           XPN contexts) and the per-status counts n_status[] (indexed by the status code).
class jice_il_scoreboard;

  localparam int unsigned N_STATS = 7;
  localparam int unsigned PN_EVT_DEPTH = 16;
  localparam int unsigned SHOW_BYTES = 24;

  jice_tb_cfg            cfg;
  virtual jice_tb_ctl_if ctl;
  jice_axis_slave        mon;
  jice_reg_seq           regs;
  jice_il_frame          exp            [      $];
  jice_il_frame          done           [      $];
  longint unsigned       n_expected;
  longint unsigned       n_checked;
  longint unsigned       n_mismatch;
  longint unsigned       n_status[int];
  longint unsigned       stat_exp       [N_STATS];
  int unsigned           evt_exp        [      $];
  bit                    evt_ovf_exp;
  longint unsigned       n_evt_pushed;
  // Checked frames of XPN contexts, and those of them that matched no prediction.
  longint unsigned       n_xpn;
  longint unsigned       n_mismatch_xpn;
  // Context kind (0 32-bit PN, 1 XPN) of the last checked frame that ran the crypto, -1
  // before the first: the coverage of XPN and 32-bit PN frames interleaved.
  int                    last_kind;

  function new(jice_tb_cfg c, virtual jice_tb_ctl_if v, jice_axis_slave s, jice_reg_seq r);
    cfg  = c;
    ctl  = v;
    mon  = s;
    regs = r;
    clear();
    n_expected     = 0;
    n_checked      = 0;
    n_mismatch     = 0;
    n_evt_pushed   = 0;
    n_xpn          = 0;
    n_mismatch_xpn = 0;
    last_kind      = -1;
  endfunction

  // Drops every expectation (a core reset: frames in flight are lost, counters and the
  // event FIFO are cleared).
  function void clear();
    exp = {};
    foreach (stat_exp[k]) stat_exp[k] = 0;
    evt_exp     = {};
    evt_ovf_exp = 1'b0;
  endfunction

  function void expect_frame(jice_il_frame f);
    exp.push_back(f);
    n_expected++;
  endfunction

  function int unsigned outstanding();
    return exp.size();
  endfunction

  task run();
    forever begin
      @(posedge ctl.clk);
      while (mon.frames.size() > 0) check(mon.frames.pop_front());
    end
  endtask

  static function string show(bytes_t b, int unsigned from, int unsigned n);
    string s;
    s = "";
    for (int unsigned k = from; k < from + n && k < b.size(); k++) s = {s, $sformatf("%02h", b[k])};
    if (s == "") s = "-";
    return s;
  endfunction

  // First differing byte offset of two strings (the shorter length when one is a prefix;
  // -1 when equal).
  static function int first_diff(bytes_t x, bytes_t y);
    int unsigned n;
    n = (x.size() < y.size()) ? x.size() : y.size();
    for (int unsigned k = 0; k < n; k++) if (x[k] != y[k]) return k;
    if (x.size() != y.size()) return n;
    return -1;
  endfunction

  // Why an egress frame does not match a prediction ("" when it matches).
  function string mismatch(jice_il_egress e, bytes_t out, status_e st, int unsigned ctx);
    il_egress_t  u;
    int          d;
    int unsigned from;
    u = il_egress_t'(e.user);
    d = first_diff(out, e.data);
    if (d >= 0) begin
      from = (d >= 8) ? d - 8 : 0;
      return $sformatf(
          {
            "egress %0d bytes, expected %0d; first difference at byte %0d: expected %s, ",
            "seen %s (from byte %0d)"
          },
          e.data.size(),
          out.size(),
          d,
          show(
              out, from, SHOW_BYTES
          ),
          show(
              e.data, from, SHOW_BYTES
          ),
          from
      );
    end
    if (u.status != st || int'(u.ctx) != ctx || u.rsvd != '0) begin
      return $sformatf(
          "egress TUSER %h: status %0d context %0d, expected status %s context %0d, reserved 0",
          e.user,
          u.status,
          u.ctx,
          st.name(),
          ctx
      );
    end
    return "";
  endfunction

  function void check(jice_il_egress e);
    jice_il_frame   f;
    jice_macsec_ref m;
    string          why;
    string          first_why;
    if (exp.size() == 0) begin
      jice_tb_log::error($sformatf(
                         "inline egress: frame of %0d bytes (TUSER %h) with no frame in flight",
                         e.data.size(),
                         e.user
                         ));
      return;
    end
    f           = exp.pop_front();
    f.egress    = e;
    first_why   = "";
    f.match_all = {};
    foreach (f.pred[k]) begin
      why = mismatch(e, f.pred[k].out, f.pred[k].status, int'(f.sb.ctx));
      if (why == "") begin
        if (f.matched < 0) f.matched = k;
        f.match_all.push_back(k);
      end else if (first_why == "") begin
        first_why = why;
      end
    end
    f.checked = 1'b1;
    n_checked++;
    done.push_back(f);
    if (f.pred[0].xpn) n_xpn++;
    if (f.matched < 0) begin
      n_mismatch++;
      if (f.pred[0].xpn) n_mismatch_xpn++;
      jice_tb_log::error({"inline ", f.describe(), ": ", first_why});
      return;
    end
    m = f.pred[f.matched];
    if (jice_coverage::inst != null) begin
      jice_coverage::inst.sample_il(m, cfg.strm_data_w / 8);
      jice_coverage::inst.sample_xpn(m, last_kind);
    end
    if (jice_coverage::ran_crypto(m)) last_kind = int'(m.xpn);
    if (f.has_exp) begin
      why = mismatch(e, f.exp_out, f.exp_status, int'(f.sb.ctx));
      if (why != "") begin
        n_mismatch++;
        jice_tb_log::error({"inline ", f.describe(), " against its vector: ", why});
      end
    end
    if (e.faults != "") jice_tb_log::error({"inline ", f.describe(), ": egress ", e.faults});
    if (n_status.exists(int'(m.status))) n_status[int'(m.status)]++;
    else n_status[int'(m.status)] = 1;
    for (int unsigned k = 0; k < N_STATS; k++) stat_exp[k] += longint'(m.stat_inc[k]);
    if (m.pn_crossed) push_event(int'(f.sb.ctx));
    jice_tb_log::debug(1, {"inline checked ", f.describe()});
  endfunction

  function void push_event(int unsigned c);
    n_evt_pushed++;
    if (evt_exp.size() >= PN_EVT_DEPTH) evt_ovf_exp = 1'b1;
    else evt_exp.push_back(c);
  endfunction

  // The name of statistics counter k, in register order from IL_TX_FRAMES on.
  static function string stat_name(int unsigned k);
    string names[N_STATS] = '{
        "IL_TX_FRAMES",
        "IL_RX_FRAMES",
        "IL_AUTH_FAIL",
        "IL_REPLAY",
        "IL_BYPASS",
        "IL_DROP",
        "IL_PN_EXHAUST"
    };
    return names[k];
  endfunction

  // The seven statistics counters against the increments of the checked frames, then each
  // cleared by a write (RC).
  task check_stats(string what);
    logic [31:0] v;
    for (int unsigned k = 0; k < N_STATS; k++) begin
      regs.rd(REG_IL_TX_FRAMES + 12'(4 * k), v);
      if (v !== 32'(stat_exp[k])) begin
        jice_tb_log::error(
            $sformatf(
            "inline statistics %s: %s reads %0d, expected %0d", what, stat_name(k), v, stat_exp[k]
            ));
      end else begin
        jice_tb_log::debug(1, $sformatf("inline statistics %s: %s = %0d", what, stat_name(k), v));
      end
      // RC: a write clears the counter (the read does not).
      regs.wr(REG_IL_TX_FRAMES + 12'(4 * k), 32'h0);
      stat_exp[k] = 0;
    end
  endtask

  // The PN event FIFO against the events of the checked frames: count and OVERFLOW, the
  // interrupt status bit, every event in order, then empty with the bit clear after a W1C.
  task check_pn_events(string what);
    logic [31:0] v;
    int unsigned n;
    n = evt_exp.size();
    regs.rd(REG_PN_EVT_CNT, v);
    if (v[4:0] !== 5'(n) || v[8] !== evt_ovf_exp) begin
      jice_tb_log::error(
          $sformatf(
          "PN events %s: PN_EVT_CNT %h, expected count %0d overflow %0d", what, v, n, evt_ovf_exp));
    end
    regs.rd(REG_IRQ_STATUS, v);
    if (v[IRQ_PN_BIT] !== (n > 0)) begin
      jice_tb_log::error(
          $sformatf("PN events %s: IRQ_STATUS %h, bit %0d expected %0d", what, v, IRQ_PN_BIT, n > 0
          ));
    end
    for (int unsigned k = 0; k < n; k++) begin
      regs.rd(REG_PN_EVT, v);
      if (!v[PN_EVT_VALID_BIT] || int'(v[PN_EVT_CTX_LSB+:CTX_W]) != evt_exp[k]) begin
        jice_tb_log::error($sformatf(
                           "PN events %s: event %0d of %0d reads %h, expected context %0d",
                           what,
                           k,
                           n,
                           v,
                           evt_exp[k]
                           ));
      end
    end
    regs.rd(REG_PN_EVT, v);
    if (v[PN_EVT_VALID_BIT]) begin
      jice_tb_log::error($sformatf("PN events %s: PN_EVT %h after the last expected event", what, v
                         ));
    end
    regs.rd(REG_PN_EVT_CNT, v);
    if (v[4:0] !== 5'd0 || v[8] !== 1'b0) begin
      jice_tb_log::error($sformatf("PN events %s: PN_EVT_CNT %h after draining", what, v));
    end
    regs.wr(REG_IRQ_STATUS, 32'h1 << IRQ_PN_BIT);
    regs.rd(REG_IRQ_STATUS, v);
    if (v[IRQ_PN_BIT]) begin
      jice_tb_log::error($sformatf("PN events %s: IRQ_STATUS %h after draining and W1C", what, v));
    end
    evt_exp     = {};
    evt_ovf_exp = 1'b0;
  endtask

  function string summary();
    string s;
    s = $sformatf(
        "inline: %0d frames submitted, %0d checked, %0d mismatches (XPN: %0d checked, %0d differ)",
        n_expected,
        n_checked,
        n_mismatch,
        n_xpn,
        n_mismatch_xpn
    );
    foreach (n_status[st]) begin
      status_e e;
      e = status_e'(st);
      s = {s, $sformatf(", %s %0d", e.name(), n_status[st])};
    end
    return s;
  endfunction

endclass : jice_il_scoreboard
