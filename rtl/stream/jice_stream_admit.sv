// jice_stream_admit: admission of inline frames: sideband decode, inline slot allocation,
//           wait while the context is held, one context read request per frame.
// Function: for the first beat at the ingress head, the read index is the sideband context,
//           or 0 for a bypass frame and for an index at or above NUM_CTX. first_ok_o: a free
//           frame slot and a check credit (jice_stream_state), the read request register
//           free or being taken, and the read index's hold flop clear, so that no inline
//           read touches a context between its drain and the end of its install or
//           zeroize. A held frame waits with its first beat at the head; later frames wait
//           behind it (arrival order). In the cycle of first_ok_o the read request register
//           loads, the slot pointer advances and adm_* pulses: the decoded sideband, slot
//           JOB_SLOTS + pointer, ctx_ok = index in range and its valid flop set.
// Latency:  first_ok_o and adm_* in the cycle the first beat is at the head (combinational
//           from registers); rd_valid_o from the next cycle until ctx_rd_ready.
// Handshakes: rd_valid_o/rd_ready_i valid/ready, rd_valid_o from a flop; adm_valid_o a
//           pulse without ready (the frame table always has room: slot_free_i).
//           adm_slot_o is the slot register, valid in every cycle: the slot the next
//           admitted frame gets (the split latches it with the frame's first beat).
`include "jice_assert.svh"

module jice_stream_admit
  import jice_pkg::*;
  import jice_stream_pkg::*;
#(
    parameter int unsigned NUM_CTX       = 256,
    parameter int unsigned JOB_SLOTS     = 16,
    parameter int unsigned INLINE_FRAMES = 8
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // first beat at the ingress head that the split can take this cycle
    input  logic                       first_valid_i,
    input  il_sideband_t               first_sb_i,
    output logic                       first_ok_o,     // the frame starts this cycle
    // interlock flops of the context store
    input  logic         [NUM_CTX-1:0] ctx_valid_i,
    input  logic         [NUM_CTX-1:0] ctx_hold_i,
    // room: a free inline slot, a check FIFO credit (from jice_stream_state)
    input  logic                       slot_free_i,
    input  logic                       chk_credit_i,
    // context read request (to jice_ctx; jice_stream_state follows its pipeline)
    output logic                       rd_valid_o,
    input  logic                       rd_ready_i,
    output logic         [  CTX_W-1:0] rd_idx_o,
    // admitted frame, one-cycle pulse, to the frame table
    output logic                       adm_valid_o,
    output il_dec_t                    adm_o,
    output logic         [ SLOT_W-1:0] adm_slot_o,
    output logic                       adm_ctx_ok_o    // index in range and valid flop set
);

  localparam int unsigned SLOT_FIRST = JOB_SLOTS;
  localparam int unsigned SLOT_END = JOB_SLOTS + INLINE_FRAMES - 1;
  localparam logic [SLOT_W-1:0] SLOT_FIRST_V = SLOT_W'(SLOT_FIRST);
  localparam logic [SLOT_W-1:0] SLOT_END_V = SLOT_W'(SLOT_END);
  localparam int unsigned IDX_W = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1;

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 2) && (NUM_CTX <= MAX_CTX),
                      "jice_stream_admit: NUM_CTX must be 2..256")
  `JICE_STATIC_ASSERT(
      g_frames_chk,
      (INLINE_FRAMES >= 1) && (INLINE_FRAMES <= 8) && (JOB_SLOTS + INLINE_FRAMES <= MAX_SLOTS),
      "jice_stream_admit: INLINE_FRAMES must be 1..8 within MAX_SLOTS")

  // ---------------------------------------------------------------------------------------
  // Read index and interlock
  // ---------------------------------------------------------------------------------------
  il_dec_t              dec;
  logic                 idx_in_range;
  logic    [ IDX_W-1:0] look_idx;  // sideband index, 0 when out of range
  logic    [ IDX_W-1:0] rd_idx;  // index read: 0 for bypass
  logic                 idx_held;
  logic                 idx_valid;
  logic                 rd_free;
  logic                 rd_valid_q;
  logic    [ CTX_W-1:0] rd_idx_q;
  logic    [SLOT_W-1:0] slot_q;
  logic    [SLOT_W-1:0] slot_d;

  assign dec          = il_decode(first_sb_i);
  assign idx_in_range = (32'(first_sb_i.ctx) < NUM_CTX);
  assign look_idx     = idx_in_range ? IDX_W'(first_sb_i.ctx) : '0;
  assign rd_idx       = dec.bypass ? '0 : look_idx;
  assign idx_held     = ctx_hold_i[rd_idx];
  assign idx_valid    = ctx_valid_i[look_idx];

  // The request register is free or hands its request over in this cycle.
  assign rd_free      = !rd_valid_q || rd_ready_i;

  assign first_ok_o   = first_valid_i && slot_free_i && chk_credit_i && rd_free && !idx_held;

  // ---------------------------------------------------------------------------------------
  // Read request register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else if (first_ok_o) begin
      rd_valid_q <= 1'b1;
    end else if (rd_ready_i) begin
      rd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_ok_o) begin
      rd_idx_q <= CTX_W'(rd_idx);
    end
  end

  assign rd_valid_o = rd_valid_q;
  assign rd_idx_o   = rd_idx_q;

  // ---------------------------------------------------------------------------------------
  // Slot pointer: JOB_SLOTS .. JOB_SLOTS+INLINE_FRAMES-1, wrapped by compare; frames leave
  // in arrival order, so slots are freed in the same order.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    slot_d = slot_q;
    if (first_ok_o) begin
      slot_d = (slot_q == SLOT_END_V) ? SLOT_FIRST_V : slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= SLOT_FIRST_V;
    end else begin
      slot_q <= slot_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Admitted frame
  // ---------------------------------------------------------------------------------------
  assign adm_valid_o  = first_ok_o;
  assign adm_o        = dec;
  assign adm_slot_o   = slot_q;
  assign adm_ctx_ok_o = idx_in_range && idx_valid;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(first_known_a, first_valid_i)
  `JICE_ASSERT_KNOWN(room_known_a, {slot_free_i, chk_credit_i, rd_ready_i})
  `JICE_ASSERT_KNOWN(sb_known_a, first_valid_i ? first_sb_i : '0)
  `JICE_ASSERT_KNOWN(hold_known_a, first_valid_i ? idx_held : 1'b0)
  `JICE_ASSERT_HS(rd_hs, rd_valid_o, rd_ready_i, rd_idx_o)
  function automatic logic slot_in_range(logic [SLOT_W-1:0] s);
    return (32'(s) >= SLOT_FIRST) && (32'(s) < SLOT_END + 1);
  endfunction
  `JICE_ASSERT(slot_range_a, slot_in_range(slot_q))
  // A frame is admitted only with room, and never while its read index is held.
  `JICE_ASSERT(adm_room_a, adm_valid_o |-> slot_free_i && chk_credit_i && rd_free)
  `JICE_ASSERT(adm_hold_a, adm_valid_o |-> !ctx_hold_i[rd_idx])
  // The read index is in range; bypass frames read context 0.
  `JICE_ASSERT(rd_idx_range_a, rd_valid_o |-> (32'(rd_idx_o) < NUM_CTX))
  `JICE_ASSERT(adm_bypass_idx_a, adm_valid_o && dec.bypass |-> (rd_idx == '0))

  // Cover points: a frame waiting on a held context; out-of-range and invalid contexts; a
  // frame waiting for a slot or a check credit.
  `JICE_COVER(c_held, first_valid_i && idx_held)
  `JICE_COVER(c_out_of_range, adm_valid_o && !idx_in_range)
  `JICE_COVER(c_invalid, adm_valid_o && idx_in_range && !idx_valid)
  `JICE_COVER(c_no_room, first_valid_i && !(slot_free_i && chk_credit_i))

endmodule : jice_stream_admit
