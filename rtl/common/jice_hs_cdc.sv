// jice_hs_cdc: four-phase request/acknowledge clock-domain crossing of a request word and
//           its response word between two asynchronous clocks.
// Function: a request is accepted in the source domain when src_req_i is high and
//           src_busy_o is low; its data is captured in a source register that stays stable
//           while the request level is high. Only the request level (source to destination)
//           and the acknowledge level (destination to source) cross, each through jice_sync.
//           The destination samples the held request bus only after its synchronized request
//           level has risen, and the source samples the held response bus only after its
//           synchronized acknowledge level has risen: this is the one CDC path, and no other
//           bit of either bus is sampled while it may change.
// Latency:  request: src_req_i to dst_req_o = 1 src + SYNC_STAGES+2 dst cycles; response:
//           dst_ack_i to src_done_o = 1 dst + SYNC_STAGES+2 src cycles. src_busy_o falls
//           about SYNC_STAGES+1 dst and SYNC_STAGES+1 src cycles after src_done_o.
// Handshakes: src_req_i/!src_busy_o is a valid/ready pair (hold src_req_i and its data until
//           src_busy_o is seen low with it). dst_req_o pulses once per request, with
//           dst_req_data_o valid in the same cycle and held until the next dst_req_o.
//           dst_ack_i pulses once per dst_req_o, in that cycle or later, with
//           dst_rsp_data_i valid in the cycle of dst_ack_i. src_done_o pulses once per
//           request, with src_rsp_data_o valid from then until the next src_done_o.
// Reset:    both domains reset together (one side alone loses a request in flight).
`include "jice_assert.svh"

module jice_hs_cdc #(
    parameter int unsigned REQ_W       = 32,
    parameter int unsigned RSP_W       = 32,
    parameter int unsigned SYNC_STAGES = 2
) (
    // Source (requesting) domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_req_i,       // request valid
    input  logic [REQ_W-1:0] src_req_data_i,  // request word, captured with the request
    output logic             src_busy_o,      // a request is in flight; src_req_i waits
    output logic             src_done_o,      // one-cycle pulse: response arrived
    output logic [RSP_W-1:0] src_rsp_data_o,  // response word, valid from src_done_o
    // Destination (serving) domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    output logic             dst_req_o,       // one-cycle pulse: a request arrived
    output logic [REQ_W-1:0] dst_req_data_o,  // request word, valid from dst_req_o
    input  logic             dst_ack_i,       // one-cycle pulse: request served
    input  logic [RSP_W-1:0] dst_rsp_data_i   // response word, valid with dst_ack_i
);

  `JICE_STATIC_ASSERT(g_req_w_chk, REQ_W >= 1, "jice_hs_cdc: REQ_W must be at least 1")
  `JICE_STATIC_ASSERT(g_rsp_w_chk, RSP_W >= 1, "jice_hs_cdc: RSP_W must be at least 1")

  // ---------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------
  logic             src_req_q;  // request level, crosses to dst
  logic [REQ_W-1:0] src_req_data_q;  // held request bus, crosses to dst
  logic             src_ack_sync;  // acknowledge level, synchronized to src
  logic             src_ack_seen_q;  // previous src_ack_sync, for the rising edge
  logic             src_accept;
  logic             src_ack_rise;
  logic             src_done_q;
  logic [RSP_W-1:0] src_rsp_data_q;
  // Destination domain signals (declared here: the source samples dst_rsp_data_q)
  logic             dst_req_sync;  // request level, synchronized to dst
  logic             dst_req_seen_q;  // previous dst_req_sync, for the rising edge
  logic             dst_req_rise;
  logic             dst_req_q;  // dst_req_o pulse
  logic [REQ_W-1:0] dst_req_data_q;
  logic             dst_ack_q;  // acknowledge level, crosses to src
  logic [RSP_W-1:0] dst_rsp_data_q;  // held response bus, crosses to src

  // The request level stays high until the acknowledge comes back, and no new request is
  // accepted until the acknowledge has fallen again: the held buses never change while the
  // other side may sample them.
  assign src_busy_o   = src_req_q || src_ack_sync;
  assign src_accept   = src_req_i && !src_busy_o;
  assign src_ack_rise = src_ack_sync && !src_ack_seen_q;

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_req_q      <= 1'b0;
      src_ack_seen_q <= 1'b0;
      src_done_q     <= 1'b0;
    end else begin
      src_ack_seen_q <= src_ack_sync;
      src_done_q     <= src_ack_rise;
      if (src_accept) begin
        src_req_q <= 1'b1;
      end else if (src_ack_rise) begin
        src_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_req_data_q <= src_req_data_i;
    end
  end

  // CDC: dst_rsp_data_q is stable while the acknowledge level is high.
  always_ff @(posedge src_clk_i) begin
    if (src_ack_rise) begin
      src_rsp_data_q <= dst_rsp_data_q;
    end
  end

  assign src_done_o     = src_done_q;
  assign src_rsp_data_o = src_rsp_data_q;

  // ---------------------------------------------------------------------------------------
  // Destination domain
  // ---------------------------------------------------------------------------------------

  assign dst_req_rise   = dst_req_sync && !dst_req_seen_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_req_seen_q <= 1'b0;
      dst_req_q      <= 1'b0;
      dst_ack_q      <= 1'b0;
    end else begin
      dst_req_seen_q <= dst_req_sync;
      dst_req_q      <= dst_req_rise;
      // The acknowledge level falls once the request level is seen low (fourth phase).
      if (dst_ack_i) begin
        dst_ack_q <= 1'b1;
      end else if (!dst_req_sync) begin
        dst_ack_q <= 1'b0;
      end
    end
  end

  // CDC: src_req_data_q is stable while the request level is high.
  always_ff @(posedge dst_clk_i) begin
    if (dst_req_rise) begin
      dst_req_data_q <= src_req_data_q;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_ack_i) begin
      dst_rsp_data_q <= dst_rsp_data_i;
    end
  end

  assign dst_req_o      = dst_req_q;
  assign dst_req_data_o = dst_req_data_q;

  // ---------------------------------------------------------------------------------------
  // Synchronizers: the only two signals that cross
  // ---------------------------------------------------------------------------------------
  jice_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_req_sync (
      .clk_i (dst_clk_i),
      .rst_ni(dst_rst_ni),
      .d_i   (src_req_q),
      .q_o   (dst_req_sync)
  );

  jice_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_ack_sync (
      .clk_i (src_clk_i),
      .rst_ni(src_rst_ni),
      .d_i   (dst_ack_q),
      .q_o   (src_ack_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Source: the request waits for !src_busy_o with stable data.
  `JICE_ASSERT_HS(src_req_hs, src_req_i, !src_busy_o, src_req_data_i, src_clk_i, src_rst_ni)
  `JICE_ASSERT_KNOWN(src_req_known_a, src_req_i, src_clk_i, src_rst_ni)
  // Source: the held request bus does not change while the request level is high.
  `JICE_ASSERT(src_bus_stable_a, src_req_q && $past(src_req_q) |-> $stable(src_req_data_q),
               src_clk_i, src_rst_ni)
`ifndef SYNTHESIS
  // Destination: exactly one acknowledge per request, never without one pending.
  logic dst_pend_q;  // dst_req_o given, dst_ack_i not yet
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_pend_q <= 1'b0;
    end else if (dst_req_q) begin
      dst_pend_q <= !dst_ack_i;
    end else if (dst_ack_i) begin
      dst_pend_q <= 1'b0;
    end
  end
  `JICE_ASSERT(dst_ack_pend_a, dst_ack_i |-> dst_pend_q || dst_req_q, dst_clk_i, dst_rst_ni)
`endif
  `JICE_ASSERT_KNOWN(dst_ack_known_a, dst_ack_i, dst_clk_i, dst_rst_ni)
  // Destination: the held response bus does not change while the acknowledge level is high.
  `JICE_ASSERT(dst_bus_stable_a, dst_ack_q && $past(dst_ack_q) |-> $stable(dst_rsp_data_q),
               dst_clk_i, dst_rst_ni)

endmodule : jice_hs_cdc
