// jice_keyport_sva: key-load port assertions on jice_top (bound by jice_sva_bind.sv).
// Function: request held with a stable command until accepted; response held and stable
//           until taken; one command in progress at a time: the request ready low from the
//           acceptance until the response is taken, and a response only while a command is
//           in progress.
module jice_keyport_sva #(
    parameter int unsigned CTX_W = 8
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             req_valid,
    input logic             req_ready,
    input logic [      1:0] req_cmd,
    input logic [CTX_W-1:0] req_ctx,
    input logic [      1:0] req_size,
    input logic [    255:0] req_key,
    input logic [     15:0] req_policy,
    input logic             rsp_valid,
    input logic             rsp_ready,
    input logic [      1:0] rsp_status,
    input logic [CTX_W-1:0] rsp_ctx
);
  `include "jice_assert.svh"

  logic busy_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= 1'b0;
    else if (req_valid && req_ready) busy_q <= 1'b1;
    else if (rsp_valid && rsp_ready) busy_q <= 1'b0;
  end

  `JICE_ASSERT_HS(a_req_hs, req_valid, req_ready, {req_cmd, req_ctx, req_size, req_key, req_policy})
  `JICE_ASSERT_HS(a_rsp_hs, rsp_valid, rsp_ready, {rsp_status, rsp_ctx})
  `JICE_ASSERT_KNOWN(a_known, {req_ready, rsp_valid})
  `JICE_ASSERT(a_one_cmd, busy_q |-> !req_ready)
  `JICE_ASSERT(a_rsp_busy, rsp_valid |-> busy_q)

endmodule : jice_keyport_sva
