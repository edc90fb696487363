// jice_stream: inline stream unit (MACsec port): AXI4-Stream ingress and egress of frames,
//           admission with one context read per frame, field split, token generator for the
//           formatter's inline channel, MACsec state (PN check-and-store, replay verdict, PN
//           updates to the context store, the raise of a receive next PN by the register
//           file), egress re-pack with ICV and status.
// Function: jice_stream_in -> jice_stream_admit (first beat) and jice_stream_split (beats)
//           -> jice_stream_tok -> il_tok; jice_stream_state keeps the frame table, the check
//           at the context answer and the logs; jice_stream_eg packs the inline output
//           sequencer's items into egress beats. Frames leave in arrival order.
// Latency:  see the specification, "Inline stream unit", section "Latency budget": first
//           ingress beat to first egress beat about 69 cycles at zonal-gateway with AES-256.
// Handshakes: s_axis, m_axis, ctx_rd, upd, il_tok, il_out valid/ready; ctx_rsp_valid_i,
//           upd_done_i, hp_we_o, pn_evt_valid_o and il_stat_inc_o pulses; raise valid/ready
//           with a raise_done_o pulse. Outputs are flops except s_axis_tready_o,
//           il_out_ready_o, hp_we_o / hp_slot_o and ctx_rd_valid_o / ctx_rd_idx_o (the
//           admission's or the raise's request register, never both).
`include "jice_assert.svh"

module jice_stream
  import jice_pkg::*;
  import jice_stream_pkg::*;
#(
    parameter int unsigned       STRM_DATA_W   = 128,
    parameter int unsigned       NUM_CTX       = 256,
    parameter int unsigned       JOB_SLOTS     = 16,
    parameter int unsigned       INLINE_FRAMES = 8,
    parameter logic        [2:0] KS_MASK       = 3'b111
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // AXI4-Stream ingress (slave)
    input  logic                          s_axis_tvalid_i,
    output logic                          s_axis_tready_o,
    input  logic      [  STRM_DATA_W-1:0] s_axis_tdata_i,
    input  logic      [STRM_DATA_W/8-1:0] s_axis_tkeep_i,
    input  logic                          s_axis_tlast_i,
    input  logic      [      TUSER_W-1:0] s_axis_tuser_i,   // il_sideband_t, first beat
    // AXI4-Stream egress (master)
    output logic                          m_axis_tvalid_o,
    input  logic                          m_axis_tready_i,
    output logic      [  STRM_DATA_W-1:0] m_axis_tdata_o,
    output logic      [STRM_DATA_W/8-1:0] m_axis_tkeep_o,
    output logic                          m_axis_tlast_o,
    output logic      [      TUSER_W-1:0] m_axis_tuser_o,   // il_egress_t, last beat
    // register file
    input  logic                          il_enable_i,      // CTRL.INLINE_EN
    output logic                          pn_evt_valid_o,   // pulse: threshold crossed
    output logic      [        CTX_W-1:0] pn_evt_ctx_o,
    output logic      [    IL_STAT_W-1:0] il_stat_inc_o,    // pulse per frame, register order
    output logic                          idle_o,           // nothing in flight or due
    // register file: receive next-PN raise (CTX_CMD RAISE)
    input  logic                          raise_valid_i,
    output logic                          raise_ready_o,
    input  logic      [        CTX_W-1:0] raise_ctx_i,
    input  logic      [         PN_W-1:0] raise_pn_i,       // the written value W
    output logic                          raise_done_o,     // pulse: the raise took effect
    output logic      [         PN_W-1:0] raise_next_o,     // next PN after it, with done
    // context store: interlock flops and drain answer
    input  logic      [      NUM_CTX-1:0] ctx_valid_i,
    input  logic      [      NUM_CTX-1:0] ctx_hold_i,
    input  logic      [        CTX_W-1:0] drain_ctx_i,
    output logic                          drain_busy_o,     // registered, one cycle behind
    // context store: reads (answer exactly two cycles after acceptance)
    output logic                          ctx_rd_valid_o,
    input  logic                          ctx_rd_ready_i,
    output logic      [        CTX_W-1:0] ctx_rd_idx_o,
    input  logic                          ctx_rsp_valid_i,  // jice_ctx il_rsp_valid_o
    input  ctx_rsp_t                      ctx_rsp_i,        // jice_ctx rd_rsp_o
    // context store: PN updates (read-modify-write of one state field)
    output logic                          upd_valid_o,
    input  logic                          upd_ready_i,
    output logic      [        CTX_W-1:0] upd_idx_o,
    output logic                          upd_rx_o,         // 0 TX PN, 1 RX next PN
    output logic      [         PN_W-1:0] upd_pn_o,
    output logic                          upd_exh_o,        // RX: set RX_EXH
    input  logic                          upd_done_i,       // pulse: word written
    // GHASH job-slot H-power RAM write at the context answer (data: ctx_rsp_i.hpow)
    output logic                          hp_we_o,
    output logic      [       SLOT_W-1:0] hp_slot_o,
    // inline tokens to the formatter's token arbiter
    output logic                          il_tok_valid_o,
    input  logic                          il_tok_ready_i,
    output tok_t                          il_tok_o,
    // inline output sequencer (jice_outseq, inline channel)
    input  logic                          il_out_valid_i,
    output logic                          il_out_ready_o,
    input  out_item_t                     il_out_i
);

  `JICE_STATIC_ASSERT(g_width_chk, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "jice_stream: STRM_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_stream: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(
      g_frames_chk,
      (INLINE_FRAMES >= 1) && (INLINE_FRAMES <= 8) && (JOB_SLOTS + INLINE_FRAMES <= MAX_SLOTS),
      "jice_stream: INLINE_FRAMES must be 1..8, JOB_SLOTS + INLINE_FRAMES <= 32")
  `JICE_STATIC_ASSERT(g_ks_chk, KS_MASK != 3'b000, "jice_stream: KS_MASK must not be empty")

  // ---------------------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------------------
  // ingress head
  logic                      beat_valid;
  logic                      beat_ready;
  il_beat_t                  beat;
  logic                      in_frame;
  logic                      split_beat_valid;
  logic                      split_beat_ready;

  // admission
  logic                      first_valid;
  logic                      first_ok;
  logic                      slot_free;
  logic                      chk_credit;
  logic                      adm_valid;
  il_dec_t                   adm;
  logic      [   SLOT_W-1:0] adm_slot;
  logic                      adm_ctx_ok;
  logic                      adm_rd_valid;
  logic      [    CTX_W-1:0] adm_rd_idx;
  logic                      adm_hold;  // a raise holds the admission this cycle
  logic                      raise_rd_valid;
  logic      [    CTX_W-1:0] raise_rd_idx;

  // split -> token generator, frame length
  logic                      item_valid;
  logic                      item_ready;
  il_item_t                  item;
  logic                      len_valid;
  logic      [   SLOT_W-1:0] len_slot;
  logic      [ IL_LEN_W-1:0] len_bytes;

  // check result
  logic                      chk_valid;
  logic                      chk_ready;
  il_chk_t                   chk;
  logic                      tok_busy;

  // egress <-> frame state
  logic                      head_valid;
  il_frame_t                 head;
  logic                      vd_valid;
  status_e                   vd_status;
  logic                      vd_done;
  status_e                   vd_final;
  logic      [IL_STAT_W-1:0] vd_stat;
  logic                      release_frame;
  logic                      state_idle;

  // ---------------------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------------------
  jice_stream_in #(
      .STRM_DATA_W(STRM_DATA_W)
  ) u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .il_enable_i    (il_enable_i),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_o         (beat),
      .in_frame_o     (in_frame)
  );

  // A first beat enters the split only in the cycle the admission takes its frame; the
  // admission sees it only when the split can take it, so that a frame is admitted once.
  assign first_valid      = beat_valid && beat.first && split_beat_ready;
  assign split_beat_valid = beat_valid && (!beat.first || first_ok);
  assign beat_ready       = split_beat_ready && (!beat.first || first_ok);

  // ---------------------------------------------------------------------------------------
  // Admission
  // ---------------------------------------------------------------------------------------
  jice_stream_admit #(
      .NUM_CTX      (NUM_CTX),
      .JOB_SLOTS    (JOB_SLOTS),
      .INLINE_FRAMES(INLINE_FRAMES)
  ) u_admit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_valid_i(first_valid),
      .first_sb_i   (beat.sb),
      .first_ok_o   (first_ok),
      .ctx_valid_i  (ctx_valid_i),
      .ctx_hold_i   (ctx_hold_i),
      .slot_free_i  (slot_free && !adm_hold),
      .chk_credit_i (chk_credit),
      .rd_valid_o   (adm_rd_valid),
      .rd_ready_i   (ctx_rd_ready_i),
      .rd_idx_o     (adm_rd_idx),
      .adm_valid_o  (adm_valid),
      .adm_o        (adm),
      .adm_slot_o   (adm_slot),
      .adm_ctx_ok_o (adm_ctx_ok)
  );

  // ---------------------------------------------------------------------------------------
  // Field split
  // ---------------------------------------------------------------------------------------
  jice_stream_split #(
      .STRM_DATA_W(STRM_DATA_W)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(split_beat_valid),
      .beat_ready_o(split_beat_ready),
      .beat_i      (beat),
      .beat_slot_i (adm_slot),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item),
      .len_valid_o (len_valid),
      .len_slot_o  (len_slot),
      .len_bytes_o (len_bytes)
  );

  // ---------------------------------------------------------------------------------------
  // Frame state: frame table, context read pipeline, check, logs, verdict
  // ---------------------------------------------------------------------------------------
  jice_stream_state #(
      .NUM_CTX      (NUM_CTX),
      .JOB_SLOTS    (JOB_SLOTS),
      .INLINE_FRAMES(INLINE_FRAMES),
      .KS_MASK      (KS_MASK)
  ) u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .adm_valid_i     (adm_valid),
      .adm_i           (adm),
      .adm_slot_i      (adm_slot),
      .adm_ctx_ok_i    (adm_ctx_ok),
      .slot_free_o     (slot_free),
      .chk_credit_o    (chk_credit),
      .rd_valid_i      (adm_rd_valid),
      .rd_ready_i      (ctx_rd_ready_i),
      .rd_idx_i        (adm_rd_idx),
      .ctx_rsp_valid_i (ctx_rsp_valid_i),
      .ctx_rsp_i       (ctx_rsp_i),
      .hp_we_o         (hp_we_o),
      .hp_slot_o       (hp_slot_o),
      .chk_valid_o     (chk_valid),
      .chk_ready_i     (chk_ready),
      .chk_o           (chk),
      .len_valid_i     (len_valid),
      .len_slot_i      (len_slot),
      .len_bytes_i     (len_bytes),
      .head_valid_o    (head_valid),
      .head_o          (head),
      .vd_valid_i      (vd_valid),
      .vd_status_i     (vd_status),
      .vd_done_o       (vd_done),
      .vd_final_o      (vd_final),
      .vd_stat_o       (vd_stat),
      .release_i       (release_frame),
      .upd_valid_o     (upd_valid_o),
      .upd_ready_i     (upd_ready_i),
      .upd_idx_o       (upd_idx_o),
      .upd_rx_o        (upd_rx_o),
      .upd_pn_o        (upd_pn_o),
      .upd_exh_o       (upd_exh_o),
      .upd_done_i      (upd_done_i),
      .pn_evt_valid_o  (pn_evt_valid_o),
      .pn_evt_ctx_o    (pn_evt_ctx_o),
      .drain_ctx_i     (drain_ctx_i),
      .drain_busy_o    (drain_busy_o),
      .idle_o          (state_idle),
      .raise_valid_i   (raise_valid_i),
      .raise_ready_o   (raise_ready_o),
      .raise_ctx_i     (raise_ctx_i),
      .raise_pn_i      (raise_pn_i),
      .raise_done_o    (raise_done_o),
      .raise_next_o    (raise_next_o),
      .ctx_hold_i      (ctx_hold_i),
      .raise_rd_valid_o(raise_rd_valid),
      .raise_rd_idx_o  (raise_rd_idx),
      .adm_hold_o      (adm_hold)
  );

  // The context read port: the admission's request or the raise's, never both (the raise
  // starts its read only with no admission request pending and holds the admission until
  // its read is accepted).
  assign ctx_rd_valid_o = adm_rd_valid || raise_rd_valid;
  assign ctx_rd_idx_o   = raise_rd_valid ? raise_rd_idx : adm_rd_idx;

  // ---------------------------------------------------------------------------------------
  // Token generator
  // ---------------------------------------------------------------------------------------
  jice_stream_tok u_tok (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .chk_valid_i   (chk_valid),
      .chk_ready_o   (chk_ready),
      .chk_i         (chk),
      .item_valid_i  (item_valid),
      .item_ready_o  (item_ready),
      .item_i        (item),
      .il_tok_valid_o(il_tok_valid_o),
      .il_tok_ready_i(il_tok_ready_i),
      .il_tok_o      (il_tok_o),
      .busy_o        (tok_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Egress
  // ---------------------------------------------------------------------------------------
  jice_stream_eg #(
      .STRM_DATA_W(STRM_DATA_W)
  ) u_eg (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .il_out_valid_i (il_out_valid_i),
      .il_out_ready_o (il_out_ready_o),
      .il_out_i       (il_out_i),
      .head_valid_i   (head_valid),
      .head_i         (head),
      .vd_valid_o     (vd_valid),
      .vd_status_o    (vd_status),
      .vd_done_i      (vd_done),
      .vd_final_i     (vd_final),
      .vd_stat_i      (vd_stat),
      .release_o      (release_frame),
      .il_stat_inc_o  (il_stat_inc_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o)
  );

  // ---------------------------------------------------------------------------------------
  // Idle: no recorded frame, no beat at the ingress or in a partly taken frame, no token
  // due, both logs empty. A beat waiting at the ingress counts until its frame is recorded
  // (the cycle after admission), so no gap opens between the two.
  // ---------------------------------------------------------------------------------------
  logic idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= 1'b1;
    end else begin
      idle_q <= state_idle && !in_frame && !adm_valid && !tok_busy;
    end
  end

  assign idle_o = idle_q;

  // ---------------------------------------------------------------------------------------
  // Cross-module assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(il_tok_valid_known_a, il_tok_valid_o)
  `JICE_ASSERT_KNOWN(m_axis_valid_known_a, m_axis_tvalid_o)
  `JICE_ASSERT_KNOWN(outputs_known_a, {s_axis_tready_o, ctx_rd_valid_o, upd_valid_o, hp_we_o,
                                       pn_evt_valid_o, il_stat_inc_o, drain_busy_o, idle_o,
                                       il_out_ready_o})
  `JICE_ASSERT_HS(ctx_rd_hs, ctx_rd_valid_o, ctx_rd_ready_i, ctx_rd_idx_o)
  `JICE_ASSERT_ONEHOT0(ctx_rd_src_a, {adm_rd_valid, raise_rd_valid})
  `JICE_ASSERT_KNOWN(raise_known_a, {raise_ready_o, raise_done_o})
  `JICE_ASSERT_HS(upd_hs, upd_valid_o, upd_ready_i, {upd_idx_o, upd_rx_o, upd_pn_o, upd_exh_o})
  `JICE_ASSERT_HS(il_out_hs, il_out_valid_i, il_out_ready_o, il_out_i)
  // A first beat moves into the split exactly in its admission cycle.
  `JICE_ASSERT(first_adm_a, (split_beat_valid && split_beat_ready && beat.first) == adm_valid)
`ifndef SYNTHESIS
  localparam logic [SLOT_W-1:0] SLOT_FIRST_V = SLOT_W'(JOB_SLOTS);
  localparam logic [SLOT_W-1:0] SLOT_END_V = SLOT_W'(JOB_SLOTS + INLINE_FRAMES - 1);

  function automatic logic il_slot(logic [SLOT_W-1:0] s);
    return (32'(s) >= JOB_SLOTS) && (32'(s) < JOB_SLOTS + INLINE_FRAMES);
  endfunction

  // Inline tokens, items and H-power writes carry the slot of an inline frame.
  `JICE_ASSERT(tok_slot_a, il_tok_valid_o |-> il_slot(il_tok_o.comp.slot))
  `JICE_ASSERT(tok_chan_a, il_tok_valid_o |-> (il_tok_o.comp.chan == CH_IL))
  `JICE_ASSERT(item_slot_a, item_valid |-> il_slot(item.slot))
  `JICE_ASSERT(hp_slot_a, hp_we_o |-> il_slot(hp_slot_o))

  // Frames keep their arrival order through the split, the check and the token generator:
  // the slot of each stage's next frame follows the admission order.
  logic [SLOT_W-1:0] exp_len_slot_q;
  logic [SLOT_W-1:0] exp_chk_slot_q;

  function automatic logic [SLOT_W-1:0] next_slot(logic [SLOT_W-1:0] s);
    return (s == SLOT_END_V) ? SLOT_FIRST_V : s + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_len_slot_q <= SLOT_FIRST_V;
      exp_chk_slot_q <= SLOT_FIRST_V;
    end else begin
      if (len_valid) begin
        exp_len_slot_q <= next_slot(exp_len_slot_q);
      end
      if (chk_valid && chk_ready) begin
        exp_chk_slot_q <= next_slot(exp_chk_slot_q);
      end
    end
  end

  `JICE_ASSERT(len_order_a, len_valid |-> (len_slot == exp_len_slot_q))
  `JICE_ASSERT(chk_order_a, chk_valid && chk_ready |-> (chk.slot == exp_chk_slot_q))
`endif

endmodule : jice_stream
