// jice_test_il_pn_raise: receive next-PN raise over APB (CTX_CMD RAISE) with frames of the
//                        context in flight ("Registers", "Receive next PN raise").
// Function: directed cases first, where the place of the raise in the frame order is known:
//           a raise above, equal to and below next PN with the context idle (CTX_RX_PN after
//           the raise, then frames around the raised value); a raise while a checked frame's
//           verdict is held by egress backpressure (the frame keeps its recovered PN and is
//           checked for replay against the raised value: REPLAY; on an XPN context the raise
//           moves LPN into the next 2^31 block, where a recovery from the raised value would
//           give another PN and AUTH_FAIL); a raise of an XPN context with RX_EXH set (no
//           change). Then random rounds: a context with 32-bit PNs or an XPN context, window
//           0 or large, replay protection on, 3 to 8 receive frames of the context back to
//           back at one beat per cycle (good frames at and above next PN, duplicates, frames
//           below next PN, forged ones, a frame of another context), and one raise at a
//           random time from the burst's start, its value above all the frames' PNs, among
//           them, equal to next PN or below it. Each frame is predicted by the model for each
//           place k of the raise among the frames' verdicts (before frame k's verdict, k = 0
//           .. n); the test fails unless one k explains every frame's egress and status, the
//           CTX_RX_PN read after the raise (max of next PN before frame k and the value, or
//           next PN) and the final RX_PN, with the port bounds of "Which frames see a raise"
//           (a frame whose last egress beat was transferred before the CTX_CMD write sees no
//           raise; one whose first ingress beat came after its completion sees it). XPN
//           rounds keep LPN in one 2^31 block (a raise then leaves every recovery as it is,
//           which the test checks), so the place of a frame's check does not matter. Counts
//           the rounds with the raise among the frames and fails unless a quarter of them had
//           it; after each round STATUS.IDLE, the statistics, the PN event FIFO and the
//           attributes of the context are read back and compared.
class jice_test_il_pn_raise extends jice_test_il_base;

  localparam int unsigned N_ROUNDS = 120;
  localparam int unsigned HOLD_SEC = 96;  // a frame whose verdict waits for TREADY
  localparam int unsigned HOLD_AAD = 28;
  localparam int unsigned SETTLE = 600;
  localparam int unsigned WIN_LARGE = 32'h0001_0000;

  int unsigned c32;  // context with 32-bit PNs
  int unsigned cx;  // XPN context
  int unsigned ce;  // XPN context driven to RX_EXH
  int unsigned co;  // another context, frames between
  int unsigned n_rounds;
  int unsigned n_among;  // rounds whose raise fell among the frames' verdicts
  int unsigned n_multi;  // rounds that more than one place of the raise explains
  int unsigned n_kind[4];  // raise values: above, among, equal, below
  int unsigned span;  // cycles from a round's burst start to its last egress beat

  function new(string n, jice_env e);
    super.new(n, e);
    n_rounds = 0;
    n_among  = 0;
    n_multi  = 0;
    foreach (n_kind[k]) n_kind[k] = 0;
    span = 200;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------------------
  // The context as a frame meets it with next PN n and RX_EXH e.
  function jice_ctx_info_t info_at(int unsigned c, logic [PN_W-1:0] n, bit e);
    jice_ctx_info_t x;
    x                  = env.il_seq.ctx_info(c);
    x.state.rx_next_pn = n;
    x.state            = jice_macsec_ref::with_rx_exh(x.state, e);
    return x;
  endfunction

  // Raise of c to w, CTX_RX_PN after it compared with exp.
  task raise_check(int unsigned c, logic [PN_W-1:0] w, logic [PN_W-1:0] exp, string what);
    logic [PN_W-1:0] got;
    longint unsigned t0;
    longint unsigned t1;
    env.il_seq.raise_rx_pn(c, w, got, t0, t1);
    if (got !== exp) begin
      jice_tb_log::error(
          $sformatf(
          "%s: raise of context %0d to %h: CTX_RX_PN %h, expected %h", what, c, w, got, exp));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------------------
  // Context idle: raise above (CTX_RX_PN = W), then equal and below (unchanged); frames
  // after it at W - 1 and W.
  task idle_case(int unsigned c, logic [PN_W-1:0] n0, logic [WINDOW_W-1:0] w, string tag);
    jice_il_frame            fs   [$];
    logic         [PN_W-1:0] wr;
    string                   what;
    what = $sformatf("idle raise, %s, window %0d", tag, w);
    env.phase_name = {"il_pn_raise: ", what};
    set_rx(c, n0, w, 1'b1);
    wr = n0 + PN_W'($urandom_range(5000, 2));
    raise_check(c, wr, wr, {what, ", above"});
    env.il_seq.raise_attr(c, wr);
    raise_check(c, wr, wr, {what, ", equal"});
    raise_check(c, n0, wr, {what, ", below"});
    raise_check(c, 64'd0, wr, {what, ", zero"});
    phase_end({what, ", after the raises"}, '{c});
    fs.push_back(rx(
                 c,
                 wr - 64'd1,
                 sec_len(),
                 pick_mode(),
                 0,
                 rand_aad(),
                 jice_il_gen::FORGE_NONE,
                 "below the raised value"
                 ));
    intend(fs[0], (w == 0) ? ST_REPLAY : ST_OK);
    fs.push_back(
        rx(
        c, wr, sec_len(), pick_mode(), 0, rand_aad(), jice_il_gen::FORGE_NONE, "at the raised value"
        ));
    intend(fs[1], ST_OK);
    burst(fs);
    phase_end(what, '{c});
  endtask

  // A frame checked before the raise whose verdict comes after it (held by egress
  // backpressure): REPLAY against the raised value; on an XPN context its PN recovered at
  // its check (a recovery from the raised value would give PN + 2^32 and AUTH_FAIL).
  task held_case(int unsigned c, logic [PN_W-1:0] n0, logic [WINDOW_W-1:0] w, string tag);
    jice_il_frame              fs   [$];
    jice_il_frame              f;
    jice_macsec_ref            m;
    jice_macsec_ref            alt;
    ctx_state_t                a0;
    logic           [PN_W-1:0] pf;
    logic           [PN_W-1:0] wr;
    string                     what;
    bit                        xp;
    xp = env.ctxs.is_xpn(c);
    what = $sformatf("held verdict, %s, window %0d", tag, w);
    env.phase_name = {"il_pn_raise: ", what};
    set_rx(c, n0, w, 1'b1);
    a0 = env.il_seq.attr(c);
    pf = n0 + PN_W'($urandom_range(8, 0));
    // XPN: the raise moves LPN from pf's 2^31 block into the next one.
    if (xp) wr = (((pf >> 31) + 64'd1) << 31) + PN_W'(w) + PN_W'($urandom_range(1000, 1));
    else wr = pf + PN_W'(w) + PN_W'($urandom_range(1000, 1));
    f = env.il_seq.frame(
        c,
        DIR_DEC,
        pick_mode(),
        $urandom_range(
            40, 0
        ),
        HOLD_AAD,
        HOLD_SEC,
        pf,
        jice_il_gen::FORGE_NONE,
        "checked before the raise, verdict after"
    );
    intend(f, ST_OK);  // without the raise
    // The raise comes between the frame's check and its verdict.
    env.il_seq.attrs[c] = a0;
    env.il_seq.raise_attr(c, wr);
    m = new();
    m.process_rx_split(f.ingress, f.sb, info_at(c, wr, 1'b0), cfg.eng(), a0.rx_next_pn);
    f.pred = {};
    f.pred.push_back(m);
    intend(f, ST_REPLAY);
    if (xp) begin
      alt = new();
      alt.process(f.ingress, f.sb, info_at(c, wr, 1'b0), cfg.eng());
      if (alt.status != ST_AUTH_FAIL || alt.pn_full == m.pn_full) begin
        jice_tb_log::error($sformatf(
                           "test construction: %s: a recovery from the raised value gives %s",
                           what,
                           alt.status.name()
                           ));
      end
    end
    if (m.state_changed) env.il_seq.set_state(c, m.state);
    fs.push_back(f);
    env.axis_s.ready_rate = 0;
    burst(fs);
    repeat (SETTLE) @(posedge env.axis_m.vif.clk);
    raise_check(c, wr, wr, what);
    env.axis_s.ready_rate = 100;
    phase_end(what, '{c});
  endtask

  // RX_EXH set: a raise changes nothing, also after a WRITE has put next PN below the value.
  task exh_case();
    jice_il_frame            fs   [$];
    logic         [PN_W-1:0] n;
    string                   what;
    what = "raise with RX_EXH set";
    env.phase_name = {"il_pn_raise: ", what};
    set_rx(ce, '1 - 64'd3, 32'd0, 1'b1);
    fs.push_back(xpn_rx(ce, '1, 1'b0, sec_len(), "PN 2^64-1"));
    burst(fs);
    phase_end({what, ", RX_EXH set"}, '{ce});
    if (!env.ctxs.rx_exh(ce)) jice_tb_log::error("test construction: RX_EXH not set");
    raise_check(ce, 64'd5, '1, {what, ", below"});
    n = 64'd100;
    set_rx(ce, n, 32'd0, 1'b1);
    raise_check(ce, 64'd1000, n, {what, ", above next PN"});
    phase_end(what, '{ce});
  endtask

  // ---------------------------------------------------------------------------------------
  // Random rounds
  // ---------------------------------------------------------------------------------------
  // One round on context c; xp: c is an XPN context.
  task round(int unsigned c, logic [WINDOW_W-1:0] w, int unsigned n, int unsigned kind, string tag);
    jice_il_frame               fs      [$];
    ctx_state_t                 a0;
    logic            [PN_W-1:0] n0;
    logic            [PN_W-1:0] nb      [$];  // next PN before each frame's verdict, no raise
    logic            [PN_W-1:0] pn;
    logic            [PN_W-1:0] wr;
    logic            [PN_W-1:0] lo;
    logic            [PN_W-1:0] hi;
    logic            [PN_W-1:0] got;
    logic            [PN_W-1:0] fin     [$];  // final next PN for each place k
    logic            [PN_W-1:0] at_k    [$];  // next PN after the raise for each place k
    ctx_state_t                 st_rd;
    logic            [    31:0] ctx_st;
    longint unsigned            t_cmd;
    longint unsigned            t_done;
    longint unsigned            t_start;
    int unsigned                d;
    int                         k_first;
    int unsigned                n_ok;
    bit                         xp;
    string                      what;
    xp = env.ctxs.is_xpn(c);
    raise_round_rx(c, w, n0);
    a0 = env.il_seq.attr(c);
    // Frames, predicted without the raise (pred[0]).
    for (int unsigned i = 0; i < n; i++) begin
      logic         [PN_W-1:0] cur;
      int unsigned             pick;
      int unsigned             forge;
      jice_il_frame            f;
      cur = env.il_seq.attr(c).rx_next_pn;
      nb.push_back(cur);
      pick  = $urandom_range(9, 0);
      forge = jice_il_gen::FORGE_NONE;
      case (pick)
        0, 1, 2, 3: pn = cur + PN_W'($urandom_range(2, 0));
        4: pn = cur - 64'd1;
        5: pn = cur - PN_W'($urandom_range(int'(w) + 8, 1));
        6: begin
          pn    = cur + PN_W'($urandom_range(3, 0));
          forge = jice_il_gen::FORGE_ICV;
        end
        default: pn = cur + PN_W'($urandom_range(40, 3));
      endcase
      if (pick == 9 && i > 0) begin
        f = rx(
            co,
            env.il_seq.attr(
                co
            ).rx_next_pn,
            sec_len(),
            pick_mode(),
            0,
            rand_aad(),
            jice_il_gen::FORGE_NONE,
            "another context"
        );
      end else begin
        f = rx(
            c,
            pn,
            sec_len(),
            pick_mode(),
            $urandom_range(
                40, 0
            ),
            rand_aad(),
            forge,
            $sformatf(
                "frame %0d of the round", i)
        );
      end
      f.gap = 0;
      fs.push_back(f);
    end
    nb.push_back(env.il_seq.attr(c).rx_next_pn);
    // The raise value by kind: 0 above every frame's PN, 1 among them, 2 equal to next PN
    // before the first frame, 3 below it.
    lo = nb[0];
    hi = nb[n];
    case (kind)
      0: wr = hi + PN_W'($urandom_range(64, 1));
      1: wr = lo + PN_W'($urandom_range(int'(hi - lo) + 2, 1));
      2: wr = lo;
      default: wr = lo - PN_W'($urandom_range(int'(w) + 16, 1));
    endcase
    n_kind[kind]++;
    what = $sformatf(
        "round %0d, %s, window %0d, %0d frames, raise to %h (next PN %h .. %h)",
        n_rounds,
        tag,
        w,
        n,
        wr,
        lo,
        hi
    );
    env.phase_name = {"il_pn_raise: ", what};
    // Predictions for each place k < n of the raise (pred[k + 1]); pred[0] is k = n.
    for (int unsigned k = 0; k <= n; k++) begin
      logic [PN_W-1:0] s;
      logic [PN_W-1:0] s0;
      s  = a0.rx_next_pn;
      s0 = a0.rx_next_pn;
      for (int unsigned i = 0; i < n; i++) begin
        jice_macsec_ref m;
        if (i == k) s = jice_macsec_ref::raise(info_at(c, s, 1'b0).state, wr).rx_next_pn;
        if (i == k) at_k.push_back(s);
        if (int'(fs[i].sb.ctx) != c) begin
          if (k < n) fs[i].pred.push_back(fs[i].pred[0]);
          continue;
        end
        if (k < n) m = fs[i].add_pred(info_at(c, s, 1'b0), cfg.eng());
        else m = fs[i].pred[0];
        // XPN: the recovery with and without the raise must agree (LPN in one block).
        if (xp && i >= k && m.pn_recovered && xpn_recover(
                fs[i].sb.pn[PN32_W-1:0], s, w
            ) != xpn_recover(
                fs[i].sb.pn[PN32_W-1:0], s0, w
            )) begin
          jice_tb_log::error($sformatf("test construction: %s: frame %0d recovers apart", what, i));
        end
        if (m.state_changed) s = m.state.rx_next_pn;
        s0 = fs[i].pred[0].state_changed ? fs[i].pred[0].state.rx_next_pn : s0;
      end
      if (k == n) at_k.push_back(jice_macsec_ref::raise(info_at(c, s, 1'b0).state, wr).rx_next_pn);
      if (k == n) s = at_k[n];
      fin.push_back(s);
    end
    // Frames and the raise side by side: the value is loaded first, the CTX_CMD write
    // starts d cycles after the burst, d up to the span from the burst's start to the last
    // egress beat of the round before.
    env.il_seq.raise_load(c, wr);
    d = $urandom_range(span, 0);
    t_start = env.axis_m.vif.cycle;
    fork
      burst(fs);
      begin
        repeat (d) @(posedge env.axis_m.vif.clk);
        env.il_seq.raise_go(got, t_cmd, t_done);
      end
    join
    env.il_seq.wait_done();
    wait_idle(what);
    env.il_seq.read_attrs(c, st_rd, ctx_st);
    if (fs[n-1].egress != null && fs[n-1].egress.beat_hs.size() > 0) begin
      span = int'(fs[n-1].egress.beat_hs[fs[n-1].egress.beat_hs.size()-1] - t_start);
    end
    // The places that explain everything.
    k_first = raise_place(fs, n, got, st_rd.rx_next_pn, at_k, fin, t_cmd, t_done, n_ok);
    if (k_first < 0) begin
      jice_tb_log::error($sformatf(
                         {
                           "%s: no place of the raise explains the frames (prediction index ",
                           "k + 1, 0 for after all),%s; CTX_RX_PN after the raise %h, final ",
                           "RX_PN %h; CTX_CMD write %0d..%0d"
                         },
                         what,
                         raise_matches(
                             fs
                         ),
                         got,
                         st_rd.rx_next_pn,
                         t_cmd,
                         t_done
                         ));
      env.il_seq.raise_attr(c, wr);
    end else begin
      set_rx_copy(c, fin[k_first]);
      if (k_first > 0 && k_first < int'(n)) n_among++;
      if (n_ok > 1) n_multi++;
      jice_tb_log::debug(
          1, $sformatf("%s: raise before frame %0d (%0d places explain it)", what, k_first, n_ok));
    end
    n_rounds++;
    phase_end(what, '{c, co});
  endtask

  // ---------------------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------------------
  virtual task body();
    logic [WINDOW_W-1:0] w;
    env.phase_name = "il_pn_raise: set-up";
    il_start();
    c32 = 1;
    co  = 2;
    cx  = cfg.num_ctx - 1;
    ce  = cfg.num_ctx - 2;
    env.install(c32, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install(co, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install_xpn(cx, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install_xpn(ce, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.il_seq.set_attrs(c32, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(co, {$urandom, $urandom}, 64'd0, '1, 64'd500, 32'd4, 1'b1);
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(ce, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    idle_case(c32, 64'd5000, 32'd0, "32-bit PN");
    idle_case(c32, 64'd90000, WIN_LARGE, "32-bit PN");
    idle_case(cx, 64'h0000_0007_1000_0000, 32'd0, "XPN");
    idle_case(cx, 64'h0000_0009_9000_0000, WIN_LARGE, "XPN");
    held_case(c32, 64'd7000, 32'd0, "32-bit PN");
    held_case(c32, 64'd80000, WIN_LARGE, "32-bit PN");
    held_case(cx, 64'h0000_0003_2000_0000, 32'd0, "XPN");
    held_case(cx, 64'h0000_0005_A000_0000, WIN_LARGE, "XPN");
    exh_case();
    for (int unsigned r = 0; r < N_ROUNDS; r++) begin
      w = (r % 2 == 0) ? 32'd0 : WIN_LARGE;
      round((r % 4 < 2) ? c32 : cx, w, $urandom_range(8, 3), $urandom_range(3, 0),
            (r % 4 < 2) ? "32-bit PN" : "XPN");
    end
    il_expect(3 * n_rounds + 8);
    jice_tb_log::info($sformatf(
                      {
                        "il_pn_raise: %0d rounds, %0d with the raise among the frames, %0d ",
                        "explained by more than one place; raise values above %0d, among %0d, ",
                        "equal %0d, below %0d"
                      },
                      n_rounds,
                      n_among,
                      n_multi,
                      n_kind[0],
                      n_kind[1],
                      n_kind[2],
                      n_kind[3]
                      ));
    if (4 * n_among < n_rounds) begin
      jice_tb_log::error(
          $sformatf("only %0d of %0d rounds had the raise among the frames", n_among, n_rounds));
    end
  endtask

endclass : jice_test_il_pn_raise
