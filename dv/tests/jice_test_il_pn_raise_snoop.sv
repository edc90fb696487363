// jice_test_il_pn_raise_snoop: receive next-PN raise (CTX_CMD RAISE) swept in time against
//                              back-to-back receive frames of its context, so that the raise's
//                              push meets a frame in each forwarding path of the check stage
//                              ("Inline stream unit", "Receive next PN raise").
// Function: each case is a burst of N_FRAMES receive frames of one context at one beat per
//           cycle, of one length in beats, PNs from next PN on, 2 apart (every frame good
//           without the raise), and one raise to a value W above every frame's PN (in two
//           cases of eight the PN of one of the frames), whose CTX_CMD write starts at an
//           offset from the burst's start. The offsets are swept in steps of one core cycle
//           over the span in which the raise's cycle P falls among the frames' context reads
//           (the raise's latency from the CTX_CMD write to P is measured once at the start),
//           for several frame lengths, on a context with 32-bit PNs and on an XPN context
//           (LPN kept in one 2^31 block), window 0 or 3, with and without egress
//           backpressure. Every frame is predicted by the model for each place k of the
//           raise among the verdicts (jice_macsec_ref::raise before frame k); the case fails
//           unless one k explains every frame's egress and status, the CTX_RX_PN read after
//           the raise and the final RX_PN (W above the PNs: a frame that missed the raise
//           would pass and push its own PN + 1 below W), within the port bounds of "Which
//           frames see a raise". The bench probe (context reads accepted, RX pushes) only
//           classifies where the raise met a frame of its context: a read accepted in P - 2
//           (the s2 snoop), in P - 1 (the s1 snoop), after P (the RX log lookup), or a frame
//           checked before P (its copy); the test fails unless the sweep reached the s1 and
//           the s2 snoop. After each case STATUS.IDLE, the statistics, the PN event FIFO and
//           the context's attributes are compared.
class jice_test_il_pn_raise_snoop extends jice_test_il_base;

  localparam int unsigned N_FRAMES = 5;
  localparam int unsigned N_LENS = 4;  // frame lengths in beats: the shortest and 3 more
  localparam int unsigned AAD = 20;  // header bytes of every frame
  localparam int unsigned MARGIN = 4;  // offsets swept beyond the frames' reads, each side

  int unsigned c32;  // context with 32-bit PNs
  int unsigned cx;  // XPN context
  int lat;  // core cycles from the start of the CTX_CMD write to P, measured
  int unsigned n_case;
  int unsigned n_path[4];  // s2 snoop, s1 snoop, RX log lookup, copy of a checked frame
  int unsigned n_none;  // cases in which the raise met no frame of its context

  localparam int unsigned PATH_S2 = 0;
  localparam int unsigned PATH_S1 = 1;
  localparam int unsigned PATH_LOOK = 2;
  localparam int unsigned PATH_COPY = 3;

  function new(string n, jice_env e);
    super.new(n, e);
    n_case = 0;
    n_none = 0;
    foreach (n_path[p]) n_path[p] = 0;
  endfunction

  // The context as a frame meets it with next PN n (RX_EXH clear).
  function jice_ctx_info_t info_at(int unsigned c, logic [PN_W-1:0] n);
    jice_ctx_info_t x;
    x                  = env.il_seq.ctx_info(c);
    x.state.rx_next_pn = n;
    x.state            = jice_macsec_ref::with_rx_exh(x.state, 1'b0);
    return x;
  endfunction

  // Secure-data bytes that make a receive frame of AAD header bytes `beats` beats long.
  function int unsigned sec_for(int unsigned beats);
    int unsigned nb;
    int unsigned hi;
    int unsigned lo;
    nb = cfg.strm_data_w / 8;
    hi = beats * nb - AAD - 16;
    lo = ((beats - 1) * nb >= AAD + 16) ? (beats - 1) * nb - AAD - 16 + 1 : 1;
    if (lo < 1) lo = 1;
    return $urandom_range(hi, lo);
  endfunction

  // Shortest receive frame, in beats, with AAD header bytes and one secure-data byte.
  function int unsigned min_beats();
    int unsigned nb;
    nb = cfg.strm_data_w / 8;
    return (AAD + 1 + 16 + nb - 1) / nb;
  endfunction

  // Index of the raise's push (context c, value w) in the probe's RX pushes, or -1.
  static function int raise_push(int unsigned c, logic [PN_W-1:0] w);
    int r;
    r = -1;
    foreach (jice_probe::push_cyc[i]) begin
      if (jice_probe::push_ctx[i] == c && jice_probe::push_val[i] == w) begin
        if (r >= 0) jice_tb_log::error("test construction: two RX pushes of the raise's value");
        r = i;
      end
    end
    return r;
  endfunction

  // Measures lat: a raise of the idle context c to w, P from the probe.
  task measure(int unsigned c, logic [PN_W-1:0] w);
    logic            [PN_W-1:0] got;
    longint unsigned            t_cmd;
    longint unsigned            t_done;
    longint unsigned            t0;
    int                         r;
    jice_probe::il_clear();
    jice_probe::il_on = 1'b1;
    env.il_seq.raise_load(c, w);
    t0 = env.ctl.cycle;
    env.il_seq.raise_go(got, t_cmd, t_done);
    jice_probe::il_on = 1'b0;
    r = raise_push(c, w);
    if (r < 0 || got !== w) begin
      jice_tb_log::error($sformatf("raise latency: no push of %h (CTX_RX_PN %h)", w, got));
      lat = 30;
    end else begin
      lat = int'(jice_probe::push_cyc[r] - t0);
    end
    env.il_seq.raise_attr(c, w);
    jice_tb_log::info($sformatf(
                      "raise latency: P %0d core cycles after the CTX_CMD write starts", lat));
  endtask

  // ---------------------------------------------------------------------------------------
  // One case: N_FRAMES receive frames of c, `beats` beats each, and a raise whose CTX_CMD
  // write starts `ofs` core cycles after the burst's start (before it when negative).
  // ---------------------------------------------------------------------------------------
  task snoop_case(int unsigned c, logic [WINDOW_W-1:0] w, int unsigned beats, int ofs,
                  int unsigned ready, bit among);
    jice_il_frame               fs      [$];
    ctx_state_t                 a0;
    logic            [PN_W-1:0] n0;
    logic            [PN_W-1:0] wr;
    logic            [PN_W-1:0] got;
    logic            [PN_W-1:0] fin     [$];
    logic            [PN_W-1:0] at_k    [$];
    ctx_state_t                 st_rd;
    logic            [    31:0] ctx_st;
    longint unsigned            t_cmd;
    longint unsigned            t_done;
    int                         k_first;
    int                         r;
    int unsigned                n_ok;
    int unsigned                path;
    bit                         met;
    bit                         xp;
    string                      what;
    xp = env.ctxs.is_xpn(c);
    raise_round_rx(c, w, n0);
    a0 = env.il_seq.attr(c);
    // Frames from next PN on, their PNs 2 apart: every one good without the raise.
    for (int unsigned i = 0; i < N_FRAMES; i++) begin
      jice_il_frame f;
      int unsigned  sec;
      string        name;
      sec  = sec_for(beats);
      name = $sformatf("frame %0d of the case", i);
      f    = rx(c, n0 + PN_W'(2 * i), sec, pick_mode(), 0, AAD, jice_il_gen::FORGE_NONE, name);
      intend(f, ST_OK);
      f.gap = 0;
      fs.push_back(f);
    end
    // W above every frame's PN + 1 and the window, so that every frame after the raise is a
    // REPLAY (a frame that missed the raise would pass and push its own PN + 1, below W); in
    // one case of four W is the PN of one of the frames (that frame and the later ones pass
    // and push). As the PNs are 2 apart, no frame's push (PN + 1) is W.
    if (among) wr = n0 + PN_W'(2 * $urandom_range(N_FRAMES - 1, 1));
    else wr = n0 + PN_W'(2 * N_FRAMES) + PN_W'(w) + PN_W'($urandom_range(16, 1));
    what = $sformatf(
        "case %0d, %s, window %0d, %0d-beat frames, offset %0d, TREADY %0d%%, %s",
        n_case,
        xp ? "XPN" : "32-bit PN",
        w,
        beats,
        ofs,
        ready,
        among ? "raise to a frame's PN" : "raise above the PNs"
    );
    env.phase_name = {"il_pn_raise_snoop: ", what};
    // Predictions: pred[0] without the raise (k = N_FRAMES), pred[k + 1] with it before
    // frame k.
    for (int unsigned k = 0; k <= N_FRAMES; k++) begin
      logic [PN_W-1:0] s;
      s = a0.rx_next_pn;
      for (int unsigned i = 0; i < N_FRAMES; i++) begin
        jice_macsec_ref m;
        if (i == k) begin
          s = jice_macsec_ref::raise(info_at(c, s).state, wr).rx_next_pn;
          at_k.push_back(s);
        end
        if (k < N_FRAMES) m = fs[i].add_pred(info_at(c, s), cfg.eng());
        else m = fs[i].pred[0];
        if (xp && i >= k && m.pn_recovered && xpn_recover(
                fs[i].sb.pn[PN32_W-1:0], s, w
            ) != xpn_recover(
                fs[i].sb.pn[PN32_W-1:0], a0.rx_next_pn, w
            )) begin
          jice_tb_log::error($sformatf("test construction: %s: frame %0d recovers apart", what, i));
        end
        if (m.state_changed) s = m.state.rx_next_pn;
      end
      if (k == N_FRAMES) begin
        s = jice_macsec_ref::raise(info_at(c, s).state, wr).rx_next_pn;
        at_k.push_back(s);
      end
      fin.push_back(s);
    end
    // The raise's cycle P against the frames' reads.
    env.axis_s.ready_rate = ready;
    env.il_seq.raise_load(c, wr);
    jice_probe::il_clear();
    jice_probe::il_on = 1'b1;
    fork
      begin
        if (ofs < 0) repeat (-ofs) @(posedge env.axis_m.vif.clk);
        burst(fs);
      end
      begin
        if (ofs > 0) repeat (ofs) @(posedge env.axis_m.vif.clk);
        env.il_seq.raise_go(got, t_cmd, t_done);
      end
    join
    env.il_seq.wait_done();
    jice_probe::il_on     = 1'b0;
    env.axis_s.ready_rate = 100;
    wait_idle(what);
    env.il_seq.read_attrs(c, st_rd, ctx_st);
    // The places that explain every frame, the CTX_RX_PN read after the raise and the final
    // RX_PN.
    k_first = raise_place(fs, N_FRAMES, got, st_rd.rx_next_pn, at_k, fin, t_cmd, t_done, n_ok);
    if (k_first < 0) begin
      jice_tb_log::error($sformatf(
                         {
                           "%s: no place of the raise to %h explains the frames (prediction ",
                           "index k + 1, 0 for after all),%s; CTX_RX_PN after the raise %h, ",
                           "final RX_PN %h"
                         },
                         what,
                         wr,
                         raise_matches(
                             fs
                         ),
                         got,
                         st_rd.rx_next_pn
                         ));
      env.il_seq.raise_attr(c, wr);
    end else begin
      set_rx_copy(c, fin[k_first]);
    end
    // Where the raise met a frame of its context (probe timing only).
    r   = raise_push(c, wr);
    met = 1'b0;
    if (r < 0) begin
      jice_tb_log::error($sformatf("%s: no RX push of the raise seen", what));
    end else begin
      longint unsigned p;
      p = jice_probe::push_cyc[r];
      foreach (jice_probe::rd_cyc[i]) begin
        if (jice_probe::rd_ctx[i] != c) continue;
        if (jice_probe::rd_cyc[i] + 2 == p) path = PATH_S2;
        else if (jice_probe::rd_cyc[i] + 1 == p) path = PATH_S1;
        else if (jice_probe::rd_cyc[i] >= p) path = PATH_LOOK;
        else path = PATH_COPY;
        // A read after P meets the raise through the RX log only while the entry is there;
        // one is enough for the count.
        if (path == PATH_LOOK && i > 0 && jice_probe::rd_ctx[i-1] == c &&
            jice_probe::rd_cyc[i-1] >= p) begin
          continue;
        end
        n_path[path]++;
        met = 1'b1;
        jice_tb_log::debug(1, $sformatf(
                           "%s: frame read in P%0d", what, int'(jice_probe::rd_cyc[i]) - int'(p)));
      end
    end
    if (!met) n_none++;
    n_case++;
    phase_end(what, '{c});
  endtask

  // ---------------------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------------------
  virtual task body();
    int unsigned bmin;
    int          o_lo;
    int          o_hi;
    env.phase_name = "il_pn_raise_snoop: set-up";
    il_start();
    c32 = 1;
    cx  = cfg.num_ctx - 1;
    env.install(c32, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.install_xpn(cx, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.il_seq.set_attrs(c32, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    set_rx(c32, 64'd1000, 32'd0, 1'b1);
    measure(c32, 64'd2000);
    phase_end("il_pn_raise_snoop: raise latency", '{c32});
    bmin = min_beats();
    for (int unsigned li = 0; li < N_LENS; li++) begin
      int unsigned b;
      b = bmin + li;
      // P from the first frame's read to the last frame's, and MARGIN cycles beyond.
      o_lo = -lat - int'(MARGIN);
      o_hi = int'(N_FRAMES * b) - lat + int'(MARGIN) + 4;
      for (int o = o_lo; o <= o_hi; o++) begin
        snoop_case((li % 2 == 0) ? c32 : cx, ((o - o_lo) % 2 == 0) ? 32'd0 : 32'd3, b, o,
                   ((o - o_lo) % 8 == 7) ? 60 : 100,
                   ((o - o_lo) % 8 == 1) || ((o - o_lo) % 8 == 6));
      end
    end
    il_expect(N_FRAMES * n_case);
    jice_tb_log::info($sformatf(
                      {
                        "il_pn_raise_snoop: %0d cases; frames of the context meeting the ",
                        "raise through the s2 snoop %0d, the s1 snoop %0d, the RX log lookup ",
                        "(the first read after P) %0d, the copy of a checked frame %0d; ",
                        "cases with no frame met %0d"
                      },
                      n_case,
                      n_path[PATH_S2],
                      n_path[PATH_S1],
                      n_path[PATH_LOOK],
                      n_path[PATH_COPY],
                      n_none
                      ));
    if (n_path[PATH_S2] == 0 || n_path[PATH_S1] == 0) begin
      jice_tb_log::error(
          $sformatf(
          "the sweep did not reach both snoops: s2 %0d, s1 %0d", n_path[PATH_S2], n_path[PATH_S1]));
    end
  endtask

endclass : jice_test_il_pn_raise_snoop
