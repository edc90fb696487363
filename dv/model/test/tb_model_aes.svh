// AES test of tb_model: FIPS-197, appendix C, example vectors C.1 (AES-128), C.2 (AES-192)
// and C.3 (AES-256); plaintext 00112233445566778899aabbccddeeff, key 000102..., and the
// S-box examples of FIPS-197, section 5.1.1 (S(53) = ed) and figure 7 (S(00) = 63).
function automatic void test_aes_fips197();
  logic [127:0] pt;
  logic [255:0] key;
  pt  = 128'h00112233445566778899aabbccddeeff;
  key = 256'h000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f;
  check(jice_aes_ref::sbox(8'h53) == 8'hed, "FIPS-197 5.1.1: S-box(53) = ed");
  check(jice_aes_ref::sbox(8'h00) == 8'h63, "FIPS-197 figure 7: S-box(00) = 63");
  check(jice_aes_ref::encrypt({key[255:128], 128'h0}, KS_128, pt
        ) == 128'h69c4e0d86a7b0430d8cdb78070b4c55a, "FIPS-197 C.1 AES-128");
  check(jice_aes_ref::encrypt({key[255:64], 64'h0}, KS_192, pt
        ) == 128'hdda97ca4864cdfe06eaf70a0ec0d7191, "FIPS-197 C.2 AES-192");
  check(jice_aes_ref::encrypt(key, KS_256, pt) == 128'h8ea2b7ca516745bfeafc49904b496089,
        "FIPS-197 C.3 AES-256");
  // Bits below the key size are ignored.
  check(jice_aes_ref::encrypt({key[255:128], {128{1'b1}}}, KS_128, pt
        ) == 128'h69c4e0d86a7b0430d8cdb78070b4c55a, "AES-128 ignores key bits [127:0]");
endfunction
