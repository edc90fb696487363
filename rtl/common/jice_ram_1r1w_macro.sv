// jice_ram_1r1w_macro: one ASAP7 register-file macro (fakeregfile_*), chosen by index.
// Function: in synthesis, the fakeregfile_<MD>x<MW> macro of jice_ram_macro_pkg index MACRO
//           (a black box from the platform's LEF and Liberty); in simulation, the generic
//           register-file model jice_asap7_rf_model at MD x MW. Both port clocks on clk_i,
//           the write mask all ones. Used only by jice_ram_1r1w's tiling, with JICE_ASAP7.
// Latency:  read data one cycle after re_i; held while re_i is low.
// Handshakes: none.
`ifdef JICE_ASAP7
`include "jice_assert.svh"

module jice_ram_1r1w_macro #(
    parameter int unsigned MACRO = 0,
    parameter int unsigned MD    = 128,
    parameter int unsigned MW    = 64
) (
    input  logic                  clk_i,
    // Write port
    input  logic                  we_i,
    input  logic [$clog2(MD)-1:0] waddr_i,
    input  logic [        MW-1:0] wdata_i,
    // Read port
    input  logic                  re_i,
    input  logic [$clog2(MD)-1:0] raddr_i,
    output logic [        MW-1:0] rdata_o
);

  `JICE_STATIC_ASSERT(g_dims_chk, (MD == jice_ram_macro_pkg::rf_depth(MACRO
                      )) && (MW == jice_ram_macro_pkg::rf_width(MACRO)),
                      "jice_ram_1r1w_macro: MD and MW must be the dimensions of MACRO")

  // The macros have a per-bit write mask; whole words are always written.
  localparam logic [MW-1:0] WMASK_ALL = '1;

`ifdef SYNTHESIS
  // Synthesis: the platform macro by name, a black box from its LEF and Liberty views.
  case (MACRO)
    0: begin : g_128x64
      fakeregfile_128x64 u_rf (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (WMASK_ALL),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    1: begin : g_64x64
      fakeregfile_64x64 u_rf (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (WMASK_ALL),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
    default:
    begin : g_32x46
      fakeregfile_32x46 u_rf (
          .wclk     (clk_i),
          .wen_in   (we_i),
          .waddr_in (waddr_i),
          .wdata_in (wdata_i),
          .wmask_in (WMASK_ALL),
          .rclk     (clk_i),
          .ren_in   (re_i),
          .raddr_in (raddr_i),
          .rdata_out(rdata_o)
      );
    end
  endcase
`else
  // Simulation: one model for every macro of the family, at the chosen macro's size. The
  // macro names are needed only by the netlist that synthesis writes.
  jice_asap7_rf_model #(
      .DEPTH(MD),
      .WIDTH(MW)
  ) u_model (
      .wclk_i (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .wmask_i(WMASK_ALL),
      .rclk_i (clk_i),
      .re_i   (re_i),
      .raddr_i(raddr_i),
      .rdata_o(rdata_o)
  );
`endif

  `JICE_ASSERT_KNOWN(we_known_a, we_i, clk_i, 1'b1)
  `JICE_ASSERT_KNOWN(re_known_a, re_i, clk_i, 1'b1)

endmodule : jice_ram_1r1w_macro
`endif  // JICE_ASAP7
