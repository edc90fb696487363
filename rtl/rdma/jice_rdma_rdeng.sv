// jice_rdma_rdeng: read engine of one read-DMA consumer.
// Function: keeps the consumer's records in AR order (order FIFO, one record per burst or
//           marker), and turns the head record into elements: a burst into one DATA element
//           per beat, read from the reorder buffer once the beat has arrived; a marker into
//           one MARK element; the rest of a burst whose job is stopped (stop_i) into one SKIP
//           element once all its beats have arrived. Frees the burst's region with its last
//           read or its skip.
// Latency:  an element leaves el_valid_o two cycles after its read request (or its marker or
//           skip decision), aligned with the registered reorder-buffer data of the parent.
// Handshakes: push_i only with push_ready_o; rd_req_o asks the parent's read port, rd_gnt_i
//           grants it in the same cycle; space_i (from the consumer) allows one more element.
`include "jice_assert.svh"

module jice_rdma_rdeng #(
    parameter  int unsigned NREG  = 16,  // reorder-buffer regions
    parameter  int unsigned PW    = 8,   // record payload width
    parameter  int unsigned DEPTH = 16,  // order FIFO depth
    localparam int unsigned RW    = (NREG > 1) ? $clog2(NREG) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // record push from the AR stage
    input  logic                                    push_i,
    output logic                                    push_ready_o,
    input  logic                                    push_marker_i,
    input  logic                    [  RW-1:0]      push_region_i,
    input  logic                    [     3:0]      push_arlen_i,
    input  logic                    [  PW-1:0]      push_payload_i,
    // head record, for the consumer's stop decision
    output logic                                    cur_valid_o,
    output logic                    [  PW-1:0]      cur_payload_o,
    input  logic                                    stop_i,
    input  logic                                    space_i,
    // beats arrived per region
    input  logic                    [NREG-1:0][4:0] arrived_i,
    // reorder-buffer read port
    output logic                                    rd_req_o,
    output logic                    [  RW+3:0]      rd_addr_o,
    input  logic                                    rd_gnt_i,
    // region release
    output logic                                    free_o,
    output logic                    [  RW-1:0]      free_region_o,
    // elements, two cycles after the decision
    output logic                                    el_valid_o,
    output jice_rdma_pkg::el_kind_e                 el_kind_o,
    output logic                                    el_first_o,
    output logic                                    el_last_o,
    output logic                    [  PW-1:0]      el_payload_o,
    output logic                    [     1:0]      el_inflight_o
);

  import jice_rdma_pkg::*;

  localparam int unsigned RECW = 1 + RW + 4 + PW;

  `JICE_STATIC_ASSERT(g_nreg_chk, (NREG >= 2) && ((NREG & (NREG - 1)) == 0),
                      "jice_rdma_rdeng: NREG must be a power of two, at least 2")

  typedef struct packed {
    logic          marker;
    logic [RW-1:0] region;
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
  logic [                4:0] arr;
  logic                       avail;
  logic                       all_in;
  logic                       act_mark;
  logic                       act_skip;
  logic                       act_read;
  logic                       beat_last;
  logic                       done;
  logic                       el_vld;
  el_t                        el_d;
  logic [                1:0] pipe_vld_q;
  logic [$clog2(DEPTH+1)-1:0] ord_count;
  el_t                        pipe_q     [2];

  assign fifo_in = '{
          marker: push_marker_i,
          region: push_region_i,
          arlen: push_arlen_i,
          payload: push_payload_i
      };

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
  // Head record actions
  // ---------------------------------------------------------------------------------------
  assign arr           = arrived_i[cur_q.region];
  assign avail         = arr > {1'b0, beat_q};
  assign all_in        = arr > {1'b0, cur_q.arlen};
  assign beat_last     = (beat_q == cur_q.arlen);

  assign act_mark      = cur_vld_q && cur_q.marker && space_i;
  assign act_skip      = cur_vld_q && !cur_q.marker && stop_i && all_in && space_i;
  assign rd_req_o      = cur_vld_q && !cur_q.marker && !stop_i && avail && space_i;
  assign act_read      = rd_req_o && rd_gnt_i;
  assign done          = act_mark || act_skip || (act_read && beat_last);
  assign fifo_pop      = fifo_vld && (!cur_vld_q || done);

  assign rd_addr_o     = {cur_q.region, beat_q};
  assign free_o        = act_skip || (act_read && beat_last);
  assign free_region_o = cur_q.region;
  assign cur_valid_o   = cur_vld_q;
  assign cur_payload_o = cur_q.payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_vld_q <= 1'b0;
      beat_q    <= '0;
    end else begin
      if (!cur_vld_q || done) begin
        cur_vld_q <= fifo_vld;
        beat_q    <= '0;
      end else if (act_read) begin
        beat_q <= beat_q + 1'b1;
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
  assign el_vld = act_mark || act_skip || act_read;

  always_comb begin
    el_d.kind    = act_mark ? EL_MARK : (act_skip ? EL_SKIP : EL_DATA);
    el_d.first   = (beat_q == '0);
    el_d.last    = beat_last || act_mark || act_skip;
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
  `JICE_ASSERT(read_arrived_a, act_read |-> avail)
  `JICE_ASSERT(gnt_req_a, rd_gnt_i |-> rd_req_o)
  `JICE_ASSERT(one_action_a, $onehot0({act_mark, act_skip, act_read}))
  `JICE_ASSERT(beat_range_a, cur_vld_q |-> beat_q <= cur_q.arlen)
  `JICE_ASSERT_KNOWN(el_valid_known_a, el_valid_o)

endmodule : jice_rdma_rdeng
