// fakeram7_64x28: simulation model of the ASAP7 platform macro of this name (64 words of
//           28 bits, one port, no write mask). The port names are those of the macro's LEF
//           and Liberty views. Simulation only; synthesis takes the macro as a black box.
// Function, latency: see jice_asap7_sp_model.
// Handshakes: none.
`include "jice_assert.svh"

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  jice_asap7_sp_model #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .clk_i  (clk),
      .ce_i   (ce_in),
      .we_i   (we_in),
      .addr_i (addr_in),
      .wdata_i(wd_in),
      .rdata_o(rd_out)
  );

  `JICE_ASSERT_KNOWN(ce_known_a, ce_in, clk, 1'b1)

endmodule : fakeram7_64x28
