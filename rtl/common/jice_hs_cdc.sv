// jice_hs_cdc: four-phase request/acknowledge clock-domain crossing of a request word and
//           its response word between two asynchronous clocks.
// Function: only the request level (src to dst) and the acknowledge level (dst to src) cross,
//           each a flop into a jice_sync. Each held bus (request word and phase bit, response
//           word and phase bit) is sampled by the other side only after its synchronized
//           level has risen, and does not change until the level has fallen.
// Latency:  src_req_i to dst_req_o = 1 src + SYNC_STAGES+2 dst cycles; dst_ack_i to
//           src_done_o = 1 dst + SYNC_STAGES+2 src cycles; src_busy_o falls about
//           SYNC_STAGES+1 cycles of each clock after src_done_o.
// Handshakes: src_req_i/!src_busy_o is valid/ready (hold src_req_i and its data until taken).
//           dst_req_o pulses once per request with dst_req_data_o, held until the next one;
//           dst_ack_i pulses once per dst_req_o, in that cycle or later, with dst_rsp_data_i.
//           src_done_o pulses once per request; src_rsp_data_o holds until the next one.
// Reset:    either side may reset alone. Source reset: its request is abandoned; the
//           destination drops the answer of a request whose level fell before dst_ack_i, and
//           the source waits out its synchronizer. Destination reset: the request in flight
//           is served again; an answer whose phase is not the current request's is ignored.
//           Rule (asserted): the source clock must not be faster than the destination clock,
//           so that the request level stays low SYNC_STAGES+1 destination edges after a reset.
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
  `JICE_STATIC_ASSERT(g_sync_chk, SYNC_STAGES >= 2, "jice_hs_cdc: SYNC_STAGES must be at least 2")

  // ---------------------------------------------------------------------------------------
  // Source domain
  // ---------------------------------------------------------------------------------------
  logic                   src_req_q;  // request level, crosses to dst
  logic [      REQ_W-1:0] src_req_data_q;  // held request bus, crosses to dst
  logic                   src_ack_sync;  // acknowledge level, synchronized to src
  logic                   src_ack_seen_q;  // previous src_ack_sync, for the rising edge
  logic [SYNC_STAGES-1:0] src_up_q;  // ones shifted in after reset: src_ack_sync is valid
  logic                   src_up;
  logic                   src_accept;
  logic                   src_ack_rise;
  logic                   src_ack_match;  // the rise answers the current request
  logic                   src_phase_q;  // request phase, toggled per request, crosses
  logic                   src_done_q;
  logic [      RSP_W-1:0] src_rsp_data_q;
  // Destination domain signals (declared here: the source samples dst_rsp_data_q)
  logic                   dst_req_sync;  // request level, synchronized to dst
  logic                   dst_start;  // a request level seen with nothing in progress
  logic                   dst_keep;  // the request being served still stands
  logic                   dst_serve_q;  // dst_req_o given, dst_ack_i not yet
  logic                   dst_drop_q;  // the request level fell while serving
  logic                   dst_req_q;  // dst_req_o pulse
  logic [      REQ_W-1:0] dst_req_data_q;
  logic                   dst_ack_q;  // acknowledge level, crosses to src
  logic [      RSP_W-1:0] dst_rsp_data_q;  // held response bus, crosses to src
  logic                   dst_phase_q;  // phase of the request being served
  logic                   dst_rsp_phase_q;  // phase answered, crosses with the response

  // The request level stays high until the acknowledge comes back, and no new request is
  // accepted until the acknowledge has fallen again: the held buses never change while the
  // other side may sample them. After a source reset the synchronizer of the acknowledge
  // holds reset values for SYNC_STAGES cycles; src_up waits them out, so an acknowledge
  // level still high from before the reset keeps src_busy_o high until it falls.
  assign src_up        = src_up_q[SYNC_STAGES-1];
  assign src_busy_o    = src_req_q || src_ack_sync || !src_up;
  assign src_accept    = src_req_i && !src_busy_o;
  assign src_ack_rise  = src_req_q && src_ack_sync && !src_ack_seen_q;
  assign src_ack_match = src_ack_rise && (dst_rsp_phase_q == src_phase_q);

  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_up_q       <= '0;
      src_req_q      <= 1'b0;
      src_ack_seen_q <= 1'b0;
      src_done_q     <= 1'b0;
    end else begin
      src_up_q       <= {src_up_q[SYNC_STAGES-2:0], 1'b1};
      src_ack_seen_q <= src_ack_sync;
      src_done_q     <= src_ack_match;
      if (src_accept) begin
        src_req_q <= 1'b1;
      end else if (src_ack_match) begin
        src_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_req_data_q <= src_req_data_i;
    end
  end

  // The phase tells the answer to this request from a late one to an earlier request that a
  // destination reset made the destination serve again.
  always_ff @(posedge src_clk_i or negedge src_rst_ni) begin
    if (!src_rst_ni) begin
      src_phase_q <= 1'b0;
    end else if (src_accept) begin
      src_phase_q <= !src_phase_q;
    end
  end

  // CDC: dst_rsp_data_q is stable while the acknowledge level is high.
  always_ff @(posedge src_clk_i) begin
    if (src_ack_match) begin
      src_rsp_data_q <= dst_rsp_data_q;
    end
  end

  assign src_done_o     = src_done_q;
  assign src_rsp_data_o = src_rsp_data_q;

  // ---------------------------------------------------------------------------------------
  // Destination domain. A request starts when its level is seen high with no request being
  // served and the acknowledge level low (the previous level has been seen low). The
  // acknowledge level rises only for a request whose level stayed high from its start to
  // dst_ack_i; otherwise the source has been reset and the response is dropped.
  // ---------------------------------------------------------------------------------------
  assign dst_start      = dst_req_sync && !dst_serve_q && !dst_ack_q;
  assign dst_keep       = dst_req_sync && !dst_drop_q;

  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      dst_serve_q <= 1'b0;
      dst_drop_q  <= 1'b0;
      dst_req_q   <= 1'b0;
      dst_ack_q   <= 1'b0;
    end else begin
      dst_req_q <= dst_start;
      if (dst_start) begin
        dst_serve_q <= 1'b1;
      end else if (dst_ack_i) begin
        dst_serve_q <= 1'b0;
      end
      dst_drop_q <= dst_serve_q && !dst_ack_i && (dst_drop_q || !dst_req_sync);
      // The acknowledge level falls once the request level is seen low (fourth phase).
      if (dst_serve_q && dst_ack_i && dst_keep) begin
        dst_ack_q <= 1'b1;
      end else if (!dst_req_sync) begin
        dst_ack_q <= 1'b0;
      end
    end
  end

  // CDC: src_req_data_q is stable while the request level is high.
  always_ff @(posedge dst_clk_i) begin
    if (dst_start) begin
      dst_req_data_q <= src_req_data_q;
      dst_phase_q    <= src_phase_q;
    end
  end

  always_ff @(posedge dst_clk_i) begin
    if (dst_ack_i) begin
      dst_rsp_data_q  <= dst_rsp_data_i;
      dst_rsp_phase_q <= dst_phase_q;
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
  `JICE_ASSERT(src_bus_stable_a, src_req_q && $past(src_req_q) |-> $stable({src_phase_q,
                                                                            src_req_data_q}),
               src_clk_i, src_rst_ni)
  // Source: a new request only with the acknowledge level seen low and valid.
  `JICE_ASSERT(src_accept_a, src_accept |-> src_up && !src_ack_sync, src_clk_i, src_rst_ni)
  // Destination: one acknowledge per request, never without one being served; one request
  // pulse per start.
  `JICE_ASSERT(dst_ack_pend_a, dst_ack_i |-> dst_serve_q, dst_clk_i, dst_rst_ni)
  `JICE_ASSERT(dst_req_serve_a, dst_req_o |-> dst_serve_q && !dst_ack_q, dst_clk_i, dst_rst_ni)
  `JICE_ASSERT(dst_serve_ack_a, !(dst_serve_q && dst_ack_q), dst_clk_i, dst_rst_ni)
  `JICE_ASSERT_KNOWN(dst_ack_known_a, dst_ack_i, dst_clk_i, dst_rst_ni)
  // Destination: the held response bus does not change while the acknowledge level is high.
  `JICE_ASSERT(dst_bus_stable_a, dst_ack_q && $past(dst_ack_q) |-> $stable({dst_rsp_phase_q,
                                                                            dst_rsp_data_q}),
               dst_clk_i, dst_rst_ni)
  // A response dropped after a source reset.
  `JICE_COVER(dst_drop_c, dst_serve_q && dst_ack_i && !dst_keep, dst_clk_i, dst_rst_ni)

`ifndef SYNTHESIS
  // Source reset rule: before a new request the request level must have been low at
  // SYNC_STAGES + 1 consecutive rising edges of the destination clock. The destination may
  // still raise the acknowledge of a request whose level has fallen while the fall passes its
  // synchronizer (SYNC_STAGES edges, dst_keep sees the old level), and lowers it at the next
  // edge; a new request that rises earlier can take that late acknowledge, with the old
  // response, when the phases agree. Normal operation keeps the rule by itself (a new request
  // waits for the acknowledge to fall, three destination edges after the level fell); only a
  // source reset can break it, when SYNC_STAGES + 1 source periods (the shortest low time
  // after a reset through jice_rst_sync) are not longer than SYNC_STAGES + 1 destination
  // periods, i.e. when the source clock is faster than the destination clock. The check uses
  // a count of accepted requests kept by the source and not reset (a source reset must not
  // hide a request; only changes of the count are compared, so its start value is free).
  localparam int unsigned LOW_MIN = SYNC_STAGES + 1;
  localparam int unsigned LOW_W = $clog2(LOW_MIN + 1);
  logic [      7:0] src_acc_cnt_q;
  logic [      7:0] rule_cnt_q;  // src_acc_cnt_q at the previous destination edge
  logic [LOW_W-1:0] rule_low_q;  // consecutive destination edges with the level low
  always_ff @(posedge src_clk_i) begin
    if (src_accept) begin
      src_acc_cnt_q <= src_acc_cnt_q + 1'b1;
    end
  end
  always_ff @(posedge dst_clk_i or negedge dst_rst_ni) begin
    if (!dst_rst_ni) begin
      rule_low_q <= LOW_W'(LOW_MIN);
    end else if (src_req_q) begin
      rule_low_q <= '0;
    end else if (rule_low_q != LOW_W'(LOW_MIN)) begin
      rule_low_q <= rule_low_q + 1'b1;
    end
  end
  always_ff @(posedge dst_clk_i) begin
    rule_cnt_q <= src_acc_cnt_q;
  end
  `JICE_ASSERT(src_low_time_a, (src_acc_cnt_q != rule_cnt_q) |-> (rule_low_q == LOW_W'(LOW_MIN)),
               dst_clk_i, dst_rst_ni)
`endif

endmodule : jice_hs_cdc
