// jice_gf128_ref: multiplication in GF(2^128) of NIST SP 800-38D.
// Function: mul(x, y) is Algorithm 1 of NIST SP 800-38D, section 6.3, in the bit order of the
//           recommendation: bit 0 of a block (the coefficient of x^0) is the leftmost bit,
//           bits [127] of the vector; the field polynomial is x^128 + x^7 + x^2 + x + 1,
//           R = 11100001 || 0^120.
class jice_gf128_ref;

  localparam logic [127:0] R = {8'he1, 120'h0};

  static function logic [127:0] mul(logic [127:0] x, logic [127:0] y);
    logic [127:0] z;
    logic [127:0] v;
    z = '0;
    v = y;
    for (int i = 0; i < 128; i++) begin
      // x_i is bit i from the left; v_127 is the rightmost bit of v.
      if (x[127-i]) z ^= v;
      if (v[0]) v = (v >> 1) ^ R;
      else v = v >> 1;
    end
    return z;
  endfunction

  // x^n for n >= 1 (n = 0 gives the multiplicative identity, bit 0 set).
  static function logic [127:0] pow(logic [127:0] x, int unsigned n);
    logic [127:0] r;
    r = {1'b1, 127'h0};
    for (int unsigned k = 0; k < n; k++) r = mul(r, x);
    return r;
  endfunction

endclass : jice_gf128_ref
