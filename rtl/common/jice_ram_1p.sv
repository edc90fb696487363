// jice_ram_1p: single-port synchronous RAM wrapper (one read or one write per cycle).
// Function: DEPTH words of WIDTH bits. A write request (req_i, we_i) stores wdata_i at addr_i;
//           a read request (req_i, !we_i) returns the word at addr_i. Without JICE_ASAP7 the
//           storage is a behavioral array. With JICE_ASAP7 an array of more than 4,096 bits
//           is tiled from the fakeram7_* macro of least area (jice_ram_macro_pkg): rows in
//           depth selected by the upper address bits, columns in width; smaller arrays stay
//           behavioral (flops). ECC: the SECDED code word is stored (jice_ram_ecc: the
//           encoder at the write, the decoder after the read data); storage, macro choice
//           and tiling take its width.
// Latency:  read data one cycle after the read request (the macro output, or its row select
//           multiplexer when tiled in depth, then the decoder with ECC); OUT_REG: two cycles,
//           from a register. Held until the next request (OUT_REG: until the next read's
//           data). Without OUT_REG, rdata_o is undefined after a write until the next read.
// Handshakes: none; no reset (storage and read data are datapath; the output register's
//           enable only decides when a register of undefined content is loaded).
`include "jice_assert.svh"

module jice_ram_1p #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 32,
    // SECDED code on the stored words; one register stage after the read data
    parameter  bit          ECC     = 1'b0,
    parameter  bit          OUT_REG = 1'b0,
    // Syndrome bits: one byte per code word of up to 64 data bits
    localparam int unsigned SYN_W   = jice_ram_macro_pkg::ecc_syn_w(WIDTH)
) (
    input  logic                     clk_i,
    // Request: read when !we_i, write when we_i
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    // Read data, the cycle after a read request (OUT_REG: two cycles)
    output logic [        WIDTH-1:0] rdata_o,
    // ECC result of the read data, valid with it (0 without ECC): corrected, uncorrectable,
    // syndromes (code word w at bit 8w)
    output logic                     ecc_ce_o,
    output logic                     ecc_ue_o,
    output logic [        SYN_W-1:0] ecc_syndrome_o
);

  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 2, "jice_ram_1p: DEPTH must be at least 2")
  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_ram_1p: WIDTH must be at least 1")

`ifdef JICE_ASAP7
  localparam bit ASAP7 = 1'b1;
`else
  localparam bit ASAP7 = 1'b0;
`endif
  // Stored word: WIDTH bits, or with ECC the SECDED code word.
  localparam int unsigned SW = ECC ? jice_ram_macro_pkg::ecc_code_w(WIDTH) : WIDTH;
  // Macros only for arrays the flow would refuse as flops.
  localparam bit USE_MACRO = ASAP7 && ((DEPTH * SW) > jice_ram_macro_pkg::flop_max_bits());

  // Stored words at the storage's write and read ports.
  logic [SW-1:0] st_wdata;
  logic [SW-1:0] st_rdata;
  // A read request to the storage in this cycle.
  logic          st_rd;

  assign st_rd = req_i && !we_i;

  // Encoder before the storage's write data; decoder and optional output register after its
  // read data (no ECC: the words as stored).
  jice_ram_ecc #(
      .WIDTH  (WIDTH),
      .ECC    (ECC),
      .OUT_REG(OUT_REG)
  ) u_ecc (
      .clk_i         (clk_i),
      .wdata_i       (wdata_i),
      .st_wdata_o    (st_wdata),
      .rd_i          (st_rd),
      .st_rdata_i    (st_rdata),
      .rdata_o       (rdata_o),
      .ecc_ce_o      (ecc_ce_o),
      .ecc_ue_o      (ecc_ue_o),
      .ecc_syndrome_o(ecc_syndrome_o)
  );

  if (USE_MACRO) begin : g_macro
`ifdef JICE_ASAP7
    localparam int unsigned MACRO = jice_ram_macro_pkg::pick_macro(DEPTH, SW, 1'b0);
    localparam int unsigned MD = jice_ram_macro_pkg::sp_depth(MACRO);
    localparam int unsigned MW = jice_ram_macro_pkg::sp_width(MACRO);
    localparam int unsigned AW = $clog2(DEPTH);
    localparam int unsigned MAW = $clog2(MD);
    localparam int unsigned ROWS = (DEPTH + MD - 1) / MD;
    localparam int unsigned COLS = (SW + MW - 1) / MW;
    // Row select bits (0 when one row covers the depth).
    localparam int unsigned RSW = (AW > MAW) ? AW - MAW : 0;
    localparam int unsigned PAW = MAW + RSW;

    logic [    PAW-1:0] addr_pad;
    logic [COLS*MW-1:0] wdata_pad;
    logic [COLS*MW-1:0] row_rdata [ROWS];
    logic [   ROWS-1:0] row_ce;

    assign addr_pad  = PAW'(addr_i);
    assign wdata_pad = (COLS * MW)'(st_wdata);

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
      assign st_rdata = row_rdata[0][SW-1:0];
    end else begin : g_out_sel
      // The row of the last read request selects the output; it changes only on a read, so
      // the output holds like the macros' outputs.
      logic [RSW-1:0] rd_row_q;
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          rd_row_q <= addr_pad[PAW-1:MAW];
        end
      end
      assign st_rdata = row_rdata[rd_row_q][SW-1:0];
    end
`endif
  end else begin : g_flop
    logic [SW-1:0] mem_q[DEPTH];
    logic [SW-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i && we_i) begin
        mem_q[addr_i] <= st_wdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        rdata_q <= we_i ? 'x : mem_q[addr_i];
      end
    end

    assign st_rdata = rdata_q;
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
