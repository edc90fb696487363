// jice_stream_pnrec: packet-number recovery of the receive frames of XPN contexts (IEEE Std
//           802.1AE-2018, clause 10.6.2), exact with earlier frames of the context in flight.
// Function: from the next PN and window of the frame's check and the SecTAG PN x: LPN = next
//           PN - window (0 when the window is at or above next PN), PN[63:32] = LPN[63:32] +
//           (LPN[31] & ~x[31]), PN[31:0] = x; PN + 1 (saturating at 2^64-1) and PN + window.
//           The frame waits when an earlier frame of its context with its verdict pending has
//           a recovered PN at or above T - 1, T = (PN[63:31] + 1) * 2^31 + window (by passing
//           it would move LPN into a later 2^31 block than the one the PN was found from), or
//           has no final PN yet; a waiting FIFO head is recovered again from its record's next
//           PN once no frame ahead of it of its context has a verdict pending.
// Latency:  a frame entered in cycle t (its check) is on the FIFO output and on rec_* (a
//           pulse) in t+3 unless it waits. t: input register with the mask of earlier frames;
//           t+1: 33-bit adds of the halves, next PN[63:32] - 1, + 1, + 2, x + 1, x + window,
//           the window terms of T - 1; t+2: 3:1 selection of PN[63:32] and 4:1 of T - 1,
//           compares with the earlier frames' PNs, wait flag, FIFO push; t+3: the high halves
//           of PN + 1 and PN + window. A second recovery takes the same stages.
// Handshakes: in_valid_i and rec_valid_o are pulses; hi_valid_o/hi_pop_i pop the FIFO
//           (first-word fall-through) in frame order. The caller bounds the frames between
//           entry and pop by DEPTH (its check credits), so the FIFO never overflows.
`include "jice_assert.svh"

module jice_stream_pnrec #(
    parameter int unsigned IDX_W  = 3,  // frame table index
    parameter int unsigned DEPTH  = 2,  // frames between entry and pop at most
    parameter int unsigned FRAMES = 8   // frame table records
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    // receive frame of an XPN context at its check
    input  logic                                                 in_valid_i,
    input  logic                        [             IDX_W-1:0] in_idx_i,
    input  logic                        [   jice_pkg::CTX_W-1:0] in_ctx_i,
    input  logic                        [    jice_pkg::PN_W-1:0] in_rx_next_i,  // check's
    input  logic                        [jice_pkg::WINDOW_W-1:0] in_win_i,
    input  logic                        [  jice_pkg::PN32_W-1:0] in_x_i,        // PN[31:0]
    // the frame table's records, its head index, the head's verdict taken in this cycle
    input  jice_stream_pkg::il_pnview_t [            FRAMES-1:0] view_i,
    input  logic                        [             IDX_W-1:0] hd_idx_i,
    input  logic                                                 vd_take_i,
    // recovered PN and its sums, to the frame table
    output logic                                                 rec_valid_o,
    output logic                        [             IDX_W-1:0] rec_idx_o,
    output logic                        [    jice_pkg::PN_W-1:0] rec_pn_o,
    output logic                        [    jice_pkg::PN_W-1:0] rec_inc_o,     // saturating
    output logic                        [      jice_pkg::PN_W:0] rec_sum_o,     // PN + window
    output logic                                                 rec_max_o,     // 2^64-1
    // recovered PN[63:32] to the head of the check FIFO, in frame order
    output logic                                                 hi_valid_o,
    input  logic                                                 hi_pop_i,
    output logic                        [  jice_pkg::PN32_W-1:0] hi_o,
    output logic                        [             IDX_W-1:0] hi_idx_o
);

  import jice_pkg::*;
  import jice_stream_pkg::*;

  localparam int unsigned HW = PN32_W;  // one half of a PN
  localparam int unsigned LW = HW - 1;  // bits of a 2^31 block
  localparam int unsigned ENT_W = IDX_W + HW + 1 + WINDOW_W;  // FIFO entry

  `JICE_STATIC_ASSERT(g_pn_chk, (PN_W == 2 * HW) && (WINDOW_W == HW),
                      "jice_stream_pnrec: PN halves and window must be 32 bits")
  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 1, "jice_stream_pnrec: DEPTH must be at least 1")
  `JICE_STATIC_ASSERT(g_frames_chk, (FRAMES >= 1) && (FRAMES <= (1 << IDX_W)),
                      "jice_stream_pnrec: FRAMES must be 1..2^IDX_W")

  // Second recovery of the waiting FIFO head: none, in the stages, result in rt_hi_q.
  typedef enum logic [1:0] {
    RT_IDLE = 2'd0,
    RT_RUN  = 2'd1,
    RT_DONE = 2'd2
  } rt_state_e;

  // Record j lies ahead of record w in arrival order (the ring from the head to w).
  function automatic logic ahead_of(logic [IDX_W-1:0] jj, logic [IDX_W-1:0] hd,
                                    logic [IDX_W-1:0] w);
    if (hd <= w) return (jj >= hd) && (jj < w);
    return (jj >= hd) || (jj < w);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  // FIFO of recovered halves and the second recovery
  logic                     fifo_ready;
  logic                     fifo_push;
  logic                     f_valid;  // FIFO head
  logic      [   IDX_W-1:0] f_idx;
  logic      [      HW-1:0] f_hi;
  logic                     f_wait;
  logic      [WINDOW_W-1:0] f_win;
  rt_state_e                rt_q;
  logic      [      HW-1:0] rt_hi_q;
  logic      [  FRAMES-1:0] w_block;  // records ahead of the waiting head that may still push
  logic                     rt_go;
  logic      [   CTX_W-1:0] w_ctx;

  // Stage 0: the check's values (the next PN is formed late in the check cycle, after the
  // verdict's push decision, so no arithmetic follows it in that cycle) or a second recovery
  logic      [  FRAMES-1:0] mask_in;  // earlier frames of the context, verdict pending
  logic                     v0_q;
  logic                     rt0_q;
  logic      [   IDX_W-1:0] idx0_q;
  logic      [    PN_W-1:0] rx0_q;
  logic      [WINDOW_W-1:0] win0_q;
  logic      [      HW-1:0] x0_q;
  logic      [  FRAMES-1:0] mask0_q;
  logic      [         1:0] e0;  // floor((2^31 + window - 1) / 2^31)

  // Stage 1
  logic                     v1_q;
  logic                     rt1_q;
  logic      [   IDX_W-1:0] idx1_q;
  logic      [        HW:0] lo1_q;  // {borrow, LPN[31:0] before saturation}
  logic      [      HW-1:0] hi1_q;  // next PN[63:32]
  logic      [      HW-1:0] hp1_q;  // next PN[63:32] + 1
  logic                     hp1c_q;  // ... carries out of 32 bits
  logic      [      HW-1:0] hp2_q;  // next PN[63:32] + 2
  logic                     hp2c_q;  // ... carries out of 32 bits
  logic      [      HW-1:0] hm1_q;  // next PN[63:32] - 1
  logic                     hz1_q;  // next PN[63:32] is zero
  logic                     x31_1_q;
  logic      [        HW:0] inc1_q;  // x + 1 with its carry
  logic      [        HW:0] sum1_q;  // x + window with its carry
  logic      [      HW-1:0] x1_q;
  logic      [  FRAMES-1:0] mask1_q;
  logic      [WINDOW_W-1:0] win1_q;
  logic      [      LW-1:0] tlo1_q;  // (window - 1)[30:0]: T - 1 bits [30:0]
  logic      [         1:0] ts1_q;  // x[31] + e: T - 1 = {PN[63:32] + s[1], s[0], tlo}

  // Stage 2
  logic                     borrow;
  logic                     lpn_sat;
  logic                     lpn31;
  logic                     up;  // LPN[31] & ~x[31]
  logic                     sel_p1;
  logic                     sel_m1;
  logic      [      HW-1:0] hi_sel;
  logic      [        HW:0] thr_hi;  // (T - 1)[64:32]
  logic      [      PN_W:0] thr;  // T - 1
  logic                     thr_never;  // no next PN of 64 bits reaches T
  logic      [  FRAMES-1:0] hit;
  logic                     wait_d;
  logic                     v2_q;
  logic                     rt2_q;
  logic                     wait2_q;
  logic      [   IDX_W-1:0] idx2_q;
  logic      [      HW-1:0] hi2_q;
  logic      [      HW-1:0] x2_q;
  logic      [        HW:0] inc2_q;
  logic      [        HW:0] sum2_q;

  // Stage 3
  logic                     inc_sat;

  // ---------------------------------------------------------------------------------------
  // Stage 0. The mask: every checked receive frame of the same context ahead of this one
  // (checked before it: the check is in order) that may still raise next PN, whose verdict
  // was not taken before this cycle nor in it (a verdict of this cycle is in the check's
  // next PN through the s2 snoop; a later one is not). A second recovery of the waiting FIFO
  // head enters when no check does, with its record's next PN (final by then), its window
  // from the FIFO entry, x from the record and no mask.
  // ---------------------------------------------------------------------------------------
  for (genvar j = 0; j < FRAMES; j++) begin : g_mask
    assign mask_in[j] = view_i[j].cand && (view_i[j].ctx == in_ctx_i) &&
                        !(vd_take_i && (hd_idx_i == IDX_W'(j)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v0_q  <= 1'b0;
      rt0_q <= 1'b0;
    end else begin
      v0_q  <= in_valid_i || rt_go;
      rt0_q <= rt_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      idx0_q  <= in_idx_i;
      rx0_q   <= in_rx_next_i;
      win0_q  <= in_win_i;
      x0_q    <= in_x_i;
      mask0_q <= mask_in;
    end else if (rt_go) begin
      idx0_q  <= f_idx;
      rx0_q   <= view_i[f_idx].rx_next;
      win0_q  <= f_win;
      x0_q    <= view_i[f_idx].pn[HW-1:0];
      mask0_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1: 32-bit adds side by side: LPN[31:0] with its borrow, the neighbours of next
  // PN[63:32], x + 1 and x + window; the window terms of T - 1 (compares and a 31-bit
  // decrement of the registered window, beside the adds)
  // ---------------------------------------------------------------------------------------
  assign e0 = (win0_q == '0) ? 2'd0 : ((win0_q > {1'b1, {LW{1'b0}}}) ? 2'd2 : 2'd1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q  <= 1'b0;
      rt1_q <= 1'b0;
    end else begin
      v1_q  <= v0_q;
      rt1_q <= rt0_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v0_q) begin
      idx1_q  <= idx0_q;
      lo1_q   <= {1'b0, rx0_q[HW-1:0]} - {1'b0, win0_q};
      hi1_q   <= rx0_q[PN_W-1:HW];
      hp1_q   <= rx0_q[PN_W-1:HW] + HW'(1);
      hp1c_q  <= &rx0_q[PN_W-1:HW];
      hp2_q   <= rx0_q[PN_W-1:HW] + HW'(2);
      hp2c_q  <= &rx0_q[PN_W-1:HW+1];
      hm1_q   <= rx0_q[PN_W-1:HW] - HW'(1);
      hz1_q   <= (rx0_q[PN_W-1:HW] == '0);
      x31_1_q <= x0_q[HW-1];
      inc1_q  <= {1'b0, x0_q} + (HW + 1)'(1);
      sum1_q  <= {1'b0, x0_q} + {1'b0, win0_q};
      x1_q    <= x0_q;
      mask1_q <= mask0_q;
      win1_q  <= win0_q;
      tlo1_q  <= win0_q[LW-1:0] - LW'(1);
      ts1_q   <= 2'(x0_q[HW-1]) + e0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: PN[63:32] by a 3:1 selection. A borrow from the low half makes LPN[63:32] =
  // next PN[63:32] - 1; with next PN[63:32] zero the borrow means the window is at or
  // above next PN, and LPN is 0 (saturated). PN[63:32] = LPN[63:32] + (LPN[31] & ~x[31]).
  // ---------------------------------------------------------------------------------------
  assign borrow  = lo1_q[HW];
  assign lpn_sat = borrow && hz1_q;
  assign lpn31   = lo1_q[HW-1] && !lpn_sat;
  assign up      = lpn31 && !x31_1_q;
  // LPN[63:32] + up is next PN[63:32] - 1 (borrow, no up), + 1 (up, no borrow), else next
  // PN[63:32] (saturated LPN: next PN[63:32] is zero and up is clear).
  assign sel_p1  = up && !borrow;
  assign sel_m1  = borrow && !up && !lpn_sat;
  assign hi_sel  = sel_p1 ? hp1_q : (sel_m1 ? hm1_q : hi1_q);

  // T - 1 = PN[63:31] * 2^31 + 2^31 + window - 1 = {PN[63:32] + s[1], s[0], (window -
  // 1)[30:0]}, with PN[63:32] before its 32-bit wrap (33 bits), selected from the registered
  // neighbours of next PN[63:32] by the same selection: no add in this cycle.
  always_comb begin
    if (sel_m1) begin
      thr_hi = ts1_q[1] ? {1'b0, hi1_q} : {1'b0, hm1_q};
    end else if (sel_p1) begin
      thr_hi = ts1_q[1] ? {hp2c_q, hp2_q} : {hp1c_q, hp1_q};
    end else begin
      thr_hi = ts1_q[1] ? {hp1c_q, hp1_q} : {1'b0, hi1_q};
    end
  end

  assign thr       = {thr_hi, ts1_q[0], tlo1_q};
  assign thr_never = thr[PN_W] || (&thr[PN_W-1:0]);

  // An earlier frame of the mask holds the frame back when it has no final recovered PN
  // (it waits itself, or its second recovery is not done), or when its PN + 1, if it
  // passes, reaches T: PN >= T - 1 (the saturated PN + 1 of 2^64-1 reaches T only below
  // 2^64 - 1, hence thr_never). The frame one cycle ahead, in stage 3, is taken from its
  // stage registers: its record is written at the end of this cycle.
  for (genvar j = 0; j < FRAMES; j++) begin : g_hit
    logic            byp;
    logic [PN_W-1:0] pj;
    logic            pend;
    assign byp    = v2_q && (idx2_q == IDX_W'(j));
    assign pj     = byp ? {hi2_q, x2_q} : view_i[j].pn;
    assign pend   = byp ? wait2_q : view_i[j].pend;
    assign hit[j] = mask1_q[j] && (pend || (!thr_never && (pj >= thr[PN_W-1:0])));
  end

  assign wait_d = v1_q && !rt1_q && (|hit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q  <= 1'b0;
      rt2_q <= 1'b0;
    end else begin
      v2_q  <= v1_q;
      rt2_q <= rt1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q) begin
      wait2_q <= wait_d;
      idx2_q  <= idx1_q;
      hi2_q   <= hi_sel;
      x2_q    <= x1_q;
      inc2_q  <= inc1_q;
      sum2_q  <= sum1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // FIFO of PN[63:32], wait flag and window of each frame between its stage 2 and the pop
  // of its check result; the second recovery of a waiting head
  // ---------------------------------------------------------------------------------------
  assign fifo_push = v1_q && !rt1_q;

  jice_fifo #(
      .WIDTH       (ENT_W),
      .DEPTH       (DEPTH),
      .RAM         (1'b0),
      .CLEAR_ON_POP(1'b0)
  ) u_hi_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  ({idx1_q, hi_sel, wait_d, win1_q}),
      .out_valid_o(f_valid),
      .out_ready_i(hi_pop_i),
      .out_data_o ({f_idx, f_hi, f_wait, f_win}),
      .count_o    ()
  );

  // The waiting head is recovered again when no record ahead of it of its context may
  // still raise next PN (a verdict taken in cycle v clears its record from v + 1, when its
  // push is in the head's copy) and no check enters stage 0 in this cycle.
  assign w_ctx = view_i[f_idx].ctx;
  for (genvar j = 0; j < FRAMES; j++) begin : g_block
    assign w_block[j] = view_i[j].cand && (view_i[j].ctx == w_ctx) && ahead_of(
        IDX_W'(j), hd_idx_i, f_idx
    );
  end

  assign rt_go = f_valid && f_wait && (rt_q == RT_IDLE) && !(|w_block) && !in_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rt_q <= RT_IDLE;
    end else begin
      case (rt_q)
        RT_IDLE: if (rt_go) rt_q <= RT_RUN;
        RT_RUN:  if (v1_q && rt1_q) rt_q <= RT_DONE;
        RT_DONE: if (hi_pop_i) rt_q <= RT_IDLE;
        default: rt_q <= RT_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (v1_q && rt1_q) begin
      rt_hi_q <= hi_sel;
    end
  end

  assign hi_valid_o  = f_valid && (!f_wait || (rt_q == RT_DONE));
  assign hi_o        = f_wait ? rt_hi_q : f_hi;
  assign hi_idx_o    = f_idx;

  // ---------------------------------------------------------------------------------------
  // Stage 3: high halves of PN + 1 and PN + window from the registered carries. PN + 1
  // saturates: the all-ones PN is the only one whose increment carries out of 64 bits, and
  // its next PN stays all ones (the OR follows the add; both halves are then all ones); the
  // same term marks the PN whose push sets RX_EXH. A waiting frame writes nothing.
  // ---------------------------------------------------------------------------------------
  assign inc_sat     = inc2_q[HW] && (&hi2_q);
  assign rec_valid_o = v2_q && !wait2_q;
  assign rec_idx_o   = idx2_q;
  assign rec_pn_o    = {hi2_q, x2_q};
  assign rec_inc_o   = {hi2_q + HW'(inc2_q[HW]), inc2_q[HW-1:0]} | {PN_W{inc_sat}};
  assign rec_sum_o   = {{1'b0, hi2_q} + (HW + 1)'(sum2_q[HW]), sum2_q[HW-1:0]};
  assign rec_max_o   = inc_sat;

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = ^{fifo_ready, rt2_q};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(in_known_a, in_valid_i)
  `JICE_ASSERT_KNOWN(pop_known_a, hi_pop_i)
  `JICE_ASSERT(fifo_room_a, fifo_push |-> fifo_ready)
  `JICE_ASSERT(pop_valid_a, hi_pop_i |-> hi_valid_o)
  `JICE_ASSERT_HS(hi_hs, hi_valid_o, hi_pop_i, {hi_o, hi_idx_o})
  `JICE_ASSERT_ONEHOT0(sel_a, {sel_p1, sel_m1})
  `JICE_ASSERT_ONEHOT0(src_a, {in_valid_i, rt_go})
  `JICE_ASSERT(idx_range_a, f_valid |-> (32'(f_idx) < FRAMES))
  // The mask holds only records ahead of the frame in arrival order, still recorded and
  // checked when the compare is made.
  for (genvar j = 0; j < FRAMES; j++) begin : g_mask_chk
    `JICE_ASSERT(mask_ahead_a, in_valid_i && mask_in[j] |-> ahead_of(IDX_W'(j), hd_idx_i, in_idx_i))
    `JICE_ASSERT(mask_held_a, v1_q && mask1_q[j] |-> view_i[j].chk)
  end
  // The second recovery: only for the waiting head, one at a time, with the head's index;
  // the head is not offered before its result.
  `JICE_ASSERT(rt_head_a, (rt_q != RT_IDLE) |-> f_valid && f_wait)
  `JICE_ASSERT(rt_res_a, v1_q && rt1_q |-> (rt_q == RT_RUN) && (idx1_q == f_idx))
  `JICE_ASSERT(rt_one_a, v0_q && rt0_q |-> !(v1_q && rt1_q) && !(v2_q && rt2_q))
  `JICE_ASSERT(rt_offer_a, hi_valid_o && f_wait |-> (rt_q == RT_DONE))
  `JICE_ASSERT(rt_pop_a, hi_pop_i && f_wait |-> (rt_q == RT_DONE))

  // Cover points: PN[63:32] recovered as LPN[63:32] + 1 and as LPN[63:32] with LPN[31]
  // set, LPN saturated at 0, the low-half borrow, the saturated next PN; a frame waiting
  // for the verdicts of earlier frames of its context, and its second recovery.
  `JICE_COVER(c_hi_up, v1_q && up)
  `JICE_COVER(c_hi_same, v1_q && lpn31 && !up)
  `JICE_COVER(c_lpn_sat, v1_q && lpn_sat)
  `JICE_COVER(c_lpn_borrow, v1_q && borrow && !lpn_sat)
  `JICE_COVER(c_inc_sat, v2_q && inc_sat)
  `JICE_COVER(rec_wait_c, wait_d)
  `JICE_COVER(rec_retry_c, v1_q && rt1_q)
  `JICE_COVER(rec_byp_c, v1_q && v2_q && mask1_q[idx2_q])

`ifndef SYNTHESIS
  // The recovery and the sums against the formula on 64 bits, from copies of the inputs.
  logic [    PN_W-1:0] rx1_sim_q;
  logic [WINDOW_W-1:0] win1_sim_q;
  logic [WINDOW_W-1:0] win2_sim_q;
  logic [    PN_W-1:0] lpn_ref;
  logic [      HW-1:0] hi_ref;
  logic [    PN_W-1:0] inc_ref;
  logic [      PN_W:0] sum_ref;

  always_ff @(posedge clk_i) begin
    if (v0_q) begin
      rx1_sim_q  <= rx0_q;
      win1_sim_q <= win0_q;
    end
    if (v1_q) begin
      win2_sim_q <= win1_sim_q;
    end
  end

  // PN[63:32] that IEEE Std 802.1AE-2018, 10.6.2 recovers for x from next PN n, window w.
  function automatic logic [HW-1:0] rec_hi(logic [PN_W-1:0] n, logic [WINDOW_W-1:0] w,
                                           logic [HW-1:0] x);
    logic [PN_W-1:0] l;
    l = (PN_W'(w) >= n) ? '0 : n - PN_W'(w);
    return l[PN_W-1:HW] + HW'(l[HW-1] && !x[HW-1]);
  endfunction

  always_comb begin
    lpn_ref = ({32'd0, win1_sim_q} >= rx1_sim_q) ? '0 : rx1_sim_q - PN_W'(win1_sim_q);
    hi_ref  = lpn_ref[PN_W-1:HW] + HW'(lpn_ref[HW-1] && !x1_q[HW-1]);
    inc_ref = (rec_pn_o == '1) ? '1 : rec_pn_o + PN_W'(1);
    sum_ref = (PN_W + 1)'(rec_pn_o) + (PN_W + 1)'(win2_sim_q);
  end

  `JICE_ASSERT(hi_ref_a, v1_q |-> (hi_sel == hi_ref))
  `JICE_ASSERT(inc_ref_a, v2_q |-> (rec_inc_o == inc_ref))
  `JICE_ASSERT(sum_ref_a, v2_q |-> (rec_sum_o == sum_ref))
  `JICE_ASSERT(max_ref_a, v2_q |-> (rec_max_o == (rec_pn_o == '1)))

  // The wait flag against the formula, independently of T: the frame does not wait exactly
  // when every earlier frame of its mask has a final PN and the PN recovered from the next
  // PN that frame leaves if it passes (its PN + 1, saturated, when above the frame's next
  // PN) is the frame's own PN.
  logic same_all;
  logic any_pend;
  always_comb begin
    same_all = 1'b1;
    any_pend = 1'b0;
    for (int j = 0; j < FRAMES; j++) begin
      logic [PN_W-1:0] pj;
      logic [PN_W-1:0] nj;
      logic            pend;
      pj   = (v2_q && (idx2_q == IDX_W'(j))) ? {hi2_q, x2_q} : view_i[j].pn;
      pend = (v2_q && (idx2_q == IDX_W'(j))) ? wait2_q : view_i[j].pend;
      nj   = (pj == '1) ? '1 : pj + PN_W'(1);
      nj   = (nj > rx1_sim_q) ? nj : rx1_sim_q;
      if (mask1_q[j]) begin
        any_pend = any_pend || pend;
        if (!pend && (rec_hi(nj, win1_sim_q, x1_q) != hi_sel)) same_all = 1'b0;
      end
    end
  end

  `JICE_ASSERT(wait_exact_a, v1_q && !rt1_q |-> (wait_d == (any_pend || !same_all)))
`endif

endmodule : jice_stream_pnrec
