// jice_skid: skid buffer (two-entry pipeline register) that cuts every path of a valid/ready
//           interface.
// Function: out_data_o and out_valid_o come from the output register; in_ready_o comes from a
//           register (high while the skid register is empty). A word that arrives while the
//           output is stalled waits in the skid register and moves to the output when the
//           output is taken.
// Latency:  one cycle from input to output. Full throughput: one transfer per cycle on both
//           sides while out_ready_i is high.
// Handshakes: valid/ready on both sides; a transfer happens when valid and ready are both
//           high. No combinational path from any input to any output.
`include "jice_assert.svh"

module jice_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    // Input side
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [WIDTH-1:0] in_data_i,
    // Output side
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [WIDTH-1:0] out_data_o
);

  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_skid: WIDTH must be at least 1")

  logic             out_vld_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_vld_q;
  logic [WIDTH-1:0] skid_data_q;
  logic             push;
  logic             pop;
  logic             out_free;  // the output register can take a word at the end of the cycle

  assign in_ready_o  = !skid_vld_q;
  assign out_valid_o = out_vld_q;
  assign out_data_o  = out_data_q;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_vld_q && out_ready_i;
  assign out_free    = !out_vld_q || out_ready_i;

  // Valid flags. Order: the skid word (older) moves to the output before a new word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_vld_q  <= 1'b0;
      skid_vld_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_vld_q <= skid_vld_q || push;
      end
      if (skid_vld_q) begin
        skid_vld_q <= !pop;
      end else begin
        skid_vld_q <= push && !out_free;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free && skid_vld_q) begin
      out_data_q <= skid_data_q;
    end else if (out_free && push) begin
      out_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push && !out_free) begin
      skid_data_q <= in_data_i;
    end
  end

  `JICE_ASSERT_KNOWN(in_valid_known_a, in_valid_i)
  `JICE_ASSERT_KNOWN(out_ready_known_a, out_ready_i)
  `JICE_ASSERT_HS(in_hs, in_valid_i, in_ready_o, in_data_i)
  `JICE_ASSERT_HS(out_hs, out_valid_o, out_ready_i, out_data_o)
  // The skid register is used only while the output is stalled.
  `JICE_ASSERT(skid_order_a, skid_vld_q |-> out_vld_q)

endmodule : jice_skid
