// jice_rdma_rdeng: read engine of one read-DMA consumer and its reorder-buffer ring.
// Function: owns the consumer's ring of RING_BEATS reorder-buffer words: a burst reserves
//           exactly its beats at AR issue (ring_room_o for the candidate's ARLEN, ring_wptr_o
//           the address of its first beat), and each beat leaves the ring when it is read
//           or discarded. Keeps the consumer's records in AR order (order FIFO, one record
//           per burst or marker); since the ring is filled in the same order, the next beat
//           to read is always at the ring's read pointer. A burst gives one DATA element per
//           beat, read once the beat has arrived; a marker one MARK element; the beats of a
//           burst whose job is stopped (stop_i) are discarded as they arrive, then one SKIP
//           element ends the burst.
// Latency:  an element leaves el_valid_o two cycles after its read request (or its marker or
//           skip decision), aligned with the registered reorder-buffer data of the parent.
// Handshakes: push_i only with push_ready_o and, for a burst, ring room; rd_req_o asks the
//           parent's read port, rd_gnt_i grants it in the same cycle; space_i (from the
//           consumer) allows one more element; drain_o frees the word at rd_addr_o.
`include "jice_assert.svh"

module jice_rdma_rdeng #(
    parameter int unsigned PW = 8,  // record payload width
    parameter int unsigned DEPTH = 16,  // order FIFO depth
    parameter int unsigned ROB_AW = 8,  // reorder-buffer address width
    parameter int unsigned RING_BASE = 0,  // first word of the ring, aligned to its size
    parameter int unsigned RING_BEATS = 16,  // ring size, a power of two, >= 16
    localparam int unsigned RPW = $clog2(RING_BEATS),
    localparam int unsigned CW = $clog2(RING_BEATS + 1)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // record push from the AR stage
    input  logic                                 push_i,
    output logic                                 push_ready_o,
    input  logic                                 push_marker_i,
    input  logic                    [       3:0] push_arlen_i,
    input  logic                    [    PW-1:0] push_payload_i,
    // ring room for a burst of room_arlen_i + 1 beats; address of the next reserved beat
    input  logic                    [       3:0] room_arlen_i,
    output logic                                 ring_room_o,
    output logic                    [ROB_AW-1:0] ring_wptr_o,
    // head record, for the consumer's stop decision
    output logic                                 cur_valid_o,
    output logic                    [    PW-1:0] cur_payload_o,
    input  logic                                 stop_i,
    input  logic                                 space_i,
    // the word at rd_addr_o has arrived
    input  logic                                 arrived_i,
    // reorder-buffer read port
    output logic                                 rd_req_o,
    output logic                    [ROB_AW-1:0] rd_addr_o,
    input  logic                                 rd_gnt_i,
    // the word at rd_addr_o leaves the ring (read or discarded)
    output logic                                 drain_o,
    // elements, two cycles after the decision
    output logic                                 el_valid_o,
    output jice_rdma_pkg::el_kind_e              el_kind_o,
    output logic                                 el_first_o,
    output logic                                 el_last_o,
    output logic                    [    PW-1:0] el_payload_o,
    output logic                    [       1:0] el_inflight_o
);

  import jice_rdma_pkg::*;

  localparam int unsigned RECW = 1 + 4 + PW;

  `JICE_STATIC_ASSERT(g_ring_chk, (RING_BEATS >= 16) && ((RING_BEATS & (RING_BEATS - 1)) == 0),
                      "jice_rdma_rdeng: RING_BEATS must be a power of two, at least 16")
  `JICE_STATIC_ASSERT(g_base_chk, (RING_BASE % RING_BEATS) == 0,
                      "jice_rdma_rdeng: RING_BASE must be a multiple of RING_BEATS")
  `JICE_STATIC_ASSERT(g_aw_chk, (RING_BASE + RING_BEATS) <= (1 << ROB_AW),
                      "jice_rdma_rdeng: ring outside the reorder-buffer address range")

  localparam logic [ROB_AW-1:0] BASE = ROB_AW'(RING_BASE);

  typedef struct packed {
    logic          marker;
    logic [3:0]    arlen;
    logic [PW-1:0] payload;
  } rec_t;

  typedef struct packed {
    el_kind_e      kind;
    logic          first;
    logic          last;
    logic [PW-1:0] payload;
  } el_t;

  rec_t                       fifo_in;
  rec_t                       fifo_out;
  logic                       fifo_vld;
  logic                       fifo_pop;
  logic                       cur_vld_q;
  rec_t                       cur_q;
  logic [                3:0] beat_q;
  logic                       skip_q;
  logic                       data_seen_q;
  logic                       skipping;
  logic                       act_mark;
  logic                       act_skip;
  logic                       act_read;
  logic                       beat_last;
  logic                       done;
  logic                       el_vld;
  el_t                        el_d;
  logic [                1:0] pipe_vld_q;
  logic [$clog2(DEPTH+1)-1:0] ord_count;
  el_t                        pipe_q      [2];
  // ring
  logic                       resv;
  logic [            RPW-1:0] wptr_q;
  logic [            RPW-1:0] rptr_q;
  logic [             CW-1:0] room_q;
  logic [             CW-1:0] room_d;

  assign fifo_in = '{marker: push_marker_i, arlen: push_arlen_i, payload: push_payload_i};

  jice_fifo #(
      .WIDTH(RECW),
      .DEPTH(DEPTH),
      .RAM  (1'b0)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push_i),
      .in_ready_o (push_ready_o),
      .in_data_i  (fifo_in),
      .out_valid_o(fifo_vld),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_out),
      .count_o    (ord_count)
  );

  // ---------------------------------------------------------------------------------------
  // Ring: words reserved at AR issue, in AR order; freed one per cycle as they drain
  // ---------------------------------------------------------------------------------------
  // The room is a registered count compared with the candidate's ARLEN (no add before the
  // compare); a word drained in this cycle is counted from the next.
  assign resv        = push_i && !push_marker_i;
  assign ring_room_o = (room_q > CW'(room_arlen_i));
  assign ring_wptr_o = BASE | ROB_AW'(wptr_q);

  always_comb begin
    room_d = room_q;
    if (resv) room_d = room_d - CW'(push_arlen_i) - CW'(1);
    if (drain_o) room_d = room_d + CW'(1);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      room_q <= CW'(RING_BEATS);
    end else begin
      room_q <= room_d;
      if (resv) wptr_q <= wptr_q + RPW'(push_arlen_i) + RPW'(1);
      if (drain_o) rptr_q <= rptr_q + RPW'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Head record actions
  // ---------------------------------------------------------------------------------------
  // A stop seen on the head burst discards all its remaining beats (skip_q keeps it so even
  // if the stop is lifted in between), each as soon as it has arrived.
  assign beat_last     = (beat_q == cur_q.arlen);
  assign skipping      = stop_i || skip_q;

  assign act_mark      = cur_vld_q && cur_q.marker && space_i;
  assign act_skip      = cur_vld_q && !cur_q.marker && skipping && arrived_i && space_i;
  assign rd_req_o      = cur_vld_q && !cur_q.marker && !skipping && arrived_i && space_i;
  assign act_read      = rd_req_o && rd_gnt_i;
  assign done          = act_mark || ((act_skip || act_read) && beat_last);
  assign fifo_pop      = fifo_vld && (!cur_vld_q || done);

  assign rd_addr_o     = BASE | ROB_AW'(rptr_q);
  assign drain_o       = act_skip || act_read;
  assign cur_valid_o   = cur_vld_q;
  assign cur_payload_o = cur_q.payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_vld_q   <= 1'b0;
      beat_q      <= '0;
      skip_q      <= 1'b0;
      data_seen_q <= 1'b0;
    end else begin
      if (!cur_vld_q || done) begin
        cur_vld_q   <= fifo_vld;
        beat_q      <= '0;
        skip_q      <= 1'b0;
        data_seen_q <= 1'b0;
      end else begin
        if (act_read || act_skip) beat_q <= beat_q + 1'b1;
        if (act_skip) skip_q <= 1'b1;
        if (act_read) data_seen_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_pop) begin
      cur_q <= fifo_out;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Element delay pipe: two stages, matching the RAM read and its output register
  // ---------------------------------------------------------------------------------------
  // Discarded beats give no element, except the burst's last, which gives the SKIP element.
  assign el_vld = act_mark || act_read || (act_skip && beat_last);

  always_comb begin
    el_d.kind    = act_mark ? EL_MARK : (act_skip ? EL_SKIP : EL_DATA);
    el_d.first   = act_skip ? !data_seen_q : (beat_q == '0);
    el_d.last    = beat_last || act_mark;
    el_d.payload = cur_q.payload;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_vld_q <= '0;
    end else begin
      pipe_vld_q <= {pipe_vld_q[0], el_vld};
    end
  end

  always_ff @(posedge clk_i) begin
    if (el_vld) begin
      pipe_q[0] <= el_d;
    end
    if (pipe_vld_q[0]) begin
      pipe_q[1] <= pipe_q[0];
    end
  end

  assign el_valid_o    = pipe_vld_q[1];
  assign el_kind_o     = pipe_q[1].kind;
  assign el_first_o    = pipe_q[1].first;
  assign el_last_o     = pipe_q[1].last;
  assign el_payload_o  = pipe_q[1].payload;
  assign el_inflight_o = {1'b0, pipe_vld_q[0]} + {1'b0, pipe_vld_q[1]};

  logic unused_chk;
  assign unused_chk = ^ord_count;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT(push_space_a, push_i |-> push_ready_o)
  `JICE_ASSERT(push_room_a, resv |-> (room_q > CW'(push_arlen_i)))
  `JICE_ASSERT(room_max_a, int'(room_q) <= RING_BEATS)
  `JICE_ASSERT(drain_held_a, drain_o |-> (int'(room_q) < RING_BEATS))
  // Words reserved and not drained are exactly those between the read and write pointers.
  `JICE_ASSERT(ring_ptr_a, RPW'(wptr_q - rptr_q) == RPW'(CW'(RING_BEATS) - room_q))
  `JICE_ASSERT(read_arrived_a, act_read |-> arrived_i)
  `JICE_ASSERT(gnt_req_a, rd_gnt_i |-> rd_req_o)
  `JICE_ASSERT(one_action_a, $onehot0({act_mark, act_skip, act_read}))
  `JICE_ASSERT(beat_range_a, cur_vld_q |-> beat_q <= cur_q.arlen)
  `JICE_ASSERT(skip_kept_a, cur_vld_q && skip_q |-> !rd_req_o)
  `JICE_ASSERT_KNOWN(el_valid_known_a, el_valid_o)

endmodule : jice_rdma_rdeng
