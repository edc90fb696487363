// jice_ram_1p_macro: one ASAP7 single-port macro (fakeram7_*), chosen by index.
// Function: in synthesis, the fakeram7_<MD>x<MW> macro of jice_ram_macro_pkg index MACRO
//           (a black box from the platform's LEF and Liberty); in simulation, the generic
//           single-port model jice_asap7_sp_model at MD x MW. Used only by jice_ram_1p's
//           tiling, only with JICE_ASAP7 defined.
// Latency:  read data one cycle after a read (ce_i, !we_i); held while ce_i is low.
// Handshakes: none.
`ifdef JICE_ASAP7
`include "jice_assert.svh"

module jice_ram_1p_macro #(
    parameter int unsigned MACRO = 0,
    parameter int unsigned MD    = 256,
    parameter int unsigned MW    = 256
) (
    input  logic                  clk_i,
    // Macro enable: read when !we_i, write when we_i
    input  logic                  ce_i,
    input  logic                  we_i,
    input  logic [$clog2(MD)-1:0] addr_i,
    input  logic [        MW-1:0] wdata_i,
    // Read data
    output logic [        MW-1:0] rdata_o
);

  `JICE_STATIC_ASSERT(g_dims_chk, (MD == jice_ram_macro_pkg::sp_depth(MACRO
                      )) && (MW == jice_ram_macro_pkg::sp_width(MACRO)),
                      "jice_ram_1p_macro: MD and MW must be the dimensions of MACRO")

`ifdef SYNTHESIS
  // Synthesis: the platform macro by name, a black box from its LEF and Liberty views.
  case (MACRO)
    0: begin : g_256x256
      fakeram7_256x256 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    1: begin : g_64x256
      fakeram7_64x256 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    2: begin : g_256x32
      fakeram7_256x32 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    3: begin : g_256x34
      fakeram7_256x34 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    4: begin : g_128x64
      fakeram7_128x64 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    5: begin : g_2048x39
      fakeram7_2048x39 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    6: begin : g_64x21
      fakeram7_64x21 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    7: begin : g_64x25
      fakeram7_64x25 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
    default:
    begin : g_64x28
      fakeram7_64x28 u_ram (
          .clk    (clk_i),
          .ce_in  (ce_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i),
          .rd_out (rdata_o)
      );
    end
  endcase
`else
  // Simulation: one model for every macro of the family, at the chosen macro's size. The
  // macro names are needed only by the netlist that synthesis writes.
  jice_asap7_sp_model #(
      .DEPTH(MD),
      .WIDTH(MW)
  ) u_model (
      .clk_i  (clk_i),
      .ce_i   (ce_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );
`endif

  `JICE_ASSERT_KNOWN(ce_known_a, ce_i, clk_i, 1'b1)

endmodule : jice_ram_1p_macro
`endif  // JICE_ASAP7
