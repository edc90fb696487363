// jice_ram_1p: single-port synchronous RAM wrapper (one read or one write per cycle).
// Function: DEPTH words of WIDTH bits. A write request (req_i, we_i) stores wdata_i at addr_i;
//           a read request (req_i, !we_i) returns the word at addr_i. Without JICE_ASAP7 the
//           storage is a behavioral array (simulation and technology-independent synthesis).
//           With JICE_ASAP7 an array of more than 4,096 bits is tiled from the fakeram7_*
//           macro of least area (jice_ram_macro_pkg): rows in depth selected by the upper
//           address bits, columns in width; smaller arrays stay behavioral (flops).
// Latency:  read data one cycle after the read request (rdata_o is the macro output, or its
//           row select multiplexer when tiled in depth); held until the next request. After a
//           write request rdata_o is undefined (X in simulation) until the next read.
// Handshakes: none; no reset (storage and read data are datapath).
`include "jice_assert.svh"

module jice_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    // Request: read when !we_i, write when we_i
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read data, the cycle after a read request
    output logic [        WIDTH-1:0] rdata_o
);

  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 2, "jice_ram_1p: DEPTH must be at least 2")
  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_ram_1p: WIDTH must be at least 1")

`ifdef JICE_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif
  // Macros only for arrays the flow would refuse as flops.
  localparam bit USE_MACRO = ASAP7 && ((DEPTH * WIDTH) > jice_ram_macro_pkg::flop_max_bits());

  if (USE_MACRO) begin : g_macro
`ifdef JICE_ASAP7
    localparam int unsigned MACRO = jice_ram_macro_pkg::pick_macro(DEPTH, WIDTH, 1'b0);
    localparam int unsigned MD = jice_ram_macro_pkg::sp_depth(MACRO);
    localparam int unsigned MW = jice_ram_macro_pkg::sp_width(MACRO);
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    // Row select bits (0 when one row covers the depth).
    localparam int unsigned RSW = (AW > MAW) ? AW - MAW : 0;
    localparam int unsigned PAW = MAW + RSW;

    logic [    PAW-1:0] addr_pad;
    logic [COLS*MW-1:0] wdata_pad;
    logic [COLS*MW-1:0] row_rdata [ROWS];
    logic [   ROWS-1:0] row_ce;

    assign addr_pad  = PAW'(addr_i);
    assign wdata_pad = (COLS * MW)'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      if (RSW == 0) begin : g_one
        assign row_ce[r] = req_i;
      end else begin : g_sel
        assign row_ce[r] = req_i && (addr_pad[PAW-1:MAW] == RSW'(r));
      end
      for (genvar c = 0; c < COLS; c++) begin : g_col
        jice_ram_1p_macro #(
            .MACRO(MACRO),
            .MD   (MD),
            .MW   (MW)
        ) u_macro (
            .clk_i  (clk_i),
            .ce_i   (row_ce[r]),
            .we_i   (we_i),
            .addr_i (addr_pad[MAW-1:0]),
            .wdata_i(wdata_pad[c*MW+:MW]),
            .rdata_o(row_rdata[r][c*MW+:MW])
        );
      end
    end

    if (RSW == 0) begin : g_out_one
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end else begin : g_out_sel
      // The row of the last read request selects the output; it changes only on a read, so
      // the output holds like the macros' outputs.
      logic [RSW-1:0] rd_row_q;
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          rd_row_q <= addr_pad[PAW-1:MAW];
        end
      end
      assign rdata_o = row_rdata[rd_row_q][WIDTH-1:0];
    end
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        rdata_q <= we_i ? 'x : mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // The wrapper has no reset. Its users' controls come from flops with an asynchronous reset,
  // which a simulation from random initial state may enter without a falling reset edge
  // (the synchronized reset can start low); such flops hold random values until the first
  // clock edge. The checks start after that edge: armed_q is a 2-state variable, 0 at time
  // zero by the language's default (not an initializer), and 1 from the first edge on.
`ifndef SYNTHESIS
  bit armed_q;
  always @(posedge clk_i) begin
    armed_q <= 1'b1;
  end
`endif
  `JICE_ASSERT_KNOWN(req_known_a, req_i, clk_i, armed_q)
  `JICE_ASSERT(addr_range_a, req_i |-> int'(addr_i) < DEPTH, clk_i, armed_q)

endmodule : jice_ram_1p
