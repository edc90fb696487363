// jice_ram_ecc: the RAM wrappers' code and output stage (jice_ram_1p, jice_ram_1r1w).
// Function: write side: the stored word of wdata_i, its SECDED code word with ECC
//           (jice_secded_enc), else wdata_i. Read side: the data, ECC result and syndromes
//           of the storage's read word, through jice_secded_dec with ECC (corrected data),
//           else the word as stored with flags 0; with OUT_REG through one register stage.
// Latency:  write side combinational. Read side combinational, or with OUT_REG one cycle:
//           the output registers are loaded in the cycle after rd_i (when the storage's
//           read word is that read's) and hold until the next read's data.
// Handshakes: none; no reset (data and flags are datapath; the load enable only decides when
//           a register of undefined content is loaded).
`include "jice_assert.svh"

module jice_ram_ecc #(
    parameter  int unsigned WIDTH   = 32,
    // SECDED code on the stored words; one register stage after the read data
    parameter  bit          ECC     = 1'b0,
    parameter  bit          OUT_REG = 1'b0,
    // Stored word: WIDTH bits, or with ECC the SECDED code word
    localparam int unsigned SW      = ECC ? jice_ram_macro_pkg::ecc_code_w(WIDTH) : WIDTH,
    // Syndrome bits: one byte per code word of up to 64 data bits
    localparam int unsigned SYN_W   = jice_ram_macro_pkg::ecc_syn_w(WIDTH)
) (
    input  logic             clk_i,
    // Write side: the user's write data and the word the storage stores
    input  logic [WIDTH-1:0] wdata_i,
    output logic [   SW-1:0] st_wdata_o,
    // Read side: a read request to the storage in this cycle, the storage's read word (the
    // cycle after the request), the user's read data and its ECC result (corrected,
    // uncorrectable, syndromes with code word w at bit 8w; 0 without ECC)
    input  logic             rd_i,
    input  logic [   SW-1:0] st_rdata_i,
    output logic [WIDTH-1:0] rdata_o,
    output logic             ecc_ce_o,
    output logic             ecc_ue_o,
    output logic [SYN_W-1:0] ecc_syndrome_o
);

  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_ram_ecc: WIDTH must be at least 1")

  // Read data and its ECC result before the optional output register.
  logic [WIDTH-1:0] rd_data;
  logic             rd_ce;
  logic             rd_ue;
  logic [SYN_W-1:0] rd_syn;

  if (ECC) begin : g_ecc
    `JICE_STATIC_ASSERT(g_code_chk, (SW == jice_secded_pkg::code_w(WIDTH
                        )) && (SYN_W == jice_secded_pkg::syn_w(WIDTH)),
                        "jice_ram_ecc: ECC widths differ from jice_secded_pkg")

    // Encoder before the storage's write data, decoder after its read data.
    jice_secded_enc #(
        .DATA_W(WIDTH)
    ) u_enc (
        .data_i(wdata_i),
        .code_o(st_wdata_o)
    );

    jice_secded_dec #(
        .DATA_W(WIDTH)
    ) u_dec (
        .code_i    (st_rdata_i),
        .data_o    (rd_data),
        .syndrome_o(rd_syn),
        .word_ce_o (),
        .word_ue_o (),
        .ce_o      (rd_ce),
        .ue_o      (rd_ue)
    );
  end else begin : g_no_ecc
    assign st_wdata_o = wdata_i;
    assign rd_data    = st_rdata_i;
    assign rd_ce      = 1'b0;
    assign rd_ue      = 1'b0;
    assign rd_syn     = '0;
  end

  if (OUT_REG) begin : g_out_reg
    // A read's data is at rd_data in the cycle after rd_i; the output registers take it then
    // and hold it until the next read's data (a write does not change them). rd_q has no
    // reset: it only enables registers whose content is undefined until the first read.
    logic             rd_q;
    logic [WIDTH-1:0] rdata_q;
    logic             ce_q;
    logic             ue_q;
    logic [SYN_W-1:0] syn_q;

    always_ff @(posedge clk_i) begin
      rd_q <= rd_i;
    end

    always_ff @(posedge clk_i) begin
      if (rd_q) begin
        rdata_q <= rd_data;
        ce_q    <= rd_ce;
        ue_q    <= rd_ue;
        syn_q   <= rd_syn;
      end
    end

    assign rdata_o        = rdata_q;
    assign ecc_ce_o       = ce_q;
    assign ecc_ue_o       = ue_q;
    assign ecc_syndrome_o = syn_q;
  end else begin : g_out_comb
    // Without the register stage the clock and the read strobe are not needed.
    logic unused_rd;
    assign unused_rd      = ^{clk_i, rd_i};
    assign rdata_o        = rd_data;
    assign ecc_ce_o       = rd_ce;
    assign ecc_ue_o       = rd_ue;
    assign ecc_syndrome_o = rd_syn;
  end

  // The stage has no reset; its user's read request comes from flops with an asynchronous
  // reset that may hold random values until the first clock edge of a simulation from random
  // initial state (jice_ram_1p explains why). The check starts after that edge: armed_q is a
  // 2-state variable, 0 at time zero by the language's default, 1 from the first edge on.
`ifndef SYNTHESIS
  bit armed_q;
  always @(posedge clk_i) begin
    armed_q <= 1'b1;
  end
`endif
  `JICE_ASSERT_KNOWN(rd_known_a, rd_i, clk_i, armed_q)

endmodule : jice_ram_ecc
