// jice_gcm_ref: GCM authenticated encryption and decryption of NIST SP 800-38D.
// Function: encrypt() is GCM-AE_K (section 7.1): H = CIPH_K(0^128), J0 from the IV,
//           C = GCTR_K(inc32(J0), P), S = GHASH_H(A, C), T = MSB_t(GCTR_K(J0, S)).
//           decrypt() is GCM-AD_K (section 7.2) and always returns the plaintext, because the
//           engine writes it before the tag is known; its return value tells whether the
//           tag matched. Tag lengths are in bytes; the length of the tag argument of
//           decrypt() is the tag length. A tag length of 0 or over 16 never matches and
//           encrypt() gives an empty tag. GMAC is the case of an empty plaintext.
//           IV lengths of any number of bytes >= 1 are accepted; the engine's limit of 64
//           bytes is the job model's check.
class jice_gcm_ref;

  static function logic [127:0] inc32(logic [127:0] cb);
    return {cb[127:32], cb[31:0] + 32'd1};
  endfunction

  static function logic [127:0] hash_key(logic [255:0] key, key_size_e ks);
    return jice_aes_ref::encrypt(key, ks, '0);
  endfunction

  // GCTR_K(ICB, X), section 6.5.
  static function bytes_t gctr(ref logic [31:0] w[$], input logic [127:0] icb, bytes_t x);
    bytes_t y;
    logic [127:0] cb;
    logic [127:0] ks;
    int unsigned n;
    cb = icb;
    for (int unsigned off = 0; off < x.size(); off += 16) begin
      ks = jice_aes_ref::cipher(w, cb);
      n  = x.size() - off;
      if (n > 16) n = 16;
      for (int unsigned k = 0; k < n; k++) y.push_back(x[off+k] ^ ks[127-8*k-:8]);
      cb = inc32(cb);
    end
    return y;
  endfunction

  // Full 16-byte tag GCTR_K(J0, GHASH_H(A, C)).
  static function logic [127:0] full_tag(ref logic [31:0] w[$], input logic [127:0] h, bytes_t iv,
                                         bytes_t aad, bytes_t c);
    logic [127:0] j;
    j = jice_ghash_ref::j0(h, iv);
    return jice_aes_ref::cipher(w, j) ^ jice_ghash_ref::ghash(h, aad, c);
  endfunction

  static function void encrypt(logic [255:0] key, key_size_e ks, bytes_t iv, bytes_t aad,
                               bytes_t pt, int unsigned tag_len, output bytes_t ct,
                               output bytes_t tag);
    logic [ 31:0] w [$];
    logic [127:0] h;
    logic [127:0] t;
    jice_aes_ref::expand_key(key, ks, w);
    h   = jice_aes_ref::cipher(w, '0);
    ct  = gctr(w, inc32(jice_ghash_ref::j0(h, iv)), pt);
    t   = full_tag(w, h, iv, aad, ct);
    tag = {};
    if (tag_len <= 16) jice_bytes::put_blk(tag, t, tag_len);
  endfunction

  static function bit decrypt(logic [255:0] key, key_size_e ks, bytes_t iv, bytes_t aad, bytes_t ct,
                              bytes_t tag, output bytes_t pt);
    logic [31:0] w[$];
    logic [127:0] h;
    logic [127:0] t;
    bytes_t exp_tag;
    jice_aes_ref::expand_key(key, ks, w);
    h  = jice_aes_ref::cipher(w, '0);
    pt = gctr(w, inc32(jice_ghash_ref::j0(h, iv)), ct);
    if (tag.size() == 0 || tag.size() > 16) return 1'b0;
    t = full_tag(w, h, iv, aad, ct);
    jice_bytes::put_blk(exp_tag, t, tag.size());
    return jice_bytes::equal(exp_tag, tag);
  endfunction

endclass : jice_gcm_ref
