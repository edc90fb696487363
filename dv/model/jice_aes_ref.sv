// jice_aes_ref: AES forward cipher of FIPS-197 (AES-128, AES-192, AES-256).
// Function: encrypt() ciphers one 128-bit block; the key field holds key byte 0 in bits
//           [255:248] (AES-128 in [255:128], AES-192 in [255:64]); the block holds byte 0 in
//           bits [127:120]. The S-box is computed from its definition in FIPS-197, section
//           5.1.1 (multiplicative inverse in GF(2^8), then the affine transformation); key
//           expansion follows section 5.2, the cipher section 5.1. GCM needs only the forward
//           cipher, so there is no inverse cipher.
class jice_aes_ref;

  static byte unsigned sbox_tbl[256];
  static bit sbox_ready = 1'b0;

  // Multiplication in GF(2^8) modulo x^8 + x^4 + x^3 + x + 1 (FIPS-197, section 4.2).
  static function byte unsigned gmul(byte unsigned a, byte unsigned b);
    byte unsigned p;
    byte unsigned aa;
    p  = 8'h00;
    aa = a;
    for (int k = 0; k < 8; k++) begin
      if (b[k]) p ^= aa;
      aa = xtime(aa);
    end
    return p;
  endfunction

  static function byte unsigned xtime(byte unsigned a);
    return {a[6:0], 1'b0} ^ (a[7] ? 8'h1b : 8'h00);
  endfunction

  static function void build_sbox();
    byte unsigned inv;
    byte unsigned s;
    byte unsigned c;
    c = 8'h63;  // affine constant
    for (int x = 0; x < 256; x++) begin
      inv = 8'h00;
      for (int y = 1; y < 256; y++) begin
        if (gmul(byte'(x), byte'(y)) == 8'h01) inv = byte'(y);
      end
      for (int i = 0; i < 8; i++) begin
        s[i] = inv[i] ^ inv[(i+4)%8] ^ inv[(i+5)%8] ^ inv[(i+6)%8] ^ inv[(i+7)%8] ^ c[i];
      end
      sbox_tbl[x] = s;
    end
    sbox_ready = 1'b1;
  endfunction

  static function byte unsigned sbox(byte unsigned x);
    if (!sbox_ready) build_sbox();
    return sbox_tbl[x];
  endfunction

  static function logic [31:0] sub_word(logic [31:0] w);
    return {sbox(w[31:24]), sbox(w[23:16]), sbox(w[15:8]), sbox(w[7:0])};
  endfunction

  // Key words per key size (Nk of FIPS-197).
  static function int unsigned nk(key_size_e ks);
    case (ks)
      KS_128:  return 4;
      KS_192:  return 6;
      default: return 8;
    endcase
  endfunction

  // Key expansion, FIPS-197 section 5.2: 4*(Nr+1) words, word i = round key Nr column i%4.
  static function void expand_key(logic [255:0] key, key_size_e ks, ref logic [31:0] w[$]);
    int unsigned n_k;
    int unsigned n_r;
    logic [31:0] t;
    byte unsigned rcon;
    n_k  = nk(ks);
    n_r  = aes_rounds(ks);
    w    = {};
    rcon = 8'h01;
    for (int unsigned i = 0; i < n_k; i++) w.push_back(key[255-32*i-:32]);
    for (int unsigned i = n_k; i < 4 * (n_r + 1); i++) begin
      t = w[i-1];
      if (i % n_k == 0) begin
        t    = sub_word({t[23:0], t[31:24]}) ^ {rcon, 24'h0};
        rcon = xtime(rcon);
      end else if (n_k > 6 && i % n_k == 4) begin
        t = sub_word(t);
      end
      w.push_back(w[i-n_k] ^ t);
    end
  endfunction

  // One block through the cipher, FIPS-197 section 5.1. State byte r + 4c is row r of
  // column c; column c of the block is bits [127-32c -: 32].
  static function logic [127:0] encrypt(logic [255:0] key, key_size_e ks, logic [127:0] blk);
    logic [31:0] w[$];
    expand_key(key, ks, w);
    return cipher(w, blk);
  endfunction

  // The cipher with an expanded key w (4*(Nr+1) words), so that a caller ciphering many
  // blocks under one key expands it once.
  static function logic [127:0] cipher(ref logic [31:0] w[$], input logic [127:0] blk);
    byte unsigned s[16];
    byte unsigned t[16];
    int unsigned n_r;
    n_r = w.size() / 4 - 1;
    for (int k = 0; k < 16; k++) s[k] = blk[127-8*k-:8];
    add_round_key(s, w, 0);
    for (int unsigned rnd = 1; rnd <= n_r; rnd++) begin
      // SubBytes and ShiftRows: row r rotates left by r columns.
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) t[r+4*c] = sbox(s[r+4*((c+r)%4)]);
      end
      if (rnd != n_r) begin
        // MixColumns, FIPS-197 section 5.1.3.
        for (int c = 0; c < 4; c++) begin
          s[4*c]   = xtime(t[4*c]) ^ xtime(t[4*c+1]) ^ t[4*c+1] ^ t[4*c+2] ^ t[4*c+3];
          s[4*c+1] = t[4*c] ^ xtime(t[4*c+1]) ^ xtime(t[4*c+2]) ^ t[4*c+2] ^ t[4*c+3];
          s[4*c+2] = t[4*c] ^ t[4*c+1] ^ xtime(t[4*c+2]) ^ xtime(t[4*c+3]) ^ t[4*c+3];
          s[4*c+3] = xtime(t[4*c]) ^ t[4*c] ^ t[4*c+1] ^ t[4*c+2] ^ xtime(t[4*c+3]);
        end
      end else begin
        s = t;
      end
      add_round_key(s, w, rnd);
    end
    for (int k = 0; k < 16; k++) blk[127-8*k-:8] = s[k];
    return blk;
  endfunction

  static function void add_round_key(ref byte unsigned s[16], ref logic [31:0] w[$],
                                     input int unsigned rnd);
    logic [31:0] rk;
    for (int c = 0; c < 4; c++) begin
      rk = w[4*rnd+c];
      for (int r = 0; r < 4; r++) s[r+4*c] ^= rk[31-8*r-:8];
    end
  endfunction

endclass : jice_aes_ref
