// jice_stream_eg: egress of the inline stream unit: re-pack of the output sequencer's items
//           of the head frame into stream beats, ICV append on transmit, zero fill of
//           frames failing a pre-crypto check, status on the last beat, release and
//           statistics pulses.
// Function: a byte queue of two beats plus 16 bytes; items append their valid bytes at the
//           queue's fill level, beats leave from its head into the output register. A full
//           beat leaves while more bytes of the frame follow it (more than a beat queued,
//           a transmit frame before its end record, or the egress length shows more); the
//           last beat waits for the verdict. End record: verdict request; transmit with a
//           passed check appends the tag (the ICV) at once; a failed check appends the
//           frame's zero fill (zero ICV included) after the verdict.
// Latency:  an item taken in t into an empty queue gives a beat valid in t+1 (otherwise
//           from t+2, behind the queued bytes); the end record taken in t gives the last
//           beat valid from t+3 (verdict request, answer, output register) when nothing
//           else waits. One item and one beat per cycle.
// Handshakes: il_out and m_axis are valid/ready (m_axis_* from flops; il_out_ready_o from
//           the fill register and the state). vd_valid_o (a flop) is held until vd_done_i.
//           release_o and il_stat_inc_o pulse in the cycle after the last beat's handshake.
`include "jice_assert.svh"

module jice_stream_eg #(
    parameter int unsigned STRM_DATA_W = 128
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // inline output sequencer
    input  logic                                               il_out_valid_i,
    output logic                                               il_out_ready_o,
    input  jice_pkg::out_item_t                                il_out_i,
    // head frame of the frame table
    input  logic                                               head_valid_i,
    input  jice_stream_pkg::il_frame_t                         head_i,
    // verdict request and answer
    output logic                                               vd_valid_o,
    output jice_pkg::status_e                                  vd_status_o,
    input  logic                                               vd_done_i,
    input  jice_pkg::status_e                                  vd_final_i,
    input  logic                       [                  6:0] vd_stat_i,
    // frame done
    output logic                                               release_o,
    output logic                       [                  6:0] il_stat_inc_o,
    // AXI4-Stream egress (master)
    output logic                                               m_axis_tvalid_o,
    input  logic                                               m_axis_tready_i,
    output logic                       [      STRM_DATA_W-1:0] m_axis_tdata_o,
    output logic                       [    STRM_DATA_W/8-1:0] m_axis_tkeep_o,
    output logic                                               m_axis_tlast_o,
    output logic                       [jice_pkg::TUSER_W-1:0] m_axis_tuser_o
);

  import jice_pkg::*;
  import jice_stream_pkg::*;

  localparam int unsigned B = STRM_DATA_W / 8;  // beat bytes
  localparam int unsigned EQ = 2 * B + BLK_BYTES;  // queue bytes
  localparam int unsigned QW = EQ * 8;
  localparam int unsigned CW = $clog2(EQ + 1);
  localparam int unsigned SW = IL_EGLEN_W + 1;  // bytes sent, one beat ahead
  localparam logic [CW-1:0] ROOM_MAX = CW'(EQ - BLK_BYTES);  // fill level that takes 16
  localparam logic [CW-1:0] BEAT = CW'(B);

  `JICE_STATIC_ASSERT(g_width_chk, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "jice_stream_eg: STRM_DATA_W must be 64 or 128")

  typedef enum logic [2:0] {
    ES_DATA = 3'd0,  // data items of the head frame, then its end record
    ES_VD   = 3'd1,  // verdict requested, waiting for the answer
    ES_FILL = 3'd2,  // zero fill of a frame that failed a pre-crypto check
    ES_LAST = 3'd3,  // every byte queued: the last beat leaves when it fits
    ES_OUT  = 3'd4,  // last beat in the output register, waiting for its handshake
    ES_REL  = 3'd5   // release pulse; the frame table moves to the next frame
  } es_state_e;

  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  es_state_e                    state_q;
  es_state_e                    state_d;
  logic       [         QW-1:0] q_q;  // byte k at [QW-1-8k -: 8]; zero beyond the count
  logic       [         QW-1:0] q_d;
  logic       [         CW-1:0] cnt_q;
  logic       [         CW-1:0] cnt_d;
  logic       [         CW-1:0] cnt_keep;  // count after this cycle's beat
  logic       [         CW-1:0] cnt_less_beat;
  logic       [         QW-1:0] q_keep;
  logic       [         QW-1:0] app_ext;
  logic                         room;
  logic                         tx_prot;  // transmit, not bypass: an ICV or zero ICV follows
  logic                         tx_pass;
  logic                         fail;
  logic                         take_item;
  logic                         take_data;
  logic                         take_end;
  logic                         app_valid;
  logic       [      BLK_W-1:0] app_data;
  logic       [   NBYTES_W-1:0] app_n;
  logic       [      BLK_W-1:0] app_mask;
  logic       [ IL_EGLEN_W-1:0] fill_q;
  logic                         fill_last;
  logic                         fill_step;
  logic       [         SW-1:0] sentb_q;  // bytes sent plus one beat
  logic                         more;
  logic                         out_free;
  logic                         beat_full;
  logic                         beat_full_q;  // a full beat from the queue
  logic                         beat_byp;  // a full beat straight from the item
  logic                         beat_last;
  logic                         beat_load;
  logic                         last_hs;
  logic                         vd_final;  // answer of a frame with every byte queued
  logic                         vd_valid_q;
  status_e                      vd_status_q;
  status_e                      final_q;
  logic       [  IL_STAT_W-1:0] stat_q;
  logic                         rel_q;
  logic       [  IL_STAT_W-1:0] stat_inc_q;
  logic                         m_valid_q;
  logic       [STRM_DATA_W-1:0] m_data_q;
  logic       [          B-1:0] m_keep_q;
  logic                         m_last_q;
  logic       [    TUSER_W-1:0] m_user_q;
  logic       [STRM_DATA_W-1:0] beat_data;
  logic       [          B-1:0] beat_keep;
  il_egress_t                   beat_user;

  // ---------------------------------------------------------------------------------------
  // Frame class of the head frame
  // ---------------------------------------------------------------------------------------
  assign tx_prot        = !head_i.bypass && (head_i.dir == DIR_ENC);
  assign tx_pass        = tx_prot && (head_i.pre_status == ST_OK);
  assign fail           = !head_i.bypass && (head_i.pre_status != ST_OK);

  // ---------------------------------------------------------------------------------------
  // Items: data items and the end record of the head frame, while 16 bytes fit
  // ---------------------------------------------------------------------------------------
  assign room           = (cnt_q <= ROOM_MAX);
  assign il_out_ready_o = (state_q == ES_DATA) && head_valid_i && room;
  assign take_item      = il_out_valid_i && il_out_ready_o;
  assign take_data      = take_item && !il_out_i.job_end;
  assign take_end       = take_item && il_out_i.job_end;

  // Zero fill: up to 16 bytes per cycle while they fit.
  assign fill_last      = (fill_q <= IL_EGLEN_W'(BLK_BYTES));
  assign fill_step      = (state_q == ES_FILL) && room;

  always_comb begin
    app_valid = 1'b0;
    app_data  = '0;
    app_n     = '0;
    if (take_data || (take_end && tx_pass)) begin
      app_valid = 1'b1;
      app_data  = il_out_i.data;
      app_n     = il_out_i.nbytes;
    end else if (fill_step) begin
      app_valid = 1'b1;
      app_n     = fill_last ? NBYTES_W'(fill_q) : NBYTES_W'(BLK_BYTES);
    end
  end

  // Bytes at and beyond the item's count are zero in the queue.
  always_comb begin
    for (int k = 0; k < BLK_BYTES; k++) begin
      app_mask[BLK_W-1-8*k-:8] = (NBYTES_W'(k) < app_n) ? 8'hff : 8'h00;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Beats: a full beat while more bytes follow it; the last beat once every byte is queued
  // ---------------------------------------------------------------------------------------
  assign out_free = !m_valid_q || m_axis_tready_i;
  assign more      = ((state_q == ES_DATA) && tx_prot) ||
                     ((state_q != ES_LAST) && head_i.len_done &&
                      (sentb_q < SW'(head_i.eg_len)));
  assign beat_full_q = out_free && (state_q != ES_OUT) && (state_q != ES_REL) &&
                       ((cnt_q > BEAT) || ((cnt_q == BEAT) && more));
  // An item reaching an empty queue gives its beat in the same cycle (the frame's first
  // beat leaves one cycle after its first item). The end record's tag is the frame's last
  // bytes, so no full beat of it leaves before the verdict.
  assign beat_byp  = out_free && (cnt_q == '0) && app_valid &&
                     ((state_q == ES_DATA) || (state_q == ES_FILL)) &&
                     ((CW'(app_n) > BEAT) || ((CW'(app_n) == BEAT) && more && !take_end));
  assign beat_full = beat_full_q || beat_byp;
  // The verdict's answer completes a frame without zero fill: its last beat may load in
  // the answer's cycle.
  assign vd_final = (state_q == ES_VD) && vd_done_i && !(fail && (head_i.fill != '0));
  assign beat_last = out_free && ((state_q == ES_LAST) || vd_final) && (cnt_q <= BEAT);
  assign beat_load = beat_full || beat_last;
  assign last_hs = m_valid_q && m_axis_tready_i && m_last_q;

  // Queue update: the beat leaves from the head, the append lands at the fill level after
  // it. The count less a beat is kept in its own register, so that no subtraction comes
  // before the byte shifter.

  always_comb begin
    q_keep   = q_q;
    cnt_keep = cnt_q;
    if (beat_last) begin
      q_keep   = '0;
      cnt_keep = '0;
    end else if (beat_full_q) begin
      q_keep   = q_q << (8 * B);
      cnt_keep = cnt_less_beat;
    end
  end

  assign app_ext = {(app_data & app_mask), {(QW - BLK_W) {1'b0}}};

  always_comb begin
    if (beat_byp) begin
      q_d   = app_ext << (8 * B);
      cnt_d = CW'(app_n) - BEAT;
    end else if (app_valid) begin
      q_d   = q_keep | (app_ext >> (8 * int'(cnt_keep)));
      cnt_d = cnt_keep + CW'(app_n);
    end else begin
      q_d   = q_keep;
      cnt_d = cnt_keep;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q         <= '0;
      cnt_less_beat <= '0 - BEAT;
      q_q           <= '0;
    end else if (app_valid || beat_load) begin
      cnt_q         <= cnt_d;
      cnt_less_beat <= cnt_d - BEAT;
      q_q           <= q_d;
    end
  end

  // Beat from the queue head: queue byte j on lane j (tdata[8j+7:8j]).
  always_comb begin
    for (int j = 0; j < B; j++) begin
      beat_data[8*j+:8] = beat_byp ? app_ext[QW-1-8*j-:8] : q_q[QW-1-8*j-:8];
      beat_keep[j]      = beat_full || (CW'(j) < cnt_q);
    end
    beat_user        = '0;
    beat_user.ctx    = head_i.ctx;
    beat_user.status = (state_q == ES_VD) ? vd_final_i : final_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else if (out_free) begin
      m_valid_q <= beat_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      m_data_q <= beat_data;
      m_keep_q <= beat_keep;
      m_last_q <= beat_last;
      m_user_q <= beat_last ? TUSER_W'(beat_user) : '0;
    end
  end

  assign m_axis_tvalid_o = m_valid_q;
  assign m_axis_tdata_o  = m_data_q;
  assign m_axis_tkeep_o  = m_keep_q;
  assign m_axis_tlast_o  = m_last_q;
  assign m_axis_tuser_o  = m_user_q;

  // ---------------------------------------------------------------------------------------
  // Frame sequence
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (state_q)
      ES_DATA: if (take_end) state_d = ES_VD;
      ES_VD: begin
        if (beat_last) begin
          state_d = ES_OUT;
        end else if (vd_done_i) begin
          state_d = vd_final ? ES_LAST : ES_FILL;
        end
      end
      ES_FILL: if (fill_step && fill_last) state_d = ES_LAST;
      ES_LAST: if (beat_last) state_d = ES_OUT;
      ES_OUT:  if (last_hs) state_d = ES_REL;
      ES_REL:  state_d = ES_DATA;
      default: state_d = ES_DATA;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= ES_DATA;
      vd_valid_q <= 1'b0;
      rel_q      <= 1'b0;
      stat_inc_q <= '0;
      sentb_q    <= SW'(B);
    end else begin
      state_q    <= state_d;
      rel_q      <= last_hs;
      stat_inc_q <= last_hs ? stat_q : '0;
      if (take_end) begin
        vd_valid_q <= 1'b1;
      end else if (vd_done_i) begin
        vd_valid_q <= 1'b0;
      end
      if (state_q == ES_REL) begin
        sentb_q <= SW'(B);
      end else if (beat_full) begin
        sentb_q <= sentb_q + SW'(B);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_end) begin
      vd_status_q <= il_out_i.status;
    end
    if (vd_done_i) begin
      final_q <= vd_final_i;
      stat_q  <= vd_stat_i;
    end
    if ((state_q == ES_VD) && vd_done_i) begin
      fill_q <= head_i.fill;
    end else if (fill_step) begin
      fill_q <= fill_q - IL_EGLEN_W'(BLK_BYTES);
    end
  end

  assign vd_valid_o    = vd_valid_q;
  assign vd_status_o   = vd_status_q;
  assign release_o     = rel_q;
  assign il_stat_inc_o = stat_inc_q;

  // Fields of the head record the egress does not use.
  logic unused_head;
  assign unused_head = ^{head_i.slot, head_i.aad_len, head_i.pn, head_i.pn_inc, head_i.pn_pend,
                         head_i.ctx_ok, head_i.chk_done, head_i.exhaust, head_i.rx_next,
                         head_i.rep_sum, head_i.replay_en, head_i.pn_max, head_i.xpn_rx,
                         head_i.rx_exh, head_i.rx_raised, il_out_i.phase, il_out_i.slot,
                         il_out_i.det};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(out_valid_known_a, il_out_valid_i)
  `JICE_ASSERT_KNOWN(tready_known_a, m_axis_tready_i)
  `JICE_ASSERT_KNOWN(vd_done_known_a, vd_done_i)
  `JICE_ASSERT_HS(il_out_hs, il_out_valid_i, il_out_ready_o, il_out_i)
  `JICE_ASSERT_HS(m_axis_hs, m_axis_tvalid_o, m_axis_tready_i, {m_axis_tdata_o, m_axis_tkeep_o,
                                                                m_axis_tlast_o, m_axis_tuser_o})
  `JICE_ASSERT_HS(vd_hs, vd_valid_o, vd_done_i, vd_status_o)
  // Items belong to the head frame; an item only for a recorded, checked frame.
  `JICE_ASSERT(item_slot_a,
               take_item |-> head_valid_i && (il_out_i.slot == head_i.slot) && head_i.chk_done)
  `JICE_ASSERT(item_bytes_a,
               take_data |-> (il_out_i.nbytes != '0) && (il_out_i.nbytes <= NBYTES_W'(BLK_BYTES)))
  `JICE_ASSERT(icv_bytes_a, take_end && tx_pass |-> (il_out_i.nbytes == NBYTES_W'(IL_ICV_BYTES)))
  `JICE_ASSERT(end_len_a, take_end |-> head_i.len_done)
  `JICE_ASSERT(vd_done_a, vd_done_i |-> vd_valid_q && (state_q == ES_VD))
  `JICE_ASSERT(cnt_range_a, cnt_q <= CW'(EQ))
  `JICE_ASSERT(cnt_less_a, cnt_less_beat == cnt_q - BEAT)
  `JICE_ASSERT(app_room_a, app_valid |-> room)
  `JICE_ASSERT(byp_empty_a, beat_byp |-> (cnt_q == '0) && !beat_full_q && !beat_last)
  `JICE_ASSERT(last_no_app_a, beat_last |-> !app_valid)
  `JICE_COVER(byp_c, beat_byp)
  // The frame's egress length is what the egress sends.
  `JICE_ASSERT(
      last_len_a,
      beat_last |-> head_i.len_done && (SW'(head_i.eg_len) == sentb_q - SW'(B) + SW'(cnt_q)))
  // tkeep: all ones before the last beat; contiguous from lane 0 on it (zero allowed).
  `JICE_ASSERT(keep_full_a, m_axis_tvalid_o && !m_axis_tlast_o |-> (m_axis_tkeep_o == '1))
  `JICE_ASSERT(keep_shape_a, m_axis_tvalid_o |-> ((m_axis_tkeep_o & (m_axis_tkeep_o + 1'b1)) == '0))
  `JICE_ASSERT(user_zero_a, m_axis_tvalid_o && !m_axis_tlast_o |-> (m_axis_tuser_o == '0))
  `JICE_ASSERT(rel_head_a, release_o |-> head_valid_i)
  `JICE_COVER(zero_frame_c, last_hs && (m_axis_tkeep_o == '0))
  `JICE_COVER(last_bp_c, m_axis_tvalid_o && m_axis_tlast_o && !m_axis_tready_i)
  `JICE_COVER(fill_c, fill_step)

endmodule : jice_stream_eg
