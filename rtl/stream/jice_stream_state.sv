// jice_stream_state: MACsec state of the inline frames: connects the frame table
//           (jice_stream_ftab), the context read pipeline and check stage with the PN
//           recovery (jice_stream_check), the receive verdict with the TX and RX logs and
//           the PN update master (jice_stream_verdict) and the receive next-PN raise
//           (jice_stream_raise); drain answer and idle registers.
// Latency:  a read accepted in t is answered in t+2: the check, whose result is offered to
//           the token generator in t+2 (the check FIFO is bypassed when empty); an XPN
//           receive frame's result waits in the FIFO until its recovered PN, t+5. PN +
//           window and PN + 1 are added in registered 32-bit halves. Verdict: vd_done_o the
//           cycle after the request is taken. drain_busy_o and idle_o are registered.
// Handshakes: chk_valid_o/chk_ready_i and upd_valid_o/upd_ready_i are valid/ready
//           (outputs from flops). adm_valid_i, len_valid_i, ctx_rsp_valid_i, upd_done_i
//           and release_i are pulses; the admission takes a check credit per frame
//           (chk_credit_o, returned when the token generator pops the result).
//           vd_valid_i is held until vd_done_o; it is taken when the RX log has room.
// Ordering: frames are recorded, checked and released in arrival order. A frame sees every
//           earlier PN update of its context: through the state word (written before its
//           read), the log lookup one cycle after the read, the pushes of the two pipeline
//           cycles and, after its check, the RX pushes applied to its copy. A raise is one
//           more RX push, made with the verdicts held, so it falls between two verdicts.
`include "jice_assert.svh"
module jice_stream_state #(
    parameter int unsigned       NUM_CTX       = 256,
    parameter int unsigned       JOB_SLOTS     = 16,
    parameter int unsigned       INLINE_FRAMES = 8,
    parameter logic        [2:0] KS_MASK       = 3'b111
) (
    input logic clk_i,
    input logic rst_ni,
    // admission
    input logic adm_valid_i,
    input jice_stream_pkg::il_dec_t adm_i,
    input logic [jice_pkg::SLOT_W-1:0] adm_slot_i,
    input logic adm_ctx_ok_i,
    output logic slot_free_o,
    output logic chk_credit_o,
    input logic rd_valid_i,  // admit request
    input logic rd_ready_i,  // il_rd_ready_o
    input logic [jice_pkg::CTX_W-1:0] rd_idx_i,
    // context answer, GHASH H-power write
    input logic ctx_rsp_valid_i,
    input jice_pkg::ctx_rsp_t ctx_rsp_i,
    output logic hp_we_o,
    output logic [jice_pkg::SLOT_W-1:0] hp_slot_o,
    // check result to the token generator (one per frame, in order)
    output logic chk_valid_o,
    input logic chk_ready_i,
    output jice_stream_pkg::il_chk_t chk_o,
    // frame length from the split, at the frame's last beat
    input logic len_valid_i,
    input logic [jice_pkg::SLOT_W-1:0] len_slot_i,
    input logic [jice_stream_pkg::IL_LEN_W-1:0] len_bytes_i,
    // egress: head frame, verdict, release
    output logic head_valid_o,
    output jice_stream_pkg::il_frame_t head_o,
    input logic vd_valid_i,
    input jice_pkg::status_e vd_status_i,
    output logic vd_done_o,
    output jice_pkg::status_e vd_final_o,
    output logic [6:0] vd_stat_o,
    input logic release_i,
    // PN updates to the context store
    output logic upd_valid_o,
    input logic upd_ready_i,
    output logic [jice_pkg::CTX_W-1:0] upd_idx_o,
    output logic upd_rx_o,
    output logic [jice_pkg::PN_W-1:0] upd_pn_o,
    output logic upd_exh_o,
    input logic upd_done_i,
    // events, interlock, idle
    output logic pn_evt_valid_o,
    output logic [jice_pkg::CTX_W-1:0] pn_evt_ctx_o,
    input logic [jice_pkg::CTX_W-1:0] drain_ctx_i,
    output logic drain_busy_o,
    output logic idle_o,
    // receive next-PN raise: register file side, context hold flops, the read port
    input logic raise_valid_i,
    output logic raise_ready_o,
    input logic [jice_pkg::CTX_W-1:0] raise_ctx_i,
    input logic [jice_pkg::PN_W-1:0] raise_pn_i,
    output logic raise_done_o,
    output logic [jice_pkg::PN_W-1:0] raise_next_o,
    input logic [NUM_CTX-1:0] ctx_hold_i,
    output logic raise_rd_valid_o,
    output logic [jice_pkg::CTX_W-1:0] raise_rd_idx_o,
    output logic adm_hold_o  // no new admission this cycle
);

  import jice_pkg::*;
  import jice_stream_pkg::*;

  localparam int unsigned FI_W = (INLINE_FRAMES > 1) ? $clog2(INLINE_FRAMES) : 1;
  localparam int unsigned LC_W = $clog2(IL_LOG_DEPTH + 1);
  localparam int unsigned PH_W = PN_W - PN32_W;  // high half of a PN field

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_stream_state: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(
      g_frames_chk,
      (INLINE_FRAMES >= 1) && (INLINE_FRAMES <= 8) && (JOB_SLOTS + INLINE_FRAMES <= MAX_SLOTS),
      "jice_stream_state: INLINE_FRAMES must be 1..8 within MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_ks_chk, KS_MASK != 3'b000, "jice_stream_state: KS_MASK is empty")
  `JICE_STATIC_ASSERT(g_pn_chk, (PN_W == 2 * PN32_W) && (WINDOW_W == PN32_W),
                      "jice_stream_state: PN halves and window must be 32 bits")

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  // frame table
  logic       [         FI_W-1:0] ft_tail;
  logic                           ft_drain_hit;
  logic                           ft_empty;
  // check stage
  logic                           s2_valid;
  logic       [         FI_W-1:0] s2_idx;
  status_e                        chk_status;
  logic                           chk_exhaust;
  logic       [         PN_W-1:0] rx_copy;
  logic                           rx_copy_exh;
  logic                           replay_en;
  logic                           xpn_rx;
  logic                           c1_valid;
  logic       [         FI_W-1:0] c1_idx;
  logic       [         PN32_W:0] c1_sum_lo;
  logic       [         PH_W-1:0] c1_pn_hi;
  logic                           rec_valid;
  logic       [         FI_W-1:0] rec_idx;
  logic       [         PN_W-1:0] rec_pn;
  logic       [         PN_W-1:0] rec_inc;
  logic       [           PN_W:0] rec_sum;
  logic                           rec_max;
  il_pnview_t [INLINE_FRAMES-1:0] pn_view;
  logic       [         FI_W-1:0] hd_idx;
  logic                           tx_push;
  logic       [        CTX_W-1:0] tx_push_ctx;
  logic       [         PN_W-1:0] tx_push_val;
  logic       [        CTX_W-1:0] look_ctx;
  logic                           rd_drain_hit;
  logic                           rd_idle;
  // verdict, logs, update master
  logic                           rx_push;
  logic       [        CTX_W-1:0] rx_push_ctx;
  logic       [         PN_W-1:0] rx_push_val;
  logic                           rx_push_exh;
  logic                           rx_push_raise;
  logic                           rx_full;
  logic       [         LC_W-1:0] tx_count;
  logic                           tx_look_hit;
  logic       [         PN_W-1:0] tx_look_val;
  logic                           rx_look_hit;
  logic       [         PN_W-1:0] rx_look_val;
  logic                           rx_look_exh;
  logic                           vd_take;
  logic                           log_drain_hit;
  logic                           log_idle;
  // receive next-PN raise
  logic                           rz_rsp_own;
  logic                           rz_look_own;
  logic       [        CTX_W-1:0] rz_look_ctx;
  logic                           rz_hold;
  logic                           rz_push;
  logic       [        CTX_W-1:0] rz_push_ctx;
  logic       [         PN_W-1:0] rz_push_val;
  logic                           rz_drain_hit;
  logic                           rz_idle;
  logic                           chk_rsp_valid;
  logic       [        CTX_W-1:0] log_look_ctx;
  // drain and idle
  logic                           drain_d;
  logic                           drain_q;
  logic                           idle_d;
  logic                           idle_q;

  // ---------------------------------------------------------------------------------------
  // Frame table
  // ---------------------------------------------------------------------------------------
  jice_stream_ftab #(
      .NUM_CTX      (NUM_CTX),
      .JOB_SLOTS    (JOB_SLOTS),
      .INLINE_FRAMES(INLINE_FRAMES)
  ) u_ftab (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adm_valid_i    (adm_valid_i),
      .adm_i          (adm_i),
      .adm_slot_i     (adm_slot_i),
      .adm_ctx_ok_i   (adm_ctx_ok_i),
      .slot_free_o    (slot_free_o),
      .tail_o         (ft_tail),
      .s2_valid_i     (s2_valid),
      .s2_idx_i       (s2_idx),
      .chk_status_i   (chk_status),
      .exhaust_i      (chk_exhaust),
      .rx_copy_i      (rx_copy),
      .rx_copy_exh_i  (rx_copy_exh),
      .replay_en_i    (replay_en),
      .xpn_rx_i       (xpn_rx),
      .c1_valid_i     (c1_valid),
      .c1_idx_i       (c1_idx),
      .c1_sum_lo_i    (c1_sum_lo),
      .c1_pn_hi_i     (c1_pn_hi),
      .rec_valid_i    (rec_valid),
      .rec_idx_i      (rec_idx),
      .rec_pn_i       (rec_pn),
      .rec_inc_i      (rec_inc),
      .rec_sum_i      (rec_sum),
      .rec_max_i      (rec_max),
      .rx_push_i      (rx_push),
      .rx_push_ctx_i  (rx_push_ctx),
      .rx_push_val_i  (rx_push_val),
      .rx_push_exh_i  (rx_push_exh),
      .rx_push_raise_i(rx_push_raise),
      .vd_take_i      (vd_take),
      .view_o         (pn_view),
      .hd_idx_o       (hd_idx),
      .len_valid_i    (len_valid_i),
      .len_slot_i     (len_slot_i),
      .len_bytes_i    (len_bytes_i),
      .head_valid_o   (head_valid_o),
      .head_o         (head_o),
      .release_i      (release_i),
      .drain_ctx_i    (drain_ctx_i),
      .drain_hit_o    (ft_drain_hit),
      .empty_o        (ft_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Context read pipeline, check stage, PN recovery
  // ---------------------------------------------------------------------------------------
  jice_stream_check #(
      .JOB_SLOTS    (JOB_SLOTS),
      .INLINE_FRAMES(INLINE_FRAMES),
      .KS_MASK      (KS_MASK)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .adm_valid_i    (adm_valid_i),
      .adm_i          (adm_i),
      .adm_slot_i     (adm_slot_i),
      .adm_ctx_ok_i   (adm_ctx_ok_i),
      .adm_idx_i      (ft_tail),
      .chk_credit_o   (chk_credit_o),
      .rd_valid_i     (rd_valid_i),
      .rd_ready_i     (rd_ready_i),
      .rd_idx_i       (rd_idx_i),
      .ctx_rsp_valid_i(chk_rsp_valid),
      .ctx_rsp_i      (ctx_rsp_i),
      .hp_we_o        (hp_we_o),
      .hp_slot_o      (hp_slot_o),
      .chk_valid_o    (chk_valid_o),
      .chk_ready_i    (chk_ready_i),
      .chk_o          (chk_o),
      .s2_valid_o     (s2_valid),
      .s2_idx_o       (s2_idx),
      .chk_status_o   (chk_status),
      .exhaust_o      (chk_exhaust),
      .rx_copy_o      (rx_copy),
      .rx_copy_exh_o  (rx_copy_exh),
      .replay_en_o    (replay_en),
      .xpn_rx_o       (xpn_rx),
      .c1_valid_o     (c1_valid),
      .c1_idx_o       (c1_idx),
      .c1_sum_lo_o    (c1_sum_lo),
      .c1_pn_hi_o     (c1_pn_hi),
      .rec_valid_o    (rec_valid),
      .rec_idx_o      (rec_idx),
      .rec_pn_o       (rec_pn),
      .rec_inc_o      (rec_inc),
      .rec_sum_o      (rec_sum),
      .rec_max_o      (rec_max),
      .view_i         (pn_view),
      .hd_idx_i       (hd_idx),
      .vd_take_i      (vd_take),
      .tx_push_o      (tx_push),
      .tx_push_ctx_o  (tx_push_ctx),
      .tx_push_val_o  (tx_push_val),
      .tx_count_i     (tx_count),
      .look_ctx_o     (look_ctx),
      .tx_look_hit_i  (tx_look_hit),
      .tx_look_val_i  (tx_look_val),
      .rx_look_hit_i  (rx_look_hit),
      .rx_look_val_i  (rx_look_val),
      .rx_look_exh_i  (rx_look_exh),
      .rx_push_i      (rx_push),
      .rx_push_ctx_i  (rx_push_ctx),
      .rx_push_val_i  (rx_push_val),
      .rx_push_exh_i  (rx_push_exh),
      .rx_push_raise_i(rx_push_raise),
      .pn_evt_valid_o (pn_evt_valid_o),
      .pn_evt_ctx_o   (pn_evt_ctx_o),
      .drain_ctx_i    (drain_ctx_i),
      .drain_hit_o    (rd_drain_hit),
      .idle_o         (rd_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Receive verdict, PN update logs and the update master
  // ---------------------------------------------------------------------------------------
  jice_stream_verdict u_verdict (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .head_valid_i   (head_valid_o),
      .head_i         (head_o),
      .vd_valid_i     (vd_valid_i),
      .vd_status_i    (vd_status_i),
      .vd_done_o      (vd_done_o),
      .vd_final_o     (vd_final_o),
      .vd_stat_o      (vd_stat_o),
      .vd_take_o      (vd_take),
      .release_i      (release_i),
      .raise_hold_i   (rz_hold),
      .raise_push_i   (rz_push),
      .raise_ctx_i    (rz_push_ctx),
      .raise_val_i    (rz_push_val),
      .rx_full_o      (rx_full),
      .rx_push_o      (rx_push),
      .rx_push_ctx_o  (rx_push_ctx),
      .rx_push_val_o  (rx_push_val),
      .rx_push_exh_o  (rx_push_exh),
      .rx_push_raise_o(rx_push_raise),
      .tx_push_i      (tx_push),
      .tx_push_ctx_i  (tx_push_ctx),
      .tx_push_val_i  (tx_push_val),
      .tx_count_o     (tx_count),
      .look_ctx_i     (log_look_ctx),
      .tx_look_hit_o  (tx_look_hit),
      .tx_look_val_o  (tx_look_val),
      .rx_look_hit_o  (rx_look_hit),
      .rx_look_val_o  (rx_look_val),
      .rx_look_exh_o  (rx_look_exh),
      .upd_valid_o    (upd_valid_o),
      .upd_ready_i    (upd_ready_i),
      .upd_idx_o      (upd_idx_o),
      .upd_rx_o       (upd_rx_o),
      .upd_pn_o       (upd_pn_o),
      .upd_exh_o      (upd_exh_o),
      .upd_done_i     (upd_done_i),
      .drain_ctx_i    (drain_ctx_i),
      .drain_hit_o    (log_drain_hit),
      .idle_o         (log_idle)
  );

  // ---------------------------------------------------------------------------------------
  // Receive next-PN raise: its read on the unit's port, its answer kept from the check
  // stage, its lookup on the logs' port (free: no frame read was accepted the cycle before)
  // ---------------------------------------------------------------------------------------
  jice_stream_raise #(
      .NUM_CTX(NUM_CTX)
  ) u_raise (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .raise_valid_i  (raise_valid_i),
      .raise_ready_o  (raise_ready_o),
      .raise_ctx_i    (raise_ctx_i),
      .raise_pn_i     (raise_pn_i),
      .raise_done_o   (raise_done_o),
      .raise_next_o   (raise_next_o),
      .ctx_hold_i     (ctx_hold_i),
      .adm_rd_valid_i (rd_valid_i),
      .adm_hold_o     (adm_hold_o),
      .rd_valid_o     (raise_rd_valid_o),
      .rd_ready_i     (rd_ready_i),
      .rd_idx_o       (raise_rd_idx_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_i      (ctx_rsp_i),
      .rsp_own_o      (rz_rsp_own),
      .rx_full_i      (rx_full),
      .look_own_o     (rz_look_own),
      .look_ctx_o     (rz_look_ctx),
      .rx_look_hit_i  (rx_look_hit),
      .rx_look_val_i  (rx_look_val),
      .rx_look_exh_i  (rx_look_exh),
      .hold_o         (rz_hold),
      .push_o         (rz_push),
      .push_ctx_o     (rz_push_ctx),
      .push_val_o     (rz_push_val),
      .rx_push_i      (rx_push),
      .rx_push_ctx_i  (rx_push_ctx),
      .drain_ctx_i    (drain_ctx_i),
      .drain_hit_o    (rz_drain_hit),
      .idle_o         (rz_idle)
  );

  assign chk_rsp_valid = ctx_rsp_valid_i && !rz_rsp_own;
  assign log_look_ctx = rz_look_own ? rz_look_ctx : look_ctx;

  // ---------------------------------------------------------------------------------------
  // Drain answer and idle (registered)
  // ---------------------------------------------------------------------------------------
  assign drain_d = rd_drain_hit || ft_drain_hit || log_drain_hit || rz_drain_hit;
  assign idle_d = ft_empty && rd_idle && log_idle && rz_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= 1'b0;
      idle_q  <= 1'b0;
    end else begin
      drain_q <= drain_d;
      idle_q  <= idle_d;
    end
  end

  assign drain_busy_o = drain_q;
  assign idle_o       = idle_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Admission: a free slot and a credit.
  `JICE_ASSERT(adm_room_a, adm_valid_i |-> slot_free_o && chk_credit_o)
  // The raise's lookup cycle has no frame in stage 1 (its read took the port the cycle
  // before), and a frame read never shares the port with the raise's.
`ifndef SYNTHESIS
  logic rd_acc_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_acc_q <= 1'b0;
    end else begin
      rd_acc_q <= rd_valid_i && rd_ready_i;
    end
  end
  `JICE_ASSERT(raise_look_free_a, rz_look_own |-> !rd_acc_q)
`endif
  `JICE_ASSERT_ONEHOT0(rd_src_a, {rd_valid_i, raise_rd_valid_o})

endmodule : jice_stream_state
