// jice_bytes: byte-string helpers of the reference model.
// Function: conversion between byte strings (bytes_t, index 0 first) and 128-bit blocks in
//           the bit order of NIST SP 800-38D (byte 0 in bits [127:120]), hexadecimal text
//           conversion, and comparison. Static functions only; no state.
class jice_bytes;

  // Block of bytes b[off..off+15]; bytes past the end of b are zero.
  static function logic [127:0] to_blk(bytes_t b, int unsigned off);
    logic [127:0] blk;
    blk = '0;
    for (int unsigned k = 0; k < 16; k++) begin
      if (off + k < b.size()) blk[127-8*k-:8] = b[off+k];
    end
    return blk;
  endfunction

  // The first n bytes (n <= 16) of a block, appended to b.
  static function void put_blk(ref bytes_t b, input logic [127:0] blk, int unsigned n);
    for (int unsigned k = 0; k < n && k < 16; k++) b.push_back(blk[127-8*k-:8]);
  endfunction

  // The whole byte string as blocks, the last one zero padded; an empty string gives none.
  static function void to_blks(bytes_t b, ref logic [127:0] blks[$]);
    for (int unsigned off = 0; off < b.size(); off += 16) blks.push_back(to_blk(b, off));
  endfunction

  // Bytes of a key field: key byte 0 in bits [255:248]; nbytes = 16, 24 or 32.
  static function bytes_t key_bytes(logic [255:0] key, int unsigned nbytes);
    bytes_t b;
    for (int unsigned k = 0; k < nbytes; k++) b.push_back(key[255-8*k-:8]);
    return b;
  endfunction

  // Key field from key bytes (byte 0 in bits [255:248]); unused low bits zero.
  static function logic [255:0] to_key(bytes_t b);
    logic [255:0] key;
    key = '0;
    for (int unsigned k = 0; k < b.size() && k < 32; k++) key[255-8*k-:8] = b[k];
    return key;
  endfunction

  static function int hex_digit(byte unsigned c);
    if (c >= "0" && c <= "9") return int'(c) - int'("0");
    if (c >= "a" && c <= "f") return int'(c) - int'("a") + 10;
    if (c >= "A" && c <= "F") return int'(c) - int'("A") + 10;
    return -1;
  endfunction

  // Parses a string of hexadecimal digit pairs; "-" is the empty string. Returns 0 on a
  // character that is not a hex digit or an odd number of digits.
  static function bit from_hex(string s, output bytes_t b);
    int hi;
    int lo;
    b = {};
    if (s == "-") return 1'b1;
    if ((s.len() % 2) != 0) return 1'b0;
    for (int k = 0; k < s.len(); k += 2) begin
      hi = hex_digit(s[k]);
      lo = hex_digit(s[k+1]);
      if (hi < 0 || lo < 0) return 1'b0;
      b.push_back(byte'(hi * 16 + lo));
    end
    return 1'b1;
  endfunction

  // Hexadecimal text of a byte string; "-" for the empty string.
  static function string to_hex(bytes_t b);
    string s;
    if (b.size() == 0) return "-";
    s = "";
    foreach (b[k]) s = {s, $sformatf("%02x", b[k])};
    return s;
  endfunction

  static function bit equal(bytes_t a, bytes_t b);
    if (a.size() != b.size()) return 1'b0;
    foreach (a[k]) if (a[k] != b[k]) return 1'b0;
    return 1'b1;
  endfunction

  // First n bytes of b (all of b when shorter).
  static function bytes_t head(bytes_t b, int unsigned n);
    bytes_t r;
    for (int unsigned k = 0; k < n && k < b.size(); k++) r.push_back(b[k]);
    return r;
  endfunction

endclass : jice_bytes
