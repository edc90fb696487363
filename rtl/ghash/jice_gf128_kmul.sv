// jice_gf128_kmul: Karatsuba-Ofman 128 x 128 carry-less multiplier, pipelined.
// Function: p = a * b over GF(2)[x], unreduced (degree <= 254). a and b are 128-bit blocks in
//           the bit order of NIST SP 800-38D (register bit [127-i] is the coefficient of
//           x^i); p is in polynomial order (bit i is the coefficient of x^i). Recursion
//           128 -> 64 -> 32 -> 16 -> 8 bits: each level splits a product into low, high and
//           middle ((lo+hi)*(lo+hi)) products; 81 schoolbook 8 x 8 products at the base; each
//           combine level forms L + x^h (M + L + H) + x^2h H. The operands come from
//           registers outside: a_i/b_i drive the low and high branches, a_dup_i/b_dup_i (the
//           same values in duplicate registers) the middle branch, so that no register bit
//           drives more than a third of the tree.
// Latency:  STAGES cycles from the operand registers to p_o: p_o is combinational in the
//           STAGES-th cycle after the operands were loaded (STAGES-1 internal registers,
//           placed after the base products and after combine levels as CUT below).
// Handshakes: valid_i marks a loaded operand pair; valid_o marks p_o. The internal
//           registers load only with their stage's valid (valid-driven enables) or with
//           the zero pass clr_i, which follows zeroed operands through every stage.
`include "jice_assert.svh"

module jice_gf128_kmul #(
    parameter int unsigned STAGES = 2
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    // Operands (registered outside), SP 800-38D bit order
    input  logic         valid_i,
    input  logic         clr_i,    // operands are zero: stages load zeros, no result
    input  logic [127:0] a_i,
    input  logic [127:0] a_dup_i,
    input  logic [127:0] b_i,
    input  logic [127:0] b_dup_i,
    // Unreduced product, polynomial order
    output logic         valid_o,
    output logic [254:0] p_o
);

  localparam int unsigned BLK = 128;
  localparam int unsigned LEVELS = 4;  // recursion depth: 8-bit base
  localparam int unsigned BASE_W = BLK >> LEVELS;
  // Register placement: bit 0 after the base products, bit k after combine level k
  // (combine level k builds the products of recursion level LEVELS-k).
  localparam logic [LEVELS:0] CUT = (STAGES == 1) ? 5'b00000 :
                                    (STAGES == 2) ? 5'b00100 :
                                    (STAGES == 3) ? 5'b01001 : 5'b10101;

  `JICE_STATIC_ASSERT(g_stages_chk, (STAGES >= 1) && (STAGES <= 4),
                      "jice_gf128_kmul: STAGES must be 1 to 4")

  // ---------------------------------------------------------------------------------------
  // Operands in polynomial order
  // ---------------------------------------------------------------------------------------
  logic [BLK-1:0] ap;
  logic [BLK-1:0] apd;
  logic [BLK-1:0] bp;
  logic [BLK-1:0] bpd;

  for (genvar i = 0; i < BLK; i++) begin : g_rev
    assign ap[i]  = a_i[BLK-1-i];
    assign apd[i] = a_dup_i[BLK-1-i];
    assign bp[i]  = b_i[BLK-1-i];
    assign bpd[i] = b_dup_i[BLK-1-i];
  end

  // ---------------------------------------------------------------------------------------
  // Operand split tree: level L has 3^L operand pairs of 128 >> L bits
  // ---------------------------------------------------------------------------------------
  for (genvar L = 1; L <= LEVELS; L++) begin : g_op
    localparam int unsigned W = BLK >> L;
    localparam int unsigned N = 3 ** L;
    logic [W-1:0] a[N];
    logic [W-1:0] b[N];
    if (L == 1) begin : g_top
      assign a[0] = ap[W-1:0];
      assign a[1] = ap[2*W-1:W];
      assign a[2] = apd[W-1:0] ^ apd[2*W-1:W];
      assign b[0] = bp[W-1:0];
      assign b[1] = bp[2*W-1:W];
      assign b[2] = bpd[W-1:0] ^ bpd[2*W-1:W];
    end else begin : g_sub
      for (genvar k = 0; k < N / 3; k++) begin : g_node
        assign a[3*k]   = g_op[L-1].a[k][W-1:0];
        assign a[3*k+1] = g_op[L-1].a[k][2*W-1:W];
        assign a[3*k+2] = g_op[L-1].a[k][W-1:0] ^ g_op[L-1].a[k][2*W-1:W];
        assign b[3*k]   = g_op[L-1].b[k][W-1:0];
        assign b[3*k+1] = g_op[L-1].b[k][2*W-1:W];
        assign b[3*k+2] = g_op[L-1].b[k][W-1:0] ^ g_op[L-1].b[k][2*W-1:W];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Products: g_pr[L].p are the products of level L (3^L of 2*(128>>L)-1 bits), after the
  // optional register of their stage; g_pr[L].vld is their valid.
  // ---------------------------------------------------------------------------------------
  for (genvar L = 0; L <= LEVELS; L++) begin : g_pr
    localparam int unsigned W = BLK >> L;
    localparam int unsigned PW = 2 * W - 1;
    localparam int unsigned N = 3 ** L;
    localparam int unsigned CI = LEVELS - L;  // CUT index of this level
    logic [PW-1:0] pc[N];  // combinational
    logic [PW-1:0] p[N];  // after the optional register
    logic vin;
    logic vld;
    logic cin;  // zero pass entering the stage
    logic clr;  // zero pass after the optional register

    if (L == LEVELS) begin : g_base
      assign vin = valid_i;
      assign cin = clr_i;
      for (genvar k = 0; k < N; k++) begin : g_mul
        always_comb begin
          pc[k] = '0;
          for (int unsigned i = 0; i < BASE_W; i++) begin
            for (int unsigned j = 0; j < BASE_W; j++) begin
              pc[k][i+j] ^= g_op[LEVELS].a[k][i] & g_op[LEVELS].b[k][j];
            end
          end
        end
      end
    end else begin : g_comb
      localparam int unsigned H = W / 2;  // child operand width
      localparam int unsigned CW = 2 * H - 1;  // child product width
      assign vin = g_pr[L+1].vld;
      assign cin = g_pr[L+1].clr;
      for (genvar k = 0; k < N; k++) begin : g_node
        logic [CW-1:0] mid;
        assign mid = g_pr[L+1].p[3*k+2] ^ g_pr[L+1].p[3*k] ^ g_pr[L+1].p[3*k+1];
        always_comb begin
          pc[k] = '0;
          pc[k][CW-1:0] ^= g_pr[L+1].p[3*k];
          pc[k][H+CW-1:H] ^= mid;
          pc[k][2*H+CW-1:2*H] ^= g_pr[L+1].p[3*k+1];
        end
      end
    end

    // A stage register loads with its valid, or with the zero pass, whose input is the
    // product of the zero registers before it (so zero).
    if (CUT[CI]) begin : g_reg
      logic vld_q;
      logic clr_q;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          vld_q <= 1'b0;
          clr_q <= 1'b0;
        end else begin
          vld_q <= vin;
          clr_q <= cin && !vin;
        end
      end
      for (genvar k = 0; k < N; k++) begin : g_data
        logic [PW-1:0] p_q;
        always_ff @(posedge clk_i) begin
          if (vin || cin) begin
            p_q <= pc[k];
          end
        end
        assign p[k] = p_q;
      end
      assign vld = vld_q;
      assign clr = clr_q;
    end else begin : g_wire
      for (genvar k = 0; k < N; k++) begin : g_data
        assign p[k] = pc[k];
      end
      assign vld = vin;
      assign clr = cin;
    end
  end

  assign p_o     = g_pr[0].p[0];
  assign valid_o = g_pr[0].vld;

  // The zero pass ends here without a result (read by the assertions only).
  logic unused_clr;
  assign unused_clr = g_pr[0].clr;

  `JICE_ASSERT_KNOWN(a_valid_known, valid_o)
  // The zero pass enters with zero operands and never beside a valid pair; at the end of
  // the pipeline its product is zero.
  `JICE_ASSERT(
      a_clr_zero_in,
      clr_i |-> !valid_i && (a_i == '0) && (a_dup_i == '0) && (b_i == '0) && (b_dup_i == '0))
  `JICE_ASSERT(a_clr_zero_out, g_pr[0].clr |-> (p_o == '0))

endmodule : jice_gf128_kmul
