// jice_asap7_sp_model: simulation model of an ASAP7 fakeram7_* single-port macro.
// Function: DEPTH words of WIDTH bits behind one port, as the macro's port list describes it
//           (clk, ce_in, we_in, addr_in, wd_in, rd_out; no write mask). Simulation only: the
//           macro is a black box from the platform's LEF and Liberty in synthesis.
// Latency:  ce_in with !we_in: rd_out holds the addressed word after the rising edge.
//           ce_in with we_in: the word is written and rd_out is undefined (X) until the next
//           read. Without ce_in, rd_out holds its value.
// Handshakes: none.
`include "jice_assert.svh"

module jice_asap7_sp_model #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 256
) (
    input  logic                     clk_i,
    input  logic                     ce_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      rdata_q <= we_i ? 'x : mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  `JICE_ASSERT_KNOWN(ce_known_a, ce_i, clk_i, 1'b1)
  `JICE_ASSERT(ctrl_known_a, ce_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule : jice_asap7_sp_model
