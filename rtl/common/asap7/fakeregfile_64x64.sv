// fakeregfile_64x64: simulation model of the ASAP7 platform macro of this name (64 words of 64
//           bits, one read and one write port, per-bit write mask), for the simulation of a
//           synthesized netlist that instantiates the macro (the body-controller netlist).
//           The RTL simulation does not use it: jice_ram_1r1w_macro instantiates
//           jice_asap7_rf_model directly. Port names are those of the macro's LEF and Liberty.
// Function, latency: see jice_asap7_rf_model.
// Handshakes: none.
`include "jice_assert.svh"

module fakeregfile_64x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out
);

  jice_asap7_rf_model #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .wclk_i (wclk),
      .we_i   (wen_in),
      .waddr_i(waddr_in),
      .wdata_i(wdata_in),
      .wmask_i(wmask_in),
      .rclk_i (rclk),
      .re_i   (ren_in),
      .raddr_i(raddr_in),
      .rdata_o(rdata_out)
  );

  `JICE_ASSERT_KNOWN(wen_known_a, wen_in, wclk, 1'b1)

endmodule : fakeregfile_64x64
