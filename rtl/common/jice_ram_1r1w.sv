// jice_ram_1r1w: synchronous RAM wrapper with one read port and one write port.
// Function: DEPTH words of WIDTH bits; one write (we_i) and one read (re_i) per cycle. A read
//           and a write of the same address in one cycle return the old word. Without
//           JICE_ASAP7 the storage is a behavioral array. With JICE_ASAP7 an array of more
//           than 4,096 bits is tiled from the fakeregfile_* macro of least area
//           (jice_ram_macro_pkg): rows in depth selected by the upper address bits of each
//           port, columns in width; smaller arrays stay behavioral (flops).
// Latency:  read data one cycle after re_i (the macro output, or its row select multiplexer
//           when tiled in depth); held until the next read. A write is visible to a read in
//           the next cycle.
// Handshakes: none; no reset (storage and read data are datapath).
// Hazard:   with JICE_ASAP7 the same-address read-during-write result is that of the macro;
//           its model returns the old word, which this wrapper's contract requires.
`include "jice_assert.svh"

module jice_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    // Write port
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read port: rdata_o the cycle after re_i
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 2, "jice_ram_1r1w: DEPTH must be at least 2")
  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_ram_1r1w: WIDTH must be at least 1")

`ifdef JICE_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif
  // Macros only for arrays the flow would refuse as flops.
  localparam bit USE_MACRO = ASAP7 && ((DEPTH * WIDTH) > jice_ram_macro_pkg::flop_max_bits());

  if (USE_MACRO) begin : g_macro
`ifdef JICE_ASAP7
    localparam int unsigned MACRO = jice_ram_macro_pkg::pick_macro(DEPTH, WIDTH, 1'b1);
    localparam int unsigned MD = jice_ram_macro_pkg::rf_depth(MACRO);
    localparam int unsigned MW = jice_ram_macro_pkg::rf_width(MACRO);
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (WIDTH + MW - 1) / MW;
    // Row select bits (0 when one row covers the depth).
    localparam int unsigned RSW = (AW > MAW) ? AW - MAW : 0;
    localparam int unsigned PAW = MAW + RSW;

    logic [    PAW-1:0] waddr_pad;
    logic [    PAW-1:0] raddr_pad;
    logic [COLS*MW-1:0] wdata_pad;
    logic [COLS*MW-1:0] row_rdata [ROWS];
    logic [   ROWS-1:0] row_we;
    logic [   ROWS-1:0] row_re;

    assign waddr_pad = PAW'(waddr_i);
    assign raddr_pad = PAW'(raddr_i);
    assign wdata_pad = (COLS * MW)'(wdata_i);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      if (RSW == 0) begin : g_one
        assign row_we[r] = we_i;
        assign row_re[r] = re_i;
      end else begin : g_sel
        assign row_we[r] = we_i && (waddr_pad[PAW-1:MAW] == RSW'(r));
        assign row_re[r] = re_i && (raddr_pad[PAW-1:MAW] == RSW'(r));
      end
      for (genvar c = 0; c < COLS; c++) begin : g_col
        jice_ram_1r1w_macro #(
            .MACRO(MACRO),
            .MD   (MD),
            .MW   (MW)
        ) u_macro (
            .clk_i  (clk_i),
            .we_i   (row_we[r]),
            .waddr_i(waddr_pad[MAW-1:0]),
            .wdata_i(wdata_pad[c*MW+:MW]),
            .re_i   (row_re[r]),
            .raddr_i(raddr_pad[MAW-1:0]),
            .rdata_o(row_rdata[r][c*MW+:MW])
        );
      end
    end

    if (RSW == 0) begin : g_out_one
      assign rdata_o = row_rdata[0][WIDTH-1:0];
    end else begin : g_out_sel
      // The row of the last read selects the output; it changes only on a read.
      logic [RSW-1:0] rd_row_q;
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          rd_row_q <= raddr_pad[PAW-1:MAW];
        end
      end
      assign rdata_o = row_rdata[rd_row_q][WIDTH-1:0];
    end
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Nonblocking read of the array: a write of the same address in this cycle is not seen.
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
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
  `JICE_ASSERT_KNOWN(we_known_a, we_i, clk_i, armed_q)
  `JICE_ASSERT_KNOWN(re_known_a, re_i, clk_i, armed_q)
  `JICE_ASSERT(waddr_range_a, we_i |-> int'(waddr_i) < DEPTH, clk_i, armed_q)
  `JICE_ASSERT(raddr_range_a, re_i |-> int'(raddr_i) < DEPTH, clk_i, armed_q)

endmodule : jice_ram_1r1w
