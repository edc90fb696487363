// jice_gf128_red: reduction of a carry-less product modulo x^128 + x^7 + x^2 + x + 1.
// Function: r = p mod (x^128 + x^7 + x^2 + x + 1) for a product p of degree <= 254. Both in
//           polynomial order: bit i is the coefficient of x^i. The 127 high coefficients are
//           folded by x^128 = x^7 + x^2 + x + 1; the fold reaches x^133, whose six high
//           coefficients are folded once more. Every output bit is the XOR of at most about
//           ten input bits (four XOR2 levels).
// Latency:  combinational.
// Handshakes: none.
`include "jice_assert.svh"

module jice_gf128_red (
    // Unreduced product, polynomial order
    input  logic [254:0] p_i,
    // Reduced product, polynomial order
    output logic [127:0] r_o
);

  localparam int unsigned BLK = 128;
  localparam int unsigned HI_W = 127;  // coefficients x^128 .. x^254
  localparam int unsigned FOLD_W = HI_W + 7;  // first fold reaches x^(128+133)
  localparam int unsigned OVER_W = FOLD_W - BLK;  // coefficients x^128 .. x^133 after it

  logic [HI_W-1:0] hi;
  logic [FOLD_W-1:0] fold1;
  logic [OVER_W-1:0] over;
  logic [BLK-1:0] fold2;

  assign hi = p_i[254:BLK];

  // hi * (x^7 + x^2 + x + 1)
  always_comb begin
    fold1 = '0;
    fold1[HI_W-1:0] ^= hi;
    fold1[HI_W:1] ^= hi;
    fold1[HI_W+1:2] ^= hi;
    fold1[HI_W+6:7] ^= hi;
  end

  assign over = fold1[FOLD_W-1:BLK];

  // over * (x^7 + x^2 + x + 1), degree <= 12
  always_comb begin
    fold2 = '0;
    fold2[OVER_W-1:0] ^= over;
    fold2[OVER_W:1] ^= over;
    fold2[OVER_W+1:2] ^= over;
    fold2[OVER_W+6:7] ^= over;
  end

  assign r_o = p_i[BLK-1:0] ^ fold1[BLK-1:0] ^ fold2;

  `JICE_STATIC_ASSERT(g_width_chk, OVER_W == 6, "jice_gf128_red: fold width mismatch")

endmodule : jice_gf128_red
