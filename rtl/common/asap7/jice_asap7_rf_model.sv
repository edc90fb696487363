// jice_asap7_rf_model: simulation model of an ASAP7 fakeregfile_* register-file macro.
// Function: DEPTH words of WIDTH bits with one write port (wclk, wen_in, waddr_in, wdata_in,
//           wmask_in: a mask bit of 1 writes that data bit) and one read port (rclk, ren_in,
//           raddr_in, rdata_out), as the macro's port list describes it. Simulation only: the
//           macro is a black box from the platform's LEF and Liberty in synthesis.
// Latency:  ren_in: rdata_out holds the addressed word after the rising edge of rclk; a write
//           of the same address on the same edge is not seen (old word). Without ren_in,
//           rdata_out holds its value.
// Handshakes: none.
`include "jice_assert.svh"

module jice_asap7_rf_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64
) (
    input  logic                     wclk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic [        WIDTH-1:0] wmask_i,
    input  logic                     rclk_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge wclk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
    end
  end

  always_ff @(posedge rclk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `JICE_ASSERT_KNOWN(we_known_a, we_i, wclk_i, 1'b1)
  `JICE_ASSERT_KNOWN(re_known_a, re_i, rclk_i, 1'b1)
  `JICE_ASSERT(waddr_known_a, we_i |-> !$isunknown(waddr_i), wclk_i, 1'b1)
  `JICE_ASSERT(raddr_known_a, re_i |-> !$isunknown(raddr_i), rclk_i, 1'b1)

endmodule : jice_asap7_rf_model
