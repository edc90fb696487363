// jice_stream_verdict: receive verdict, PN update logs and PN update master of the inline
//           frames.
// Function: the final status and statistics of the head frame (bypass, pre-crypto failure,
//           transmit, replay check with RX_EXH, receive result), the RX push of a good
//           receive frame's next PN in frame order (with RX_EXH for PN 2^64-1); the TX and RX
//           PN logs (jice_stream_log: pending writes, coalescing, forwarding lookup) and the
//           update master, which writes one IL_PN at a time to the context store, TX and RX
//           alternating. A receive next-PN raise (jice_stream_raise) holds the verdicts and
//           makes its push through the same RX push as the frames.
// Latency:  vd_done_o the cycle after the request is taken; a log entry is loaded into the
//           update register in the cycle after it is pending with no write in progress.
// Handshakes: vd_valid_i is held until vd_done_o; it is taken when the RX log has room and
//           no raise holds the verdicts.
//           upd_valid_o/upd_ready_i valid/ready (outputs from flops); upd_done_i a pulse.
//           tx_push_i has room by the check stage's reservations.
`include "jice_assert.svh"

module jice_stream_verdict #(
    localparam int unsigned LC_W = $clog2(jice_stream_pkg::IL_LOG_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    // egress: head frame, verdict, release
    input logic head_valid_i,
    input jice_stream_pkg::il_frame_t head_i,
    input logic vd_valid_i,
    input jice_pkg::status_e vd_status_i,
    output logic vd_done_o,
    output jice_pkg::status_e vd_final_o,
    output logic [6:0] vd_stat_o,
    output logic vd_take_o,  // the head frame's verdict is taken in this cycle
    input logic release_i,
    // receive next-PN raise (jice_stream_raise): verdicts held, its push, RX log room
    input logic raise_hold_i,
    input logic raise_push_i,
    input logic [jice_pkg::CTX_W-1:0] raise_ctx_i,
    input logic [jice_pkg::PN_W-1:0] raise_val_i,
    output logic rx_full_o,
    // RX push of the head frame's next PN or of a raise (to the frame table and the check
    // stage)
    output logic rx_push_o,
    output logic [jice_pkg::CTX_W-1:0] rx_push_ctx_o,
    output logic [jice_pkg::PN_W-1:0] rx_push_val_o,
    output logic rx_push_exh_o,
    output logic rx_push_raise_o,
    // TX log push from the check stage, forwarding lookups of the read pipeline
    input logic tx_push_i,
    input logic [jice_pkg::CTX_W-1:0] tx_push_ctx_i,
    input logic [jice_pkg::PN_W-1:0] tx_push_val_i,
    output logic [LC_W-1:0] tx_count_o,
    input logic [jice_pkg::CTX_W-1:0] look_ctx_i,
    output logic tx_look_hit_o,
    output logic [jice_pkg::PN_W-1:0] tx_look_val_o,
    output logic rx_look_hit_o,
    output logic [jice_pkg::PN_W-1:0] rx_look_val_o,
    output logic rx_look_exh_o,
    // PN updates to the context store
    output logic upd_valid_o,
    input logic upd_ready_i,
    output logic [jice_pkg::CTX_W-1:0] upd_idx_o,
    output logic upd_rx_o,
    output logic [jice_pkg::PN_W-1:0] upd_pn_o,
    output logic upd_exh_o,  // RX: set RX_EXH
    input logic upd_done_i,
    // drain match and idle of the logs and the update master
    input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
    output logic drain_hit_o,  // a log entry of drain_ctx_i
    output logic idle_o  // logs empty, no write pending or in progress
);

  import jice_pkg::*;
  import jice_stream_pkg::*;

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------

  // Verdict
  il_frame_t                 hd_rec;
  logic                      vd_take;
  logic                      vd_busy_q;
  logic                      hd_rx_prot;
  logic                      rep_win;  // PN + window >= next PN
  logic                      rep_ok;
  logic                      rx_advance;
  status_e                   vd_final_d;
  logic      [IL_STAT_W-1:0] vd_stat_d;
  logic                      vd_done_q;
  status_e                   vd_final_q;
  logic      [IL_STAT_W-1:0] vd_stat_q;
  logic                      rx_push;  // a frame's push
  logic                      rx_push_any;  // a frame's or a raise's
  logic      [    CTX_W-1:0] push_ctx;
  logic      [     PN_W-1:0] push_val;
  logic                      push_exh;

  // Logs and update master
  logic                      tx_full;
  logic                      rx_full;
  logic      [     LC_W-1:0] tx_count;
  logic      [     LC_W-1:0] rx_count;
  logic                      tx_look_hit;
  logic      [     PN_W-1:0] tx_look_val;
  logic                      rx_look_hit;
  logic      [     PN_W-1:0] rx_look_val;
  logic                      rx_look_exh;
  logic                      tx_wr_valid;
  logic      [    CTX_W-1:0] tx_wr_ctx;
  logic      [     PN_W-1:0] tx_wr_val;
  logic                      rx_wr_valid;
  logic      [    CTX_W-1:0] rx_wr_ctx;
  logic      [     PN_W-1:0] rx_wr_val;
  logic                      rx_wr_exh;
  logic                      tx_wr_exh;
  logic                      tx_take;
  logic                      rx_take;
  logic                      tx_drain_hit;
  logic                      rx_drain_hit;
  logic                      tx_empty;
  logic                      rx_empty;
  logic                      upd_load;
  logic                      upd_sel_rx;
  logic                      upd_valid_q;
  logic                      upd_out_q;  // taken by the store, not yet written
  logic                      upd_rx_q;
  logic      [    CTX_W-1:0] upd_idx_q;
  logic      [     PN_W-1:0] upd_pn_q;
  logic                      upd_exh_q;
  logic                      upd_last_rx_q;  // the last write was an RX one

  assign hd_rec = head_i;

  // ---------------------------------------------------------------------------------------
  // Receive verdict of the head frame (taken when the RX log has room)
  // ---------------------------------------------------------------------------------------
  assign hd_rx_prot = !hd_rec.bypass && (hd_rec.dir == DIR_DEC) && (hd_rec.pre_status == ST_OK);
  assign vd_take = vd_valid_i && !vd_busy_q && !raise_hold_i && !(hd_rx_prot && rx_full);
  // Replay check without a subtraction: PN + window >= next PN (65 bits). With RX_EXH in
  // the frame's copy (the receive PN space of its XPN context is used up) no frame passes
  // it, whatever the window; with replay protection off it is not applied. A frame never
  // advances next PN past RX_EXH.
  assign rep_win = hd_rec.rep_sum >= {1'b0, hd_rec.rx_next};
  assign rep_ok = !hd_rec.replay_en || (!hd_rec.rx_exh && rep_win);
  assign rx_advance = (vd_status_i == ST_OK) && !hd_rec.rx_exh && (hd_rec.pn >= hd_rec.rx_next);
  assign rx_push = vd_take && hd_rx_prot && rep_ok && rx_advance;

  // The RX push: a frame's next PN, or a raise's value in a cycle the verdicts are held (a
  // raise never carries RX_EXH). Every consumer of the push takes the selected triple.
  assign rx_push_any = rx_push || raise_push_i;
  assign push_ctx = raise_push_i ? raise_ctx_i : hd_rec.ctx;
  assign push_val = raise_push_i ? raise_val_i : hd_rec.pn_inc;
  assign push_exh = !raise_push_i && hd_rec.pn_max;

  always_comb begin
    vd_final_d = vd_status_i;
    vd_stat_d  = '0;
    if (hd_rec.bypass) begin
      vd_final_d                = ST_OK;
      vd_stat_d[IL_STAT_BYPASS] = 1'b1;
    end else if (hd_rec.pre_status != ST_OK) begin
      vd_final_d              = hd_rec.pre_status;
      vd_stat_d[IL_STAT_DROP] = 1'b1;
    end else if (hd_rec.dir == DIR_ENC) begin
      vd_stat_d[IL_STAT_TX_FRAMES]  = 1'b1;
      vd_stat_d[IL_STAT_PN_EXHAUST] = hd_rec.exhaust;
    end else if (!rep_ok) begin
      vd_final_d                = ST_REPLAY;
      vd_stat_d[IL_STAT_REPLAY] = 1'b1;
    end else if (vd_status_i == ST_OK) begin
      vd_stat_d[IL_STAT_RX_FRAMES] = 1'b1;
    end else begin
      vd_stat_d[IL_STAT_AUTH_FAIL] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vd_done_q <= 1'b0;
      vd_busy_q <= 1'b0;
    end else begin
      vd_done_q <= vd_take;
      // The request stays up in the answer's cycle; it is not taken twice.
      vd_busy_q <= vd_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (vd_take) begin
      vd_final_q <= vd_final_d;
      vd_stat_q  <= vd_stat_d;
    end
  end

  assign vd_done_o  = vd_done_q;
  assign vd_final_o = vd_final_q;
  assign vd_stat_o  = vd_stat_q;
  // ---------------------------------------------------------------------------------------
  // PN update logs and the update master (one IL_PN at a time; TX and RX alternate)
  // ---------------------------------------------------------------------------------------
  jice_stream_log #(
      .DEPTH(IL_LOG_DEPTH)
  ) u_tx_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (tx_push_i),
      .push_ctx_i (tx_push_ctx_i),
      .push_val_i (tx_push_val_i),
      .push_exh_i (1'b0),
      .full_o     (tx_full),
      .count_o    (tx_count),
      .look_ctx_i (look_ctx_i),
      .look_hit_o (tx_look_hit),
      .look_val_o (tx_look_val),
      .look_exh_o (),
      .wr_valid_o (tx_wr_valid),
      .wr_take_i  (tx_take),
      .wr_ctx_o   (tx_wr_ctx),
      .wr_val_o   (tx_wr_val),
      .wr_exh_o   (tx_wr_exh),
      .wr_done_i  (upd_done_i && !upd_rx_q),
      .drain_ctx_i(drain_ctx_i),
      .drain_hit_o(tx_drain_hit),
      .empty_o    (tx_empty)
  );

  jice_stream_log #(
      .DEPTH(IL_LOG_DEPTH)
  ) u_rx_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (rx_push_any),
      .push_ctx_i (push_ctx),
      .push_val_i (push_val),
      .push_exh_i (push_exh),
      .full_o     (rx_full),
      .count_o    (rx_count),
      .look_ctx_i (look_ctx_i),
      .look_hit_o (rx_look_hit),
      .look_val_o (rx_look_val),
      .look_exh_o (rx_look_exh),
      .wr_valid_o (rx_wr_valid),
      .wr_take_i  (rx_take),
      .wr_ctx_o   (rx_wr_ctx),
      .wr_val_o   (rx_wr_val),
      .wr_exh_o   (rx_wr_exh),
      .wr_done_i  (upd_done_i && upd_rx_q),
      .drain_ctx_i(drain_ctx_i),
      .drain_hit_o(rx_drain_hit),
      .empty_o    (rx_empty)
  );

  // The register loads the oldest unissued entry of a log when no write is in progress;
  // with both logs waiting, the one not served last goes first.
  assign upd_load   = !upd_valid_q && !upd_out_q && (tx_wr_valid || rx_wr_valid);
  assign upd_sel_rx = rx_wr_valid && (!tx_wr_valid || !upd_last_rx_q);
  assign tx_take    = upd_load && !upd_sel_rx;
  assign rx_take    = upd_load && upd_sel_rx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q   <= 1'b0;
      upd_out_q     <= 1'b0;
      upd_last_rx_q <= 1'b0;
      upd_rx_q      <= 1'b0;
    end else begin
      if (upd_load) begin
        upd_valid_q   <= 1'b1;
        upd_rx_q      <= upd_sel_rx;
        upd_last_rx_q <= upd_sel_rx;
      end else if (upd_ready_i) begin
        upd_valid_q <= 1'b0;
      end
      if (upd_valid_q && upd_ready_i) begin
        upd_out_q <= 1'b1;
      end else if (upd_done_i) begin
        upd_out_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_load) begin
      upd_idx_q <= upd_sel_rx ? rx_wr_ctx : tx_wr_ctx;
      upd_pn_q  <= upd_sel_rx ? rx_wr_val : tx_wr_val;
      upd_exh_q <= upd_sel_rx && rx_wr_exh;
    end
  end

  assign upd_valid_o     = upd_valid_q;
  assign upd_idx_o       = upd_idx_q;
  assign upd_rx_o        = upd_rx_q;
  assign upd_pn_o        = upd_pn_q;
  assign upd_exh_o       = upd_exh_q;

  // ---------------------------------------------------------------------------------------
  // Outputs to the frame table and the check stage; drain match and idle
  // ---------------------------------------------------------------------------------------
  assign rx_push_o       = rx_push_any;
  assign rx_push_ctx_o   = push_ctx;
  assign rx_push_val_o   = push_val;
  assign rx_push_exh_o   = push_exh;
  assign rx_push_raise_o = raise_push_i;
  assign rx_full_o       = rx_full;
  assign tx_count_o      = tx_count;
  assign tx_look_hit_o   = tx_look_hit;
  assign tx_look_val_o   = tx_look_val;
  assign rx_look_hit_o   = rx_look_hit;
  assign rx_look_val_o   = rx_look_val;
  assign rx_look_exh_o   = rx_look_exh;
  assign vd_take_o       = vd_take;
  assign drain_hit_o     = tx_drain_hit || rx_drain_hit;
  assign idle_o          = tx_empty && rx_empty && !upd_valid_q && !upd_out_q;

  // A receive frame refused because RX_EXH is set (assertions and cover).
  logic exh_refuse;
  assign exh_refuse = vd_take && hd_rx_prot && hd_rec.replay_en && hd_rec.rx_exh;

  // Signals that only the assertions read, and the head record's fields this module does
  // not use (slot, lengths and the other fields of the egress).
  logic unused_chk;
  assign unused_chk = ^{rx_count, tx_full, head_valid_i, release_i, hd_rec, tx_wr_exh, exh_refuse};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(vd_known_a, vd_valid_i)
  `JICE_ASSERT_KNOWN(upd_done_known_a, upd_done_i)
  `JICE_ASSERT_HS(upd_hs, upd_valid_o, upd_ready_i, {upd_idx_o, upd_rx_o, upd_pn_o, upd_exh_o})
  // The TX and RX logs never overflow (reservations of the check stage, verdict wait).
  `JICE_ASSERT(tx_room_a, tx_push_i |-> !tx_full)
  `JICE_ASSERT(rx_room_a, rx_push_any |-> !rx_full)
  // A raise holds the verdicts around its push: no verdict while held, and the pushes of a
  // frame and of a raise never coincide.
  `JICE_ASSERT(raise_hold_a, raise_hold_i |-> !vd_take)
  `JICE_ASSERT_ONEHOT0(push_src_a, {rx_push, raise_push_i})
  `JICE_ASSERT(raise_push_hold_a, raise_push_i |-> raise_hold_i)
  `JICE_COVER(c_raise_hold, vd_valid_i && !vd_busy_q && raise_hold_i)
  `JICE_COVER(c_raise_replay, vd_take && hd_rx_prot && hd_rec.rx_raised && !rep_ok)
  // Verdict and release: only for a recorded, checked head frame.
  `JICE_ASSERT(vd_head_a,
               vd_valid_i |-> head_valid_i && hd_rec.chk_done && hd_rec.len_done && !hd_rec.pn_pend)
  `JICE_ASSERT(rel_vd_a, release_i |-> !vd_busy_q)
  // One IL_PN outstanding at a time; the one-hot log selection.
  `JICE_ASSERT(upd_one_a, upd_valid_q |-> !upd_out_q)
  `JICE_ASSERT(upd_done_a, upd_done_i |-> upd_out_q)
  `JICE_ASSERT_ONEHOT0(upd_take_a, {tx_take, rx_take})
  `JICE_COVER(rx_full_wait_c, vd_valid_i && hd_rx_prot && rx_full)
  // RX_EXH: a push carries it exactly for PN 2^64-1 (whose PN + 1 saturates); a frame whose
  // copy has it never pushes and, with replay protection on, fails with REPLAY; the TX log
  // never carries it.
  `JICE_ASSERT(push_exh_pn_a, rx_push |-> (hd_rec.pn_max == (hd_rec.pn == '1)))
  `JICE_ASSERT(push_exh_inc_a, rx_push && hd_rec.pn_max |-> (hd_rec.pn_inc == '1))
  `JICE_ASSERT(exh_no_push_a, rx_push |-> !hd_rec.rx_exh)
  `JICE_ASSERT(exh_replay_a, exh_refuse |-> (vd_final_d == ST_REPLAY) && vd_stat_d[IL_STAT_REPLAY])
  `JICE_ASSERT(upd_exh_rx_a, upd_valid_o && upd_exh_o |-> upd_rx_o)
  `JICE_COVER(rx_exh_c, exh_refuse)
  `JICE_COVER(rx_exh_set_c, rx_push && hd_rec.pn_max)
`ifndef SYNTHESIS
  // Exactness of the PN recovery of XPN receive frames: at the verdict, with every earlier
  // frame's verdict made, the frame's copy of next PN is the final next PN of the frames
  // ahead of it; its PN must be the one IEEE Std 802.1AE-2018, 10.6.2 recovers from it
  // (LPN = next PN - window, or 0; PN[63:32] = LPN[63:32] + (LPN[31] & ~x[31]) on 32 bits).
  // The window is PN + window less PN.
  logic [  PN_W-1:0] xr_win;
  logic [  PN_W-1:0] xr_lpn;
  logic [PN32_W-1:0] xr_hi;
  always_comb begin
    xr_win = PN_W'(hd_rec.rep_sum - {1'b0, hd_rec.pn});
    xr_lpn = (xr_win >= hd_rec.rx_next) ? '0 : hd_rec.rx_next - xr_win;
    xr_hi  = xr_lpn[PN_W-1:PN32_W] + PN32_W'(xr_lpn[PN32_W-1] && !hd_rec.pn[PN32_W-1]);
  end
  // A raise that overwrote the frame's copy after its check is not in its recovery (the
  // recovery is made with next PN as it stood at the frame's check).
  logic xr_chk;
  assign xr_chk = vd_take && hd_rx_prot && hd_rec.xpn_rx && !hd_rec.rx_raised;
  `JICE_ASSERT(xpn_rec_exact_a, xr_chk |-> (hd_rec.pn[PN_W-1:PN32_W] == xr_hi))
`endif

endmodule : jice_stream_verdict
