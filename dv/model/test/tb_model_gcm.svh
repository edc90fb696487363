// GCM test of tb_model: the test cases of "The Galois/Counter Mode of Operation (GCM)",
// McGrew and Viega, appendix B, test cases 1 to 18, typed in from that appendix. Each row:
// key size, K, IV, A, P, C, T, H, GHASH(H, A, C); "-" is the empty string. Encryption must
// give C and T, decryption P and a tag match, and a flipped tag bit must fail.
typedef struct {
  key_size_e ks;
  string     k;
  string     iv;
  string     a;
  string     p;
  string     c;
  string     t;
  string     h;
  string     s;
} gcm_case_t;

localparam int unsigned TAG_LENS[7] = '{4, 8, 12, 13, 14, 15, 16};
localparam string K3 = "feffe9928665731c6d6a8f9467308308";
localparam string IV3 = "cafebabefacedbaddecaf888";
localparam string IV5 = "cafebabefacedbad";
localparam string IV6 = {
  "9313225df88406e555909c5aff5269aa6a7a9538534f7da1e4c303d2a318a728",
  "c3c0c95156809539fcf0e2429a6b525416aedbf5a0de6a57a637b39b"
};
localparam string A4 = "feedfacedeadbeeffeedfacedeadbeefabaddad2";
localparam string P3 = {
  "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72",
  "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b391aafd255"
};
localparam string P4 = {
  "d9313225f88406e5a55909c5aff5269a86a7a9531534f7da2e4c303d8a318a72",
  "1c3c0c95956809532fcf0e2449a6b525b16aedf5aa0de657ba637b39"
};
localparam string Z12 = "000000000000000000000000";
localparam string Z16 = "00000000000000000000000000000000";
localparam string Z24 = "000000000000000000000000000000000000000000000000";
localparam string Z32 = {Z16, Z16};
localparam string H1 = "66e94bd4ef8a2c3b884cfa59ca342b2e";
localparam string H3 = "b83b533708bf535d0aa6e52980d53b78";
localparam string H7 = "aae06992acbf52a3e8f4a96ec9300bd7";
localparam string H9 = "466923ec9ae682214f2c082badb39249";
localparam string H13 = "dc95c078a2408989ad48a21492842087";
localparam string H15 = "acbef20579b4b8ebce889bac8732dad7";

function automatic void gcm_cases(ref gcm_case_t tc[$]);
  tc = {};
  // Test cases 1 to 6: AES-128.
  tc.push_back('{KS_128, Z16, Z12, "-", "-", "-", "58e2fccefa7e3061367f1d57a4e7455a", H1, Z16});
  tc.push_back('{KS_128, Z16, Z12, "-", Z16, "0388dace60b6a392f328c2b971b2fe78",
               "ab6e47d42cec13bdf53a67b21257bddf", H1, "f38cbb1ad69223dcc3457ae5b6b0f885"});
  tc.push_back('{KS_128, K3, IV3, "-", P3,
               {
                 "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e",
                 "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091473f5985"
               },
               "4d5c2af327cd64a62cf35abd2ba6fab4", H3, "7f1b32b81b820d02614f8895ac1d4eac"});
  tc.push_back('{KS_128, K3, IV3, A4, P4,
               {
                 "42831ec2217774244b7221b784d0d49ce3aa212f2c02a4e035c17e2329aca12e",
                 "21d514b25466931c7d8f6a5aac84aa051ba30b396a0aac973d58e091"
               },
               "5bc94fbc3221a5db94fae95ae7121a47", H3, "698e57f70e6ecc7fd9463b7260a9ae5f"});
  tc.push_back('{KS_128, K3, IV5, A4, P4,
               {
                 "61353b4c2806934a777ff51fa22a4755699b2a714fcdc6f83766e5f97b6c7423",
                 "73806900e49f24b22b097544d4896b424989b5e1ebac0f07c23f4598"
               },
               "3612d2e79e3b0785561be14aaca2fccb", H3, "df586bb4c249b92cb6922877e444d37b"});
  tc.push_back('{KS_128, K3, IV6, A4, P4,
               {
                 "8ce24998625615b603a033aca13fb894be9112a5c3a211a8ba262a3cca7e2ca7",
                 "01e4a9a4fba43c90ccdcb281d48c7c6fd62875d2aca417034c34aee5"
               },
               "619cc5aefffe0bfa462af43c1699d050", H3, "1c5afe9760d3932f3c9a878aac3dc3de"});
  // Test cases 7 to 12: AES-192.
  tc.push_back('{KS_192, Z24, Z12, "-", "-", "-", "cd33b28ac773f74ba00ed1f312572435", H7, Z16});
  tc.push_back('{KS_192, Z24, Z12, "-", Z16, "98e7247c07f0fe411c267e4384b0f600",
               "2ff58d80033927ab8ef4d4587514f0fb", H7, "e2c63f0ac44ad0e02efa05ab6743d4ce"});
  tc.push_back('{KS_192, {K3, "feffe9928665731c"}, IV3, "-", P3,
               {
                 "3980ca0b3c00e841eb06fac4872a2757859e1ceaa6efd984628593b40ca1e19c",
                 "7d773d00c144c525ac619d18c84a3f4718e2448b2fe324d9ccda2710acade256"
               },
               "9924a7c8587336bfb118024db8674a14", H9, "51110d40f6c8fff0eb1ae33445a889f0"});
  tc.push_back('{KS_192, {K3, "feffe9928665731c"}, IV3, A4, P4,
               {
                 "3980ca0b3c00e841eb06fac4872a2757859e1ceaa6efd984628593b40ca1e19c",
                 "7d773d00c144c525ac619d18c84a3f4718e2448b2fe324d9ccda2710"
               },
               "2519498e80f1478f37ba55bd6d27618c", H9, "ed2ce3062e4a8ec06db8b4c490e8a268"});
  tc.push_back('{KS_192, {K3, "feffe9928665731c"}, IV5, A4, P4,
               {
                 "0f10f599ae14a154ed24b36e25324db8c566632ef2bbb34f8347280fc4507057",
                 "fddc29df9a471f75c66541d4d4dad1c9e93a19a58e8b473fa0f062f7"
               },
               "65dcc57fcf623a24094fcca40d3533f8", H9, "1e6a133806607858ee80eaf237064089"});
  tc.push_back('{KS_192, {K3, "feffe9928665731c"}, IV6, A4, P4,
               {
                 "d27e88681ce3243c4830165a8fdcf9ff1de9a1d8e6b447ef6ef7b79828666e45",
                 "81e79012af34ddd9e2f037589b292db3e67c036745fa22e7e9b7373b"
               },
               "dcf566ff291c25bbb8568fc3d376a6d9", H9, "82567fb0b4cc371801eadec005968e94"});
  // Test cases 13 to 18: AES-256.
  tc.push_back('{KS_256, Z32, Z12, "-", "-", "-", "530f8afbc74536b9a963b4f1c4cb738b", H13, Z16});
  tc.push_back('{KS_256, Z32, Z12, "-", Z16, "cea7403d4d606b6e074ec5d3baf39d18",
               "d0d1c8a799996bf0265b98b5d48ab919", H13, "83de425c5edc5d498f382c441041ca92"});
  tc.push_back('{KS_256, {K3, K3}, IV3, "-", P3,
               {
                 "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa",
                 "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662898015ad"
               },
               "b094dac5d93471bdec1a502270e3cc6c", H15, "4db870d37cb75fcb46097c36230d1612"});
  tc.push_back('{KS_256, {K3, K3}, IV3, A4, P4,
               {
                 "522dc1f099567d07f47f37a32a84427d643a8cdcbfe5c0c97598a2bd2555d1aa",
                 "8cb08e48590dbb3da7b08b1056828838c5f61e6393ba7a0abcc9f662"
               },
               "76fc6ece0f4e1768cddf8853bb2d551b", H15, "8bd0c4d8aacd391e67cca447e8c38f65"});
  tc.push_back('{KS_256, {K3, K3}, IV5, A4, P4,
               {
                 "c3762df1ca787d32ae47c13bf19844cbaf1ae14d0b976afac52ff7d79bba9de0",
                 "feb582d33934a4f0954cc2363bc73f7862ac430e64abe499f47c9b1f"
               },
               "3a337dbf46a792c45e454913fe2ea8f2", H15, "75a34288b8c68f811c52b2e9a2f97f63"});
  tc.push_back('{KS_256, {K3, K3}, IV6, A4, P4,
               {
                 "5a8def2f0c9e53f1f75d7853659e2a20eeb2b22aafde6419a058ab4f6f746bf4",
                 "0fc0c3b780f244452da3ebf1c5d82cdea2418997200ef82e44ae7e3f"
               },
               "a44a8266ee1c8eb0c8b5d4cf5ae9f19a", H15, "d5ffcf6fc5ac4d69722187421a7f170b"});
endfunction

function automatic void test_gcm_spec();
  gcm_case_t tc[$];
  logic [255:0] key;
  logic [127:0] h;
  bytes_t ct;
  bytes_t tag;
  bytes_t pt;
  bytes_t bad_tag;
  bit ok;
  string name;
  gcm_cases(tc);
  check(tc.size() == 18, "GCM specification: 18 test cases typed in");
  foreach (tc[i]) begin
    name = $sformatf("GCM specification, appendix B, test case %0d", i + 1);
    key  = jice_bytes::to_key(hx(tc[i].k));
    h    = jice_gcm_ref::hash_key(key, tc[i].ks);
    check(h == hblk(tc[i].h), {name, ": H"});
    check(jice_ghash_ref::ghash(h, hx(tc[i].a), hx(tc[i].c)) == hblk(tc[i].s), {
          name, ": GHASH(H, A, C)"});
    jice_gcm_ref::encrypt(key, tc[i].ks, hx(tc[i].iv), hx(tc[i].a), hx(tc[i].p), 16, ct, tag);
    check(jice_bytes::equal(ct, hx(tc[i].c)), {name, ": ciphertext"});
    check(jice_bytes::equal(tag, hx(tc[i].t)), {name, ": tag"});
    ok = jice_gcm_ref::decrypt(key, tc[i].ks, hx(tc[i].iv), hx(tc[i].a), hx(tc[i].c), hx(tc[i].t),
                               pt);
    check(ok, {name, ": decryption tag match"});
    check(jice_bytes::equal(pt, hx(tc[i].p)), {name, ": decrypted plaintext"});
    // Truncated tags (NIST SP 800-38D, section 5.2.1.2): the leading bytes of the full tag.
    foreach (TAG_LENS[j]) begin
      jice_gcm_ref::encrypt(key, tc[i].ks, hx(tc[i].iv), hx(tc[i].a), hx(tc[i].p), TAG_LENS[j], ct,
                            tag);
      check(jice_bytes::equal(tag, jice_bytes::head(hx(tc[i].t), TAG_LENS[j])), $sformatf(
            "%s: %0d-byte tag", name, TAG_LENS[j]));
      ok = jice_gcm_ref::decrypt(key, tc[i].ks, hx(tc[i].iv), hx(tc[i].a), hx(tc[i].c), tag, pt);
      check(ok, $sformatf("%s: %0d-byte tag matches", name, TAG_LENS[j]));
    end
    bad_tag = hx(tc[i].t);
    bad_tag[15] ^= 8'h01;
    ok = jice_gcm_ref::decrypt(key, tc[i].ks, hx(tc[i].iv), hx(tc[i].a), hx(tc[i].c), bad_tag, pt);
    check(!ok, {name, ": flipped tag bit fails"});
    check(jice_bytes::equal(pt, hx(tc[i].p)), {name, ": plaintext given on a tag failure"});
  end
endfunction

// The q-way modified Horner form against the serial GHASH, on block counts 0..13 with
// random blocks (fixed seed), and H^n against repeated multiplication.
function automatic void test_ghash_qway();
  logic [127:0] h;
  logic [127:0] blks[$];
  logic [127:0] ref_sum;
  int unsigned seed;
  seed = 32'd20240611;
  h = {$urandom(seed), $urandom, $urandom, $urandom};
  for (int unsigned n = 0; n < 14; n++) begin
    blks = {};
    for (int unsigned k = 0; k < n; k++) blks.push_back({$urandom, $urandom, $urandom, $urandom});
    ref_sum = jice_ghash_ref::ghash_blocks(h, blks);
    for (int unsigned q = 1; q <= 4; q++) begin
      check(jice_ghash_ref::ghash_qway(h, blks, q) == ref_sum, $sformatf(
            "q-way GHASH, q = %0d, %0d blocks", q, n));
    end
  end
  check(jice_ghash_ref::hpow(h, 1) == h, "H^1 = H");
  check(jice_ghash_ref::hpow(h, 3) == jice_gf128_ref::mul(jice_gf128_ref::mul(h, h), h),
        "H^3 = H.H.H");
  check(jice_gf128_ref::mul(h, {1'b1, 127'h0}) == h, "H times the unit element");
  check(jice_gf128_ref::mul({$urandom, $urandom, $urandom, $urandom}, '0) == '0,
        "product with zero");
endfunction
