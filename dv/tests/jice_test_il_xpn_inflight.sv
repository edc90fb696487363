// jice_test_il_xpn_inflight: XPN receive PN recovery in frame order with earlier frames of the
//                            context in flight ("Memory and record formats", packet-number
//                            rules of XPN contexts; IEEE Std 802.1AE-2018, 10.6.2).
// Function: each case sets the receive state of an XPN context over APB so that LPN lies 1
//           to 4 below a multiple M of 2^31 (M = 2^31, 2^32, k * 2^32 and k * 2^32 + 2^31 for
//           even and odd k, and near the top of the PN space), window 0, small or large,
//           replay protection on or off; then sends frame A, whose good PN moves LPN across
//           M (LPN after A = M + 0..3), and frame B, whose SecTAG PN recovers 2^32 apart from
//           the LPN before A and from the LPN after it (B's PN 2^31 or more above the new LPN):
//           PN[31:0] just below M (B recovered 2^32 above it), PN[31:0] in the far half
//           (recovered 2^31 .. 2^32 above M), or a late frame protected with its old PN below
//           M (the recovery gives another PN, so its ICV fails). B is protected under the PN
//           the model recovers in frame order, and the test works out that PN itself from the
//           rule (test construction: the model must agree, and the LPN before A, or the one a
//           good A would leave when A is forged, must give another PN). A forged (next PN
//           unchanged, B recovers from the old LPN) in some cases. Timings: B directly behind
//           A at one beat per cycle, B 1 to 400 idle cycles behind, A of 1,500 bytes and B
//           short and the reverse, both long, frames of the same context (not crossing M)
//           and of other contexts (XPN and 32-bit PN, both directions) between A and B, a
//           second B-type frame, egress backpressure. Every egress frame and status against
//           the model (env.il_sb), and after each case STATUS.IDLE, the statistics, the PN
//           event FIFO and the attributes (RX_PN, RX_PN_HI) of the three contexts read back.
//           Counts the B frames whose first ingress beat came before A's last egress beat
//           (so before A's verdict: the case of the specification) and fails unless a third
//           of the cases had it, unless every B discriminated, and unless OK, REPLAY and
//           AUTH_FAIL all occurred.
class jice_test_il_xpn_inflight extends jice_test_il_base;

  localparam logic [PN_W-1:0] P32 = 64'h1_0000_0000;
  localparam int unsigned LONG = 1500;
  localparam int unsigned N_TIMINGS = 13;
  localparam longint unsigned IN_FLIGHT_MARGIN = 8;
  // Bypass cases: A's secure data (its egress frame is longer than the egress queue and
  // output register, so its last beat and verdict wait for TREADY) and header; the header
  // and largest secure data of B (B waits with all its bytes in the ingress queue, which must
  // leave room for C's first beat, so B is short); the cycles A and B settle in with TREADY
  // low; the offsets of the TREADY rise from C's burst; the spread of the B and C PNs above
  // their bases.
  localparam int unsigned BYP_A_SEC = 96;
  localparam int BYP_A_AAD = 28;
  localparam int BYP_B_AAD = 20;
  localparam int unsigned BYP_B_SEC = 4;
  localparam int unsigned BYP_SETTLE = 600;
  localparam int BYP_K_MIN = -24;
  localparam int BYP_K_MAX = 40;
  localparam int unsigned BYP_SPAN = 32'h0010_0000;

  // Kinds of frame B.
  localparam int unsigned B_NEAR = 0;  // PN[31:0] just below M
  localparam int unsigned B_FAR = 1;  // PN[31:0] in the far half, 2^31 .. 2^32 above M
  localparam int unsigned B_LATE = 2;  // protected with its old PN just below M

  int unsigned cx;  // XPN context of the cases
  int unsigned co;  // another XPN context
  int unsigned cn;  // a 32-bit PN context
  int unsigned n_cases;
  int unsigned n_disc;
  int unsigned n_b_first;
  int unsigned n_inflight;
  int unsigned n_inflight_b2b;
  int unsigned n_byp_cases;
  int unsigned n_byp_hit;
  string       byp_hit_at;

  function new(string n, jice_env e);
    super.new(n, e);
    n_cases        = 0;
    n_disc         = 0;
    n_b_first      = 0;
    n_inflight     = 0;
    n_inflight_b2b = 0;
    n_byp_cases    = 0;
    n_byp_hit      = 0;
    byp_hit_at     = "";
  endfunction

  // ---------------------------------------------------------------------------------------
  // Frames and attributes
  // ---------------------------------------------------------------------------------------
  static function int unsigned short_len();
    return $urandom_range(64, 1);
  endfunction

  // Frames of other contexts and of cx itself that do not move LPN across M, put between A
  // and B: transmit frames of all three contexts, receive frames of the other two at their
  // next PN, receive frames of cx at its next PN (in M .. M + 2^31, so recovered the same
  // from either LPN), a duplicate of A and a forged frame. After a forged A no frame of cx
  // moves next PN (a genuine one could cross M itself): its receive frames are forged.
  function void between(ref jice_il_frame fs[$], input logic [PN_W-1:0] pa, input bit a_forged,
                        input int unsigned n);
    jice_il_frame f;
    int unsigned  pick;
    for (int unsigned k = 0; k < n; k++) begin
      pick = $urandom_range(7, 0);
      if (a_forged && (pick == 5 || pick == 6)) pick = 7;
      case (pick)
        0:
        f = tx(
            cx,
            env.il_seq.next_tx_pn(
                cx
            ),
            short_len(),
            pick_mode(),
            0,
            rand_aad(),
            "between, transmit of the context"
        );
        1:
        f = tx(
            co,
            env.il_seq.next_tx_pn(
                co
            ),
            short_len(),
            pick_mode(),
            0,
            rand_aad(),
            "between, transmit of another XPN context"
        );
        2:
        f = tx(
            cn,
            env.il_seq.next_tx_pn(
                cn
            ),
            short_len(),
            pick_mode(),
            0,
            rand_aad(),
            "between, transmit of a 32-bit PN context"
        );
        3:
        f = xpn_rx(
            co,
            env.il_seq.attr(
                co
            ).rx_next_pn,
            1'b0,
            short_len(),
            "between, receive of another XPN context"
        );
        4:
        f = rx(
            cn,
            env.il_seq.attr(
                cn
            ).rx_next_pn,
            short_len(),
            pick_mode(),
            0,
            rand_aad(),
            jice_il_gen::FORGE_NONE,
            "between, receive of a 32-bit PN context"
        );
        5:
        f = xpn_rx(
            cx,
            env.il_seq.attr(
                cx
            ).rx_next_pn,
            1'b0,
            short_len(),
            "between, receive of the context at next PN"
        );
        6: f = xpn_rx(cx, pa, 1'b0, short_len(), "between, duplicate of A");
        default:
        f = xpn_rx(
            cx,
            env.il_seq.attr(
                cx
            ).rx_next_pn + 64'd1,
            1'b1,
            short_len(),
            "between, forged frame of the context"
        );
      endcase
      f.gap = 0;
      fs.push_back(f);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------------------
  // m: the multiple of 2^31; w: window; en: replay protection; a_forged; bk: kind of B;
  // tm: timing (0 back to back; 1 gap 1; 2 gap 2..4; 3 gap 5..16; 4 gap 17..64; 5 gap
  // 65..400; 6 A long, B short; 7 A short, B long; 8 both long; 9 frames between, back to
  // back; 10 frames between with gaps; 11 A long, B short, egress backpressure; 12 a second
  // B-type frame behind B).
  task run_case(logic [PN_W-1:0] m, logic [WINDOW_W-1:0] w, bit en, bit a_forged, int unsigned bk,
                int unsigned tm, string tag);
    jice_il_frame              fs     [$];
    jice_il_frame              fa;
    jice_il_frame              fb;
    jice_il_frame              fb2;
    logic         [  PN_W-1:0] d;
    logic         [  PN_W-1:0] e;
    logic         [  PN_W-1:0] n0;
    logic         [  PN_W-1:0] pa;
    logic         [  PN_W-1:0] j;
    logic         [  PN_W-1:0] t;
    logic         [  PN_W-1:0] r_fin;
    logic         [  PN_W-1:0] r_alt;
    logic         [  PN_W-1:0] n_alt;
    logic         [PN32_W-1:0] x;
    int unsigned               la;
    int unsigned               lb;
    string                     what;
    string                     a_name;
    if (a_forged) a_name = "forged";
    else a_name = "good";
    what = $sformatf("%s: M %h, window %0d, replay %0d, A %s, B %0d, timing %0d", tag, m, w, en,
                     a_name, bk, tm);
    env.phase_name = {"il_xpn_inflight: ", what};
    d = PN_W'($urandom_range(4, 1));
    e = PN_W'($urandom_range(3, 0));
    n0 = m - d + PN_W'(w);  // LPN = M - d
    pa = m + PN_W'(w) - 64'd1 + e;  // a good A leaves LPN = M + e
    set_rx(cx, n0, w, en);
    la = (tm == 6 || tm == 8 || tm == 11) ? LONG : short_len();
    lb = (tm == 7 || tm == 8) ? LONG : short_len();
    fa = xpn_rx(cx, pa, a_forged, la, "A");
    fs.push_back(fa);
    if (tm == 9 || tm == 10) begin
      between(fs, pa, a_forged, $urandom_range(5, 2));
      if (tm == 10) foreach (fs[i]) if (i > 0) fs[i].gap = $urandom_range(6, 0);
    end
    // B: its SecTAG PN x; the PN recovered in frame order (from the state the frames before
    // it leave) and the one from the other LPN (before A, or after a good A when A is
    // forged) must differ.
    j = PN_W'($urandom_range(int'(d), 1));
    case (bk)
      B_NEAR, B_LATE: x = PN32_W'(m - j);
      default: x = PN32_W'(m + P31 + PN_W'($urandom_range(32'h7FFF_FFFF, 64)));
    endcase
    r_fin = xpn_recover(x, env.il_seq.attr(cx).rx_next_pn, w);
    n_alt = a_forged ? pa + 64'd1 : n0;
    r_alt = xpn_recover(x, n_alt, w);
    if (r_fin == r_alt) begin
      jice_tb_log::error(
          $sformatf(
          "test construction: B (PN[31:0] %h) recovers %h from both LPNs, %s", x, r_fin, what));
    end else begin
      n_disc++;
    end
    t  = (bk == B_LATE) ? m - j : r_fin;
    fb = xpn_rx(cx, t, 1'b0, lb, (bk == B_LATE) ? "B, late frame under its old PN" : "B");
    case (tm)
      1: fb.gap = 1;
      2: fb.gap = $urandom_range(4, 2);
      3: fb.gap = $urandom_range(16, 5);
      4: fb.gap = $urandom_range(64, 17);
      5: fb.gap = $urandom_range(400, 65);
      10: fb.gap = $urandom_range(6, 0);
      default: fb.gap = 0;
    endcase
    fs.push_back(fb);
    fb2 = null;
    if (tm == 12) begin
      // A second frame of the B kinds behind B, from the state B leaves.
      x = ($urandom_range(1, 0) == 1) ? PN32_W'(m - j) : PN32_W'(m + P31 + PN_W'($urandom));
      t = xpn_recover(x, env.il_seq.attr(cx).rx_next_pn, w);
      // Never PN 2^64-1, which would leave the receive PN exhausted for the later cases.
      if (t == '1) begin
        x = x ^ 32'h1;
        t = xpn_recover(x, env.il_seq.attr(cx).rx_next_pn, w);
      end
      fb2 = xpn_rx(cx, t, 1'b0, short_len(), "second B");
      fb2.gap = 0;
      fs.push_back(fb2);
    end
    if (tm == 11) env.axis_s.ready_rate = 50;
    burst(fs);
    phase_end(what, '{cx, co, cn});
    env.axis_s.ready_rate = 100;
    n_cases++;
    // B read before A's verdict: its first ingress beat (its context read follows within a
    // few cycles) more than IN_FLIGHT_MARGIN cycles before A's last egress beat (A's verdict
    // comes three cycles before that beat).
    if (fa.egress != null && fb.sent) begin
      n_b_first++;
      if (fb.t_in_first + IN_FLIGHT_MARGIN < fa.egress.last_valid()) begin
        n_inflight++;
        if (fb.gap == 0) n_inflight_b2b++;
      end
      if (jice_coverage::inst != null) begin
        jice_coverage::inst.sample_xpn_order(a_forged ? 1 : 0, int'(gap_of(fa, fb)), en);
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Bypass case: a frame recovered again after its wait, and in the next cycle the check of a
  // new frame of its context ("Inline stream unit", PN recovery: the compare takes the PN of
  // the frame one cycle ahead from its stage registers, its record not yet written)
  // ---------------------------------------------------------------------------------------
  // Egress TREADY is held low while A (LPN crossing M as in run_case) and B (PN[31:0] in the
  // far half, so B waits for A's verdict) are sent and settle: A's last beat, and so its
  // verdict, waits for the egress. Then C is sent and TREADY is raised k cycles after C's
  // burst starts (k < 0: before it): when A's verdict comes two cycles before C's check,
  // B is recovered again in the cycle before C's check. C's PN[31:0] recovers into the 2^31
  // block of M from the state A leaves, and into the next 2^32 from the state B leaves: B's
  // PN is at or above C's T - 1, so C must wait for B's verdict; C is protected under the PN
  // recovered in frame order (or, c_late, under the PN of the state A leaves, so its ICV
  // fails). Every frame against the model; the probe counts the timings made.
  task run_bypass_case(logic [PN_W-1:0] m, logic [WINDOW_W-1:0] w, bit c_late, int k, string tag);
    jice_il_frame              fs   [$];
    jice_il_frame              fc   [$];
    jice_il_frame              fa;
    jice_il_frame              fb;
    logic         [  PN_W-1:0] d;
    logic         [  PN_W-1:0] e;
    logic         [  PN_W-1:0] n0;
    logic         [  PN_W-1:0] pa;
    logic         [  PN_W-1:0] na;
    logic         [  PN_W-1:0] pb;
    logic         [  PN_W-1:0] pc;
    logic         [  PN_W-1:0] pc_a;
    logic         [  PN_W-1:0] tc;
    logic         [PN32_W-1:0] xb;
    logic         [PN32_W-1:0] xc;
    int unsigned               kc;
    int unsigned               kr;
    int unsigned               hits;
    string                     what;
    what = $sformatf(
        "%s: bypass case, M %h, window %0d, C %s, TREADY %0d cycles after C",
        tag,
        m,
        w,
        c_late ? "late" : "good",
        k
    );
    env.phase_name = {"il_xpn_inflight: ", what};
    d = PN_W'($urandom_range(4, 1));
    e = PN_W'($urandom_range(3, 0));
    n0 = m - d + PN_W'(w);  // LPN = M - d
    pa = m + PN_W'(w) - 64'd1 + e;  // A leaves LPN = M + e
    set_rx(cx, n0, w, 1'b1);
    fa = xpn_rx(cx, pa, 1'b0, BYP_A_SEC, "bypass case A", BYP_A_AAD);
    na = env.il_seq.attr(cx).rx_next_pn;
    xb = PN32_W'(m + P31 + PN_W'(w) + PN_W'($urandom_range(BYP_SPAN, 0)));
    pb = xpn_recover(xb, na, w);
    if (pb == xpn_recover(xb, n0, w)) begin
      jice_tb_log::error(
          $sformatf(
          "test construction: B (PN[31:0] %h) recovers %h from both LPNs, %s", xb, pb, what));
    end
    fb     = xpn_rx(cx, pb, 1'b0, $urandom_range(BYP_B_SEC, 1), "bypass case B", BYP_B_AAD);
    fb.gap = 0;
    xc     = PN32_W'(m + e + PN_W'($urandom_range(BYP_SPAN, 1)));
    pc_a   = xpn_recover(xc, na, w);
    pc     = xpn_recover(xc, env.il_seq.attr(cx).rx_next_pn, w);
    // C's T - 1 from the state A leaves: (pc_a[63:31] + 1) * 2^31 + window - 1.
    tc     = (((pc_a >> 31) + 64'd1) << 31) + PN_W'(w) - 64'd1;
    if (pc == pc_a || pb < tc) begin
      jice_tb_log::error($sformatf(
                         {
                           "test construction: C (PN[31:0] %h) recovers %h and %h, ",
                           "B's PN %h, T - 1 %h, %s"
                         },
                         xc,
                         pc_a,
                         pc,
                         pb,
                         tc,
                         what
                         ));
    end
    fc.push_back(xpn_rx(
                 cx,
                 c_late ? pc_a : pc,
                 1'b0,
                 short_len(),
                 c_late ? "bypass case C, under the PN before B" : "bypass case C"
                 ));
    fc[0].gap = 0;
    jice_probe::il_clear();
    jice_probe::il_on     = 1'b1;
    env.axis_s.ready_rate = 0;
    fs.push_back(fa);
    fs.push_back(fb);
    burst(fs);
    repeat (BYP_SETTLE) @(posedge env.axis_m.vif.clk);
    kc = (k < 0) ? -k : 0;
    kr = (k > 0) ? k : 0;
    fork
      begin
        repeat (kc) @(posedge env.axis_m.vif.clk);
        burst(fc);
      end
      begin
        repeat (kr) @(posedge env.axis_m.vif.clk);
        env.axis_s.ready_rate = 100;
      end
    join
    phase_end(what, '{cx});
    jice_probe::il_on = 1'b0;
    hits = jice_probe::pr_retry_then_check(cx);
    n_byp_cases++;
    if (hits > 0) begin
      n_byp_hit++;
      byp_hit_at = {byp_hit_at, $sformatf(" %0d", k)};
    end
    jice_tb_log::debug(1, $sformatf("%s: %0d second recoveries followed by a check", what, hits));
  endtask

  // Idle ingress cycles between A's last beat and B's first.
  static function longint unsigned gap_of(jice_il_frame fa, jice_il_frame fb);
    if (fb.t_in_first <= fa.t_in_last) return 0;
    return fb.t_in_first - fa.t_in_last - 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Body
  // ---------------------------------------------------------------------------------------
  virtual task body();
    logic [PN_W-1:0] ms[$];
    string names[$];
    logic [PN32_W-1:0] ke;
    logic [PN32_W-1:0] ko;
    logic [WINDOW_W-1:0] w;
    int unsigned i;
    env.phase_name = "il_xpn_inflight: set-up";
    il_start();
    cx = cfg.num_ctx - 1;
    co = cfg.num_ctx - 2;
    cn = 2;
    env.install_xpn(cx, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install_xpn(co, cfg.rand_ks(), jice_ctx_table::rand_key(), jice_ctx_table::rand_salt());
    env.install(cn, cfg.rand_ks(), jice_ctx_table::rand_key());
    env.il_seq.set_attrs(cx, {$urandom, $urandom}, 64'd0, '1, 64'd1, 32'd0, 1'b1);
    env.il_seq.set_attrs(co, {$urandom, $urandom}, 64'h3_0000_0000, '1, 64'h5_7FFF_FF00, 32'd8,
                         1'b1);
    env.il_seq.set_attrs(cn, {$urandom, $urandom}, 64'd1000, '1, 64'd2000, 32'd4, 1'b1);
    // Multiples of 2^31: K = M / 2^31 odd and even.
    ke = 32'($urandom_range(32'h7FFF_FFFF, 2)) & ~32'h1;  // even k
    ko = ke | 32'h1;  // odd k
    ms = '{
        P31,
        P32,
        {ko, 32'h0},
        {ke, 32'h0} + P31,
        {ko, 32'h0} + P31,
        {32'hFFFF_FFFE, 32'h0},
        {32'hFFFF_FFFE, 32'h0} + P31
    };
    names = '{
        "2^31",
        "2^32",
        "k * 2^32 (k odd)",
        "k * 2^32 + 2^31 (k even)",
        "k * 2^32 + 2^31 (k odd)",
        "(2^32 - 2) * 2^32",
        "(2^32 - 2) * 2^32 + 2^31"
    };
    i = 0;
    foreach (ms[mi]) begin
      for (int unsigned tm = 0; tm < N_TIMINGS; tm++) begin
        case ((i + mi) % 4)
          0: w = 32'd0;
          1: w = 32'($urandom_range(64, 1));
          2: w = 32'h0010_0000;
          default: w = 32'($urandom_range(32'h4000_0000, 32'h0001_0000));
        endcase
        run_case(ms[mi], w, (i % 4) != 3, (i % 5) == 2, (i + mi) % 3, tm, names[mi]);
        i++;
      end
    end
    // Bypass cases: TREADY raised at every offset from C's burst in BYP_K_MIN..BYP_K_MAX,
    // over the multiples of 2^31 with room above them, window 0, small and large.
    for (int k = BYP_K_MIN; k <= BYP_K_MAX; k++) begin
      int unsigned bi;
      bi = int'(k - BYP_K_MIN);
      case (bi % 3)
        0: w = 32'd0;
        1: w = 32'($urandom_range(64, 1));
        default: w = 32'h0010_0000;
      endcase
      run_bypass_case(ms[bi%5], w, (bi % 4) == 3, k, names[bi%5]);
    end
    jice_tb_log::info($sformatf(
                      {
                        "il_xpn_inflight: %0d bypass cases, %0d with a second recovery ",
                        "followed by a check of the context (TREADY offsets%s)"
                      },
                      n_byp_cases,
                      n_byp_hit,
                      byp_hit_at
                      ));
    if (n_byp_hit == 0) begin
      jice_tb_log::error(
          "no bypass case recovered a frame again in the cycle before a check of its context");
    end
    il_expect(n_cases * 2 + n_byp_cases * 3);
    jice_tb_log::info($sformatf(
                      {
                        "il_xpn_inflight: %0d cases, %0d B frames discriminating, %0d read ",
                        "before A's verdict (%0d of them directly behind A)"
                      },
                      n_cases,
                      n_disc,
                      n_inflight,
                      n_inflight_b2b
                      ));
    if (n_disc != n_cases) begin
      jice_tb_log::error($sformatf("%0d of %0d cases discriminate", n_disc, n_cases));
    end
    if (n_b_first != n_cases || 3 * n_inflight < n_cases || n_inflight_b2b == 0) begin
      jice_tb_log::error($sformatf(
                         "only %0d of %0d B frames were read before A's verdict (%0d checked)",
                         n_inflight,
                         n_cases,
                         n_b_first
                         ));
    end
    expect_verdicts('{ST_OK, ST_REPLAY, ST_AUTH_FAIL});
  endtask

endclass : jice_test_il_xpn_inflight
