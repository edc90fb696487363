// jice_stream_in: ingress of the inline stream unit: AXI4-Stream slave, lane to byte order,
//           INLINE_EN gate at frame boundaries, ingress register.
// Function: each accepted beat becomes an il_beat_t: frame byte k of the beat (lane k,
//           tdata[8k+7:8k]) at data[127-8k -: 8], lanes without tkeep zero; nbytes = set
//           tkeep bits; first when no frame is partly taken; last = tlast; sb = tuser and
//           alen = AAD_LEN + CONF_OFS (mode 3) or AAD_LEN, used with first. The beat passes
//           a jice_skid, whose output register is beat_o. s_axis_tready_o is the skid's
//           registered ready AND a gate register that is high while il_enable_i was high in
//           the previous cycle or a frame is partly taken, so INLINE_EN stops the port only
//           between frames.
// Latency:  a beat accepted in cycle t is on beat_o from t + 1; one beat per cycle.
// Handshakes: s_axis valid/ready (AXI4-Stream); beat_valid_o/beat_ready_i valid/ready from
//           the skid (no combinational path from beat_ready_i to s_axis_tready_o).
//           in_frame_o: a frame is partly taken on s_axis or a beat waits in the skid.
// Checks:   tkeep contiguous from lane 0 and all ones before the last beat, frame length at
//           most IL_MAX_FRAME, the AXI4-Stream rule (payload held while valid and not
//           ready): assertions only, as the specification has it.
`include "jice_assert.svh"

module jice_stream_in
  import jice_pkg::*;
  import jice_stream_pkg::*;
#(
    parameter int unsigned STRM_DATA_W = 128
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // AXI4-Stream ingress (slave)
    input  logic                         s_axis_tvalid_i,
    output logic                         s_axis_tready_o,
    input  logic     [  STRM_DATA_W-1:0] s_axis_tdata_i,
    input  logic     [STRM_DATA_W/8-1:0] s_axis_tkeep_i,
    input  logic                         s_axis_tlast_i,
    input  logic     [      TUSER_W-1:0] s_axis_tuser_i,   // il_sideband_t on the first beat
    // CTRL.INLINE_EN
    input  logic                         il_enable_i,
    // head beat: the admission stage takes a first beat together with the split
    output logic                         beat_valid_o,
    input  logic                         beat_ready_i,
    output il_beat_t                     beat_o,
    // a frame is partly taken or a beat waits in the ingress register
    output logic                         in_frame_o
);

  localparam int unsigned B = STRM_DATA_W / 8;  // bytes per beat
  localparam int unsigned KC_W = $clog2(B + 1);

  `JICE_STATIC_ASSERT(g_width_chk, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "jice_stream_in: STRM_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_len_chk, IL_MAX_FRAME < (1 << IL_LEN_W),
                      "jice_stream_in: IL_MAX_FRAME must fit the IL_LEN_W length count")

  // ---------------------------------------------------------------------------------------
  // Beat conversion
  // ---------------------------------------------------------------------------------------
  il_sideband_t            sb_in;
  il_beat_t                beat_in;
  logic         [KC_W-1:0] keep_cnt;
  logic                    skid_in_ready;
  logic                    skid_in_valid;
  logic                    take;
  logic                    in_frame_q;  // a frame is partly taken: beats up to its tlast follow
  logic                    in_frame_d;
  logic                    gate_q;  // the port may take a beat
  logic                    gate_d;

  assign sb_in = il_sideband_t'(s_axis_tuser_i);

  // Number of valid lanes; tkeep is contiguous from lane 0 (asserted), so this is the
  // length of the beat.
  always_comb begin
    keep_cnt = '0;
    for (int unsigned k = 0; k < B; k++) begin
      keep_cnt = keep_cnt + KC_W'(s_axis_tkeep_i[k]);
    end
  end

  always_comb begin
    beat_in = '0;
    for (int unsigned k = 0; k < B; k++) begin
      beat_in.data[BLK_W-1-8*k-:8] = s_axis_tkeep_i[k] ? s_axis_tdata_i[8*k+:8] : 8'h00;
    end
    beat_in.nbytes = NBYTES_W'(keep_cnt);
    beat_in.first = !in_frame_q;
    beat_in.last = s_axis_tlast_i;
    beat_in.sb = sb_in;
    beat_in.alen   = IL_ALEN_W'(sb_in.aad_len) +
                     ((sb_in.mode == MS_CONF_OFS) ? IL_ALEN_W'(sb_in.conf_ofs) : '0);
  end

  // ---------------------------------------------------------------------------------------
  // Handshake, frame tracking and INLINE_EN gate
  // ---------------------------------------------------------------------------------------
  assign s_axis_tready_o = skid_in_ready && gate_q;
  assign skid_in_valid   = s_axis_tvalid_i && gate_q;
  assign take            = s_axis_tvalid_i && s_axis_tready_o;

  always_comb begin
    in_frame_d = in_frame_q;
    if (take) begin
      in_frame_d = !s_axis_tlast_i;
    end
  end

  // The gate is registered: a frame already started keeps it open to its tlast; with
  // INLINE_EN low no first beat is taken from the cycle after the one that saw it low.
  assign gate_d = il_enable_i || in_frame_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_frame_q <= 1'b0;
      gate_q     <= 1'b0;
    end else begin
      in_frame_q <= in_frame_d;
      gate_q     <= gate_d;
    end
  end

  jice_skid #(
      .WIDTH($bits(il_beat_t))
  ) u_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (skid_in_valid),
      .in_ready_o (skid_in_ready),
      .in_data_i  (beat_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (beat_o)
  );

  assign in_frame_o = in_frame_q || beat_valid_o;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Frame length in bytes so far (simulation only: the length limit is a protocol rule
  // that the design does not detect).
  logic [IL_LEN_W:0] len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      len_q <= '0;
    end else if (take) begin
      len_q <= s_axis_tlast_i ? '0 : len_q + (IL_LEN_W + 1)'(keep_cnt);
    end
  end

  `JICE_ASSERT(frame_len_a, take |-> (32'(len_q) + 32'(keep_cnt)) <= IL_MAX_FRAME)
`endif

  `JICE_ASSERT_KNOWN(tvalid_known_a, s_axis_tvalid_i)
  `JICE_ASSERT_KNOWN(tctl_known_a, s_axis_tvalid_i ? {s_axis_tkeep_i, s_axis_tlast_i} : '0)
  `JICE_ASSERT_KNOWN(ready_known_a, beat_ready_i)
  `JICE_ASSERT_HS(s_axis_hs, s_axis_tvalid_i, s_axis_tready_o, {s_axis_tdata_i, s_axis_tkeep_i,
                                                                s_axis_tlast_i, s_axis_tuser_i})
  `JICE_ASSERT_HS(beat_hs, beat_valid_o, beat_ready_i, beat_o)
  // tkeep: contiguous from lane 0, never empty, all ones before the last beat.
  `JICE_ASSERT(tkeep_contig_a,
               s_axis_tvalid_i |-> ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0))
  `JICE_ASSERT(tkeep_nonzero_a, s_axis_tvalid_i |-> (s_axis_tkeep_i != '0))
  `JICE_ASSERT(tkeep_full_a, s_axis_tvalid_i && !s_axis_tlast_i |-> (&s_axis_tkeep_i))
  // The port is closed only between frames.
  `JICE_ASSERT(gate_frame_a, in_frame_q |-> gate_q)
  `JICE_ASSERT(beat_len_a, beat_valid_o |-> (beat_o.nbytes != '0) && (32'(beat_o.nbytes) <= B))

  // Cover points: a frame held off by INLINE_EN; INLINE_EN cleared inside a frame.
  `JICE_COVER(c_gate_closed, s_axis_tvalid_i && !gate_q)
  `JICE_COVER(c_en_low_in_frame, in_frame_q && !il_enable_i)

endmodule : jice_stream_in
