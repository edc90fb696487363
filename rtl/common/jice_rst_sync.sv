// jice_rst_sync: reset synchronizer, asynchronous assertion and synchronous release.
// Function: rst_no falls as soon as rst_ni falls (no clock needed) and rises two clk_i edges
//           after rst_ni has risen, so every flop of the domain leaves reset on the same
//           edge with the full recovery time. With test_en_i high (scan test) rst_no follows
//           rst_ni directly, so the reset is controllable from the pin during scan.
// Latency:  assertion: none (combinational through the flops' asynchronous clear);
//           release: RST_STAGES clk_i rising edges.
// Handshakes: none. test_en_i is static during functional operation.
`include "jice_assert.svh"

module jice_rst_sync #(
    parameter int unsigned RST_STAGES = 2
) (
    // Clock of the domain whose reset is made
    input  logic clk_i,
    // Raw asynchronous reset, active low
    input  logic rst_ni,
    // Scan test mode: bypass the synchronizer
    input  logic test_en_i,
    // Domain reset, active low: asserted asynchronously, released on a clk_i edge
    output logic rst_no
);

  `JICE_STATIC_ASSERT(g_stages_chk, RST_STAGES >= 2, "jice_rst_sync: RST_STAGES must be >= 2")

  logic [RST_STAGES-1:0] rst_sync_q;

  // A constant 1 shifts in after the raw reset is released; the raw reset clears every stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rst_sync_q <= '0;
    end else begin
      rst_sync_q <= {rst_sync_q[RST_STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = test_en_i ? rst_ni : rst_sync_q[RST_STAGES-1];

`ifndef SYNTHESIS
  // The domain reset is low on every edge where the raw reset is low. A simulation that
  // starts with the raw reset already low has no falling edge, so the stages clear only on
  // the first clock edge: the check starts after it.
  bit armed = 1'b0;
  always @(posedge clk_i) begin
    armed <= 1'b1;
  end
  `JICE_ASSERT(rst_follows_a, !rst_ni |-> !rst_no, clk_i, armed)
`endif
  `JICE_ASSERT_KNOWN(test_en_known_a, test_en_i, clk_i, 1'b1)

endmodule : jice_rst_sync
