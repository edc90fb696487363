// jice_ghash_ref: GHASH and the pre-counter block J0 of NIST SP 800-38D.
// Function: ghash_blocks() is GHASH_H of section 6.4 over whole blocks; ghash() forms
//           A || 0^v || C || 0^u || [len(A)]64 || [len(C)]64 and hashes it (section 7.1,
//           step 5); j0() is step 2 of section 7.1: IV || 0^31 || 1 for a 96-bit IV, else
//           GHASH_H(IV || 0^(s+64) || [len(IV)]64). hpow() gives H^n; ghash_qway() computes
//           the same GHASH in the q-way modified Horner form of the architecture (groups of q
//           blocks multiplied by H^q..H, a tail of n blocks by H^n..H), so that the identity
//           the hardware relies on is checked against the serial form.
class jice_ghash_ref;

  static function logic [127:0] ghash_blocks(logic [127:0] h, logic [127:0] blocks[$]);
    logic [127:0] y;
    y = '0;
    foreach (blocks[k]) y = jice_gf128_ref::mul(y ^ blocks[k], h);
    return y;
  endfunction

  // Length block [len(A)]64 || [len(C)]64, lengths in bits.
  static function logic [127:0] len_blk(int unsigned a_bytes, int unsigned c_bytes);
    return {64'(a_bytes) * 64'd8, 64'(c_bytes) * 64'd8};
  endfunction

  // The GHASH input blocks of (A, C) with padding and the length block.
  static function void ghash_input(bytes_t aad, bytes_t c, ref logic [127:0] blks[$]);
    blks = {};
    jice_bytes::to_blks(aad, blks);
    jice_bytes::to_blks(c, blks);
    blks.push_back(len_blk(aad.size(), c.size()));
  endfunction

  static function logic [127:0] ghash(logic [127:0] h, bytes_t aad, bytes_t c);
    logic [127:0] blks[$];
    ghash_input(aad, c, blks);
    return ghash_blocks(h, blks);
  endfunction

  static function logic [127:0] j0(logic [127:0] h, bytes_t iv);
    logic [127:0] blks[$];
    if (iv.size() == 12) return jice_bytes::to_blk(iv, 0) | 128'h1;
    jice_bytes::to_blks(iv, blks);
    blks.push_back(len_blk(0, iv.size()));
    return ghash_blocks(h, blks);
  endfunction

  static function logic [127:0] hpow(logic [127:0] h, int unsigned n);
    return jice_gf128_ref::pow(h, n);
  endfunction

  // GHASH in the q-way modified Horner form: Y = 0; each full group of q blocks X1..Xq
  // gives Y = (Y ^ X1) H^q ^ X2 H^(q-1) ^ ... ^ Xq H; a last group of n < q blocks (or the
  // group closed by the final block) uses H^n..H. Equal to ghash_blocks() for every q >= 1.
  static function logic [127:0] ghash_qway(logic [127:0] h, logic [127:0] blocks[$],
                                           int unsigned q);
    logic [127:0] y;
    logic [127:0] hp[$];
    logic [127:0] acc;
    int unsigned n;
    hp.push_back({1'b1, 127'h0});  // H^0
    for (int unsigned k = 1; k <= q; k++) hp.push_back(jice_gf128_ref::mul(hp[k-1], h));
    y = '0;
    for (int unsigned base = 0; base < blocks.size(); base += q) begin
      n = blocks.size() - base;
      if (n > q) n = q;
      acc = '0;
      for (int unsigned k = 0; k < n; k++) begin
        acc ^= jice_gf128_ref::mul((k == 0) ? (y ^ blocks[base]) : blocks[base+k], hp[n-k]);
      end
      y = acc;
    end
    return y;
  endfunction

endclass : jice_ghash_ref
