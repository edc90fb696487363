// AES-XTS test of tb_model: jice_xts_ref and the XTS jobs of jice_job_ref against IEEE Std
// 1619-2018, "IEEE Standard for Cryptographic Protection of Data on Block-Oriented Storage
// Devices" (annex B vectors typed in, dv/tests/fixtures/xts_ieee1619.txt, +xts_ieee=<path>), the
// Python cryptography package (dv/tests/cases/xts_vectors.txt, +xts_vectors=<path>: every
// data unit of a job encrypted alone with its tweak value) and the specification ("Memory and
// record formats", "XTS descriptor (ALG 2)" and "Key-load port"). Directed values (alpha,
// tweak increments) are worked out beside each case. A missing file, an unparsed line, or a
// file without the kinds of vectors it must hold fails.

// One vector of either file (du: DU_SIZE code; DU_WHOLE for the annex lines).
typedef struct {
  string        name;
  key_size_e    ks;
  logic [255:0] key1;
  logic [255:0] key2;
  logic [127:0] tweak;  // the value (array byte 0 in bits [7:0])
  logic [1:0]   du;
  bytes_t       pt;
  bytes_t       ct;
} xts_vec_t;

xts_vec_t xts_file_vecs[$];

localparam logic [63:0] XTS_SRC = 64'h9_0003;  // odd source and destination addresses
localparam logic [63:0] XTS_DST = 64'hA_0005;
localparam logic [63:0] XTS_SRC_LIST = 64'h8000;
localparam logic [63:0] XTS_DST_LIST = 64'h8100;

// The value of a 16-byte little-endian array given as hex (byte 0 first).
function automatic logic [127:0] xts_val(string s);
  bytes_t b;
  logic [127:0] v;
  b = hx(s);
  v = '0;
  foreach (b[k]) if (k < 16) v[8*k+:8] = b[k];
  return v;
endfunction

// An XTS context with Key1 k1, Key2 k2, every use allowed.
function automatic jice_ctx_info_t xts_ctx(logic [255:0] k1, logic [255:0] k2, key_size_e ks);
  jice_ctx_info_t c;
  c             = job_ctx(jice_bytes::key_bytes(k1, 4 * jice_aes_ref::nk(ks)), ks);
  c.key2        = k2;
  c.state.usage = USE_XTS;
  return c;
endfunction

function automatic void test_xts_alpha();
  // Multiplication by alpha on the 16-byte array (byte 0 first in the hex): a shift left of
  // the little-endian value; a carry out of byte 15 bit 7 XORs 87 into byte 0.
  check(jice_xts_ref::mul_alpha(hblk("01000000000000000000000000000000")) == hblk(
        "02000000000000000000000000000000"), "alpha: 1 -> 2");
  check(jice_xts_ref::mul_alpha(hblk("80000000000000000000000000000000")) == hblk(
        "00010000000000000000000000000000"), "alpha: byte 0 bit 7 into byte 1");
  check(jice_xts_ref::mul_alpha(hblk("00000000000000000000000000000080")) == hblk(
        "87000000000000000000000000000000"), "alpha: x^128 reduced to 87");
  check(jice_xts_ref::mul_alpha(hblk("01000000000000000000000000000080")) == hblk(
        "85000000000000000000000000000000"), "alpha: 2 XOR 87 = 85");
  // 2^128 - 1: every byte ff; shifted, byte 0 = fe XOR 87 = 79, the others ff.
  check(jice_xts_ref::mul_alpha(hblk("ffffffffffffffffffffffffffffffff")) == hblk(
        "79ffffffffffffffffffffffffffffff"), "alpha: all ones");
  check(jice_xts_ref::mul_alpha(hblk("00000000000000000000000000000040")) == hblk(
        "00000000000000000000000000000080"), "alpha: bit 126 to bit 127, no carry");
  // The tweak value as the AES input: array byte 0 (the value's low byte) is block byte 0.
  check(jice_xts_ref::value_to_blk(128'h0f0e0d0c_0b0a0908_07060504_03020100) == hblk(
        "000102030405060708090a0b0c0d0e0f"), "tweak value: array byte 0 first");
  check(jice_xts_ref::blk_to_value(hblk("9a785634120000000000000000000000")) == 128'h12_3456_789a,
        "tweak value of the annex's 9a78563412");
  // Consecutive units: the value plus one, carries across bytes and words, 2^128-1 wraps.
  check(jice_xts_ref::unit_tweak(xts_val("ff000000000000000000000000000000"), 1) == xts_val(
        "00010000000000000000000000000000"), "tweak + 1: carry into byte 1");
  check(jice_xts_ref::unit_tweak(xts_val("ffffffff000000000000000000000000"), 1) == xts_val(
        "00000000010000000000000000000000"), "tweak + 1: carry into word 1");
  check(jice_xts_ref::unit_tweak(xts_val("ffffffffffffffffffffffff00000000"), 1) == xts_val(
        "00000000000000000000000001000000"), "tweak + 1: carry into word 3");
  check(jice_xts_ref::unit_tweak(xts_val("ffffffffffffffffffffffffffffffff"), 1) == '0,
        "tweak + 1: 2^128 - 1 wraps to 0");
  check(jice_xts_ref::unit_tweak(xts_val("feffffffffffffffffffffffffffffff"), 3) == xts_val(
        "01000000000000000000000000000000"), "tweak + 3 across the wrap");
  // Units and the length rule.
  check(jice_xts_ref::num_units(512, 2'(DU_512)) == 1 && jice_xts_ref::num_units(
        513 + 15, 2'(DU_512)) == 2 && jice_xts_ref::num_units(9216, 2'(DU_4K)
        ) == 3 && jice_xts_ref::num_units(9216, 2'(DU_WHOLE)) == 1, "number of data units");
  check(jice_xts_ref::length_reason(16, 2'(DU_WHOLE)) == "" && jice_xts_ref::length_reason(
        15, 2'(DU_WHOLE)) != "" && jice_xts_ref::length_reason(100, 2'(DU_512)
        ) == "" && jice_xts_ref::length_reason(512 + 15, 2'(DU_512)
        ) != "" && jice_xts_ref::length_reason(512 + 16, 2'(DU_512)
        ) == "" && jice_xts_ref::length_reason(4096 + 1, 2'(DU_4K)
        ) != "" && jice_xts_ref::length_reason(4096 + 16, 2'(DU_4K)
        ) == "" && jice_xts_ref::length_reason(4096 + 17, 2'(DU_512)
        ) == "" && jice_xts_ref::length_reason(64, 2'd3) != "", "length rule of the data units");
endfunction

// Parses one line of either file into v; annex: no du_size field. 1 when it parses.
function automatic bit xts_parse(string f[$], bit annex, output xts_vec_t v);
  bytes_t k1;
  bytes_t k2;
  bytes_t tw;
  int unsigned nf;
  bit ok;
  nf = annex ? 7 : 8;
  v.name  = "";
  v.ks    = KS_128;
  v.key1  = '0;
  v.key2  = '0;
  v.tweak = '0;
  v.du    = 2'(DU_WHOLE);
  v.pt    = {};
  v.ct    = {};
  if (f.size() != nf) return 1'b0;
  v.name = f[0];
  case (f[1])
    "128":   v.ks = KS_128;
    "256":   v.ks = KS_256;
    default: return 1'b0;
  endcase
  ok = jice_bytes::from_hex(f[2], k1) && jice_bytes::from_hex(f[3], k2) && jice_bytes::from_hex(
      f[4], tw) && jice_bytes::from_hex(f[nf-2], v.pt) && jice_bytes::from_hex(f[nf-1], v.ct);
  if (!ok) return 1'b0;
  if (k1.size() != 4 * jice_aes_ref::nk(v.ks) || k2.size() != k1.size()) return 1'b0;
  if (tw.size() != 16 || v.pt.size() != v.ct.size() || v.pt.size() < 16) return 1'b0;
  if (!annex) begin
    case (f[5])
      "whole": v.du = 2'(DU_WHOLE);
      "512":   v.du = 2'(DU_512);
      "4096":  v.du = 2'(DU_4K);
      default: return 1'b0;
    endcase
  end
  v.key1 = jice_bytes::to_key(k1);
  v.key2 = jice_bytes::to_key(k2);
  foreach (tw[k]) v.tweak[8*k+:8] = tw[k];
  return 1'b1;
endfunction

// Reads a vector file into vs; 0 when it cannot be opened (the caller's check fails).
function automatic bit xts_read(string path, bit annex, ref xts_vec_t vs[$]);
  int fd;
  string line;
  string f[$];
  int unsigned n_line;
  xts_vec_t v;
  vs = {};
  fd = $fopen(path, "r");
  check(fd != 0, {"XTS vector file opens: ", path});
  if (fd == 0) return 1'b0;
  n_line = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    if ($fgets(line, fd) == 0) break;
    n_line++;
    if (n_line > MAX_LINES) begin
      check(1'b0, $sformatf("%s: more than %0d lines", path, MAX_LINES));
      break;
    end
    split_fields(line, f);
    if (f.size() == 0 || f[0][0] == "#") continue;
    check(xts_parse(f, annex, v), $sformatf("%s line %0d parses", path, n_line));
    if (xts_parse(f, annex, v)) vs.push_back(v);
  end
  $fclose(fd);
  return 1'b1;
endfunction

// One vector: encryption of pt gives ct and decryption of ct gives pt, through the job's
// units; for a one-unit vector also through encrypt_unit and decrypt_unit.
function automatic void xts_check_vec(xts_vec_t v, string where);
  bytes_t got;
  bit ok;
  ok = jice_xts_ref::crypt(DIR_ENC, v.key1, v.key2, v.ks, v.tweak, v.du, v.pt, got);
  check(ok && jice_bytes::equal(got, v.ct), {where, " ", v.name, ": encryption"});
  ok = jice_xts_ref::crypt(DIR_DEC, v.key1, v.key2, v.ks, v.tweak, v.du, v.ct, got);
  check(ok && jice_bytes::equal(got, v.pt), {where, " ", v.name, ": decryption"});
  if (v.du == 2'(DU_WHOLE)) begin
    ok = jice_xts_ref::encrypt_unit(v.key1, v.key2, v.ks, v.tweak, v.pt, got);
    check(ok && jice_bytes::equal(got, v.ct), {where, " ", v.name, ": encrypt_unit"});
    ok = jice_xts_ref::decrypt_unit(v.key1, v.key2, v.ks, v.tweak, v.ct, got);
    check(ok && jice_bytes::equal(got, v.pt), {where, " ", v.name, ": decrypt_unit"});
  end
endfunction

function automatic void test_xts_ieee_file(string path);
  xts_vec_t vs[$];
  bit has_cts;
  bit has_256;
  bit has_eq;
  if (!xts_read(path, 1'b1, vs)) return;
  has_cts = 1'b0;
  has_256 = 1'b0;
  has_eq  = 1'b0;
  foreach (vs[k]) begin
    xts_check_vec(vs[k], "IEEE Std 1619-2018 annex B");
    if ((vs[k].pt.size() % 16) != 0) has_cts = 1'b1;
    if (vs[k].ks == KS_256) has_256 = 1'b1;
    // Key1 = Key2 (vector 1): the model computes it; the key-load port refuses the pair.
    if (jice_xts_ref::keys_equal(vs[k].key1, vs[k].key2, vs[k].ks)) begin
      has_eq = 1'b1;
      check(jice_xts_ref::install_status(vs[k].ks, vs[k].key1, vs[k].key2) == KRSP_BAD_KEY2, {
            vs[k].name, ": install of Key1 = Key2 refused with BAD_KEY2"});
    end else begin
      check(jice_xts_ref::install_status(vs[k].ks, vs[k].key1, vs[k].key2) == KRSP_DONE, {
            vs[k].name, ": install accepted"});
    end
  end
  $display("tb_model: %0d XTS vectors from %s", vs.size(), path);
  check(vs.size() >= 5 && has_cts && has_256 && has_eq,
        "annex B file holds vectors of both key sizes, with stealing and with Key1 = Key2");
endfunction

function automatic void test_xts_vector_file(string path);
  xts_vec_t vs[$];
  bit seen_res[16];
  int unsigned n_multi;
  int unsigned n_du[3];
  int unsigned n_ks[2];
  int unsigned n_cts_multi;
  if (!xts_read(path, 1'b0, vs)) return;
  n_multi     = 0;
  n_cts_multi = 0;
  n_du        = '{0, 0, 0};
  n_ks        = '{0, 0};
  foreach (seen_res[r]) seen_res[r] = 1'b0;
  foreach (vs[k]) begin
    xts_check_vec(vs[k], "cryptography vector");
    seen_res[vs[k].pt.size()%16] = 1'b1;
    n_du[vs[k].du]++;
    n_ks[(vs[k].ks==KS_256)?1 : 0]++;
    if (jice_xts_ref::num_units(vs[k].pt.size(), vs[k].du) > 1) begin
      n_multi++;
      if ((vs[k].pt.size() % 16) != 0) n_cts_multi++;
    end
    check(install_ok(vs[k]), {vs[k].name, ": key pair accepted by the key-load port rule"});
  end
  xts_file_vecs = vs;
  $display("tb_model: %0d XTS vectors from %s (%0d of several units)", vs.size(), path, n_multi);
  foreach (seen_res[r])
  check(seen_res[r], $sformatf("XTS vector file: a length of residue %0d", r));
  check(n_du[DU_WHOLE] > 0 && n_du[DU_512] > 0 && n_du[DU_4K] > 0,
        "XTS vector file: every data-unit size");
  check(n_ks[0] > 0 && n_ks[1] > 0, "XTS vector file: both key sizes");
  check(n_multi > 0 && n_cts_multi > 0, "XTS vector file: several units, stealing in the last");
endfunction

function automatic bit install_ok(xts_vec_t v);
  return jice_xts_ref::install_status(v.ks, v.key1, v.key2) == KRSP_DONE;
endfunction

// The key-load port rule of XTS installs.
function automatic void test_xts_install();
  logic [255:0] k;
  k = 256'h00112233_44556677_8899aabb_ccddeeff_01234567_89abcdef_fedcba98_76543210;
  check(jice_xts_ref::install_status(KS_192, k, ~k) == KRSP_BAD_USAGE, "XTS-AES-192 refused");
  check(jice_xts_ref::install_status(KS_192, k, k) == KRSP_BAD_USAGE,
        "XTS-AES-192 refused before the key comparison");
  check(jice_xts_ref::install_status(KS_256, k, k) == KRSP_BAD_KEY2, "256: Key1 = Key2 refused");
  check(jice_xts_ref::install_status(KS_128, k, {k[255:128], ~k[127:0]}) == KRSP_BAD_KEY2,
        "128: keys equal over the key size (bits below it ignored) refused");
  check(jice_xts_ref::install_status(KS_256, k, {k[255:1], ~k[0]}) == KRSP_DONE,
        "256: keys differing in the last bit accepted");
  check(jice_xts_ref::install_status(KS_128, k, {~k[255], k[254:0]}) == KRSP_DONE,
        "128: keys differing in the first bit accepted");
endfunction

// An XTS descriptor over vector v: source and destination as one buffer each, or as SG
// lists of two segments each (source at XTS_SRC, destination at XTS_DST).
function automatic desc_t xts_desc(jice_mem_model m, xts_vec_t v, dir_e dir, bit sg,
                                   ref longint unsigned dst_at[$]);
  desc_t d;
  longint unsigned at[$];
  bytes_t none;
  bytes_t src;
  int unsigned n;
  int unsigned s1;
  src = (dir == DIR_ENC) ? v.pt : v.ct;
  n   = src.size();
  s1  = n / 3 + 1;
  d   = '0;
  if (sg) begin
    put_sg(m, XTS_SRC_LIST, '{XTS_SRC, XTS_SRC + 64'h4_0001}, '{s1, n - s1}, src, at);
    put_sg(m, XTS_DST_LIST, '{XTS_DST, XTS_DST + 64'h4_0007}, '{n - s1 + 5, s1 - 5}, none, dst_at);
    d.ctrl.src_sg   = 1'b1;
    d.ctrl.dst_sg   = 1'b1;
    d.sgcnt.src_cnt = 10'd2;
    d.sgcnt.dst_cnt = 10'd2;
    d.src_ptr       = XTS_SRC_LIST;
    d.dst_ptr       = XTS_DST_LIST;
  end else begin
    m.write_bytes(XTS_SRC, src);
    dst_at = {};
    for (int unsigned o = 0; o < n; o++) dst_at.push_back(XTS_DST + 64'(o));
    d.src_ptr = XTS_SRC;
    d.dst_ptr = XTS_DST;
  end
  d.ctrl.dir       = dir;
  d.ctrl.alg       = 3'(ALG_XTS);
  d.ctrl.iv_inline = 1'b1;
  d.ctrl.iv_len    = 7'd16;
  d.ctrl.du_size   = v.du;
  d.ctrl.ctx       = 8'd9;
  d.cookie         = 64'hc0de_0000_0000_0002;
  d.pld_len        = 32'(n);
  d.iv_field       = v.tweak;
  return d;
endfunction

// The first vector of the file with several units and a stealing last unit, else the first.
function automatic xts_vec_t xts_pick();
  foreach (xts_file_vecs[k]) begin
    if (jice_xts_ref::num_units(
            xts_file_vecs[k].pt.size(), xts_file_vecs[k].du
        ) > 1 && (xts_file_vecs[k].pt.size() % 16) != 0 && xts_file_vecs[k].pt.size() < 2000) begin
      return xts_file_vecs[k];
    end
  end
  return xts_file_vecs[0];
endfunction

// XTS jobs of jice_job_ref: checks at dispatch with their reasons, the context's usage and
// policy, OK jobs in both directions with and without SG lists (the output the vector's),
// errors of every phase with an access, phases without one not applied, an SG mismatch, and
// the flush.
function automatic void test_xts_jobs();
  jice_eng_cfg_t cfg;
  jice_eng_cfg_t off;
  jice_ctx_info_t cx;
  jice_ctx_info_t c2;
  jice_mem_model m;
  jice_mem_model m2;
  jice_job_ref j;
  xts_vec_t v;
  desc_t d;
  desc_t b;
  cpl_t cp;
  longint unsigned at[$];
  string why;
  string msgs[$];
  phase_e ph[$];
  bit found;
  int unsigned n;
  check(xts_file_vecs.size() > 0, "XTS job test: vectors from the file");
  if (xts_file_vecs.size() == 0) return;
  v   = xts_pick();
  n   = v.pt.size();
  cfg = eng_cfg(256, 8, 3'b111, 40, 1'b0, 1'b1, 1'b0);
  off = eng_cfg(256, 8, 3'b111, 40, 1'b0, 1'b0, 1'b0);
  cx  = xts_ctx(v.key1, v.key2, v.ks);
  j   = new();
  // OK, both directions, with and without SG lists.
  for (int sg = 0; sg < 2; sg++) begin
    for (int dr = 0; dr < 2; dr++) begin
      m = new(8'h5a);
      d = xts_desc(m, v, dir_e'(dr), sg[0], at);
      j.predict(d, 3, cx, cfg, m);
      check(j.status == ST_OK && j.phase == PH_NONE && j.bw_min == n && j.bw_max == n, $sformatf(
            "XTS job sg %0d dir %0d: OK, BYTES %0d (%s)", sg, dr, n, j.reason));
      check(dst_is(j, at, (dr == 0) ? v.ct : v.pt, EXP_EXACT), $sformatf(
            "XTS job sg %0d dir %0d: destination is the vector's output", sg, dr));
      m2   = apply_dst(j, m);
      msgs = {};
      check(j.check_dst(m2, msgs) == 0, "XTS job: check_dst passes the right output");
      m2.write_byte(at[n-1], m2.read_byte(at[n-1]) ^ 8'h01);
      check(j.check_dst(m2, msgs) == 1, "XTS job: check_dst finds a wrong last byte");
      cp = j.cpl(1'b1);
      check(j.check_cpl(cp, 1'b1, why) && cp.bytes_written == n && cp.status == ST_OK,
            "XTS job: completion record");
      cp.status = ST_AUTH_FAIL;
      check(!j.check_cpl(cp, 1'b1, why), "XTS job: check_cpl finds a wrong status");
    end
  end
  m = new(8'h5a);
  d = xts_desc(m, v, DIR_ENC, 1'b1, at);
  // ALG 2 without XTS_EN, and each check at dispatch.
  j.predict(d, 3, cx, off, m);
  check(
      j.status == ST_DESC_MALFORMED && j.phase == PH_DISPATCH && j.reason == "ALG not built" &&
            dst_is(
      j, at, olds(m, at), EXP_EXACT), "XTS without XTS_EN: DESC_MALFORMED");
  b = d;
  b.ctrl.iv_inline = 1'b0;
  xts_bad(b, cfg, m, cx, "XTS: IV_INLINE clear");
  b = d;
  b.ctrl.aad_sg = 1'b1;
  xts_bad(b, cfg, m, cx, "XTS: AAD_SG set");
  b = d;
  b.ctrl.tag_len = 5'd16;
  xts_bad(b, cfg, m, cx, "XTS: TAG_LEN not zero");
  b = d;
  b.aad_len = 32'd1;
  xts_bad(b, cfg, m, cx, "XTS: AADLEN not zero");
  b = d;
  b.sgcnt.aad_cnt = 10'd1;
  xts_bad(b, cfg, m, cx, "XTS: SGCNT[9:0] not zero");
  b = d;
  b.aad_ptr = 64'h10;
  xts_bad(b, cfg, m, cx, "XTS: AADPTR not zero");
  b = d;
  b.ctrl.iv_len = 7'd12;
  xts_bad(b, cfg, m, cx, "XTS: IV_LEN not 16");
  b = d;
  b.ctrl.du_size = 2'd3;
  xts_bad(b, cfg, m, cx, "XTS: DU_SIZE reserved");
  b = d;
  b.pld_len = 32'd15;
  xts_bad(b, cfg, m, cx, "XTS: PLDLEN below 16");
  b = d;
  b.ctrl.du_size = 2'(DU_512);
  b.pld_len = 32'(512 + 15);
  xts_bad(b, cfg, m, cx, "XTS: last data unit below 16 bytes");
  b = d;
  b.ctrl.du_size = 2'(DU_4K);
  b.pld_len = 32'(8192 + 1);
  xts_bad(b, cfg, m, cx, "XTS: last data unit below 16 bytes");
  b = d;
  b.ctrl.rsvd23 = 1'b1;
  xts_bad(b, cfg, m, cx, "CTRL reserved bit set");
  b = d;
  b.pld_len[31:24] = 8'h01;
  xts_bad(b, cfg, m, cx, "PLDLEN reserved bit set");
  b = d;
  b.ctrl.ctx = 8'd20;
  xts_bad(b, eng_cfg(16, 2, 3'b101, 32, 1'b0, 1'b1, 1'b0), m, cx, "CTX out of range");
  b = d;
  b.sgcnt.src_cnt = 10'd0;
  xts_bad(b, cfg, m, cx, "source SG count 0");
  b = d;
  b.dst_ptr = 64'h1 << 40;
  xts_bad(b, cfg, m, cx, "DSTPTR above AXI_ADDR_W");
  // Near misses that pass the checks: 16 bytes; a short single 512-byte unit; the last unit
  // of exactly 16 bytes; an address just below 2^40.
  b = d;
  b.pld_len = 32'd16;
  check(jice_job_ref::malformed_reason(b, cfg) == "", "XTS: PLDLEN 16 passes");
  b.ctrl.du_size = 2'(DU_512);
  b.pld_len = 32'd100;
  check(jice_job_ref::malformed_reason(b, cfg) == "", "XTS: one short 512-byte unit passes");
  b.pld_len = 32'(512 + 16);
  check(jice_job_ref::malformed_reason(b, cfg) == "", "XTS: a last unit of 16 bytes passes");
  b.ctrl.du_size = 2'(DU_4K);
  b.pld_len = 32'h00ff_ffff;
  check(jice_job_ref::malformed_reason(b, cfg) == "", "XTS: PLDLEN 2^24 - 1 in 4 KiB units");
  b.dst_ptr = (64'h1 << 40) - 64'h1;
  check(jice_job_ref::malformed_reason(b, cfg) == "", "XTS: DSTPTR just below 2^40 passes");
  // Context and policy.
  c2       = cx;
  c2.valid = 1'b0;
  j.predict(d, 3, c2, cfg, m);
  check(j.status == ST_CTX_INVALID && j.phase == PH_DISPATCH, "XTS: context not valid");
  c2             = cx;
  c2.state.usage = USE_GCM;
  xts_denied(d, 3, c2, cfg, m, "context usage not XTS");
  c2.state.usage = USE_KEK;
  xts_denied(d, 3, c2, cfg, m, "context usage not XTS");
  c2 = cx;
  c2.state.policy.allow_la = 1'b0;
  xts_denied(d, 3, c2, cfg, m, "look-aside path not allowed");
  c2 = cx;
  c2.state.policy.allow_queue[3] = 1'b0;
  xts_denied(d, 3, c2, cfg, m, "queue not allowed");
  c2 = cx;
  c2.state.policy.allow_enc = 1'b0;
  xts_denied(d, 3, c2, cfg, m, "encryption not allowed");
  c2 = cx;
  c2.state.policy.allow_dec = 1'b0;
  j.predict(d, 3, c2, cfg, m);
  check(j.status == ST_OK, "XTS encryption needs no ALLOW_DEC");
  b = d;
  b.ctrl.dir = DIR_DEC;
  xts_denied(b, 3, c2, cfg, m, "decryption not allowed");
  xts_denied(d, 3, cx, eng_cfg(256, 8, (v.ks == KS_256) ? 3'b001 : 3'b100, 40, 1'b0, 1'b1, 1'b0), m,
             "key size not in the configuration");
  // A GCM job on an XTS context.
  b              = d;
  b.ctrl.alg     = 3'(ALG_GCM);
  b.ctrl.du_size = 2'd0;
  b.ctrl.tag_len = 5'd16;
  j.predict(b, 3, cx, cfg, m);
  check(j.status == ST_POLICY_DENIED && j.reason == "context usage not GCM",
        "GCM job on an XTS context: POLICY_DENIED");
  // Access phases and errors.
  j.predict(d, 3, cx, cfg, m);
  j.access_phases(ph);
  check(ph.size() == 5 && has_ph(ph, PH_DESC) && has_ph(ph, PH_CPL_WR) && has_ph(ph, PH_SG
        ) && has_ph(ph, PH_PLD) && has_ph(ph, PH_DATA_WR),
        "XTS access phases: DESC, CPL_WR, SG, PLD, DATA_WR");
  for (int r = 0; r < 2; r++) begin
    j.predict(d, 3, cx, cfg, m, '{PH_PLD, (r == 0) ? AXI_SLVERR : AXI_DECERR});
    check(
        j.err_applied && j.status == ((r == 0) ? ST_RD_SLVERR : ST_RD_DECERR) &&
              j.phase == PH_PLD && j.bw_min == 0 && j.bw_max == n - 1 &&
              dst_is(
        j, at, v.ct, EXP_EITHER), "XTS payload read error");
    j.predict(d, 3, cx, cfg, m, '{PH_DATA_WR, (r == 0) ? AXI_SLVERR : AXI_DECERR});
    check(
        j.err_applied && j.status == ((r == 0) ? ST_WR_SLVERR : ST_WR_DECERR) &&
              j.phase == PH_DATA_WR && j.bw_min == 0 && j.bw_max == n - 1 &&
              dst_is(
        j, at, v.ct, EXP_EITHER), "XTS data write error");
    j.predict(d, 3, cx, cfg, m, '{PH_SG, (r == 0) ? AXI_SLVERR : AXI_DECERR});
    check(j.err_applied && j.phase == PH_SG && j.bw_min == 0, "XTS SG list read error");
  end
  j.predict(d, 3, cx, cfg, m, '{PH_TAG_WR, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK && dst_is(j, at, v.ct, EXP_EXACT),
        "XTS: a tag write error is not applied (no tag)");
  b = d;
  b.ctrl.dir = DIR_DEC;
  m2 = new(8'h5a);
  b = xts_desc(m2, v, DIR_DEC, 1'b1, at);
  j.predict(b, 3, cx, cfg, m2, '{PH_ETAG, AXI_DECERR});
  check(!j.err_applied && j.status == ST_OK && dst_is(j, at, v.pt, EXP_EXACT),
        "XTS: an expected-tag read error is not applied (no tag)");
  j.predict(b, 3, cx, cfg, m2, '{PH_IV, AXI_DECERR});
  check(!j.err_applied && j.status == ST_OK, "XTS: an IV read error is not applied (tweak inline)");
  // An SG mismatch of the source: only whole gathered blocks, not the stealing pair, may
  // have output.
  m = new(8'h5a);
  d = xts_desc(m, v, DIR_ENC, 1'b1, at);
  m.write_sg(XTS_SRC_LIST + 64'h10,
             '{rsvd: '0, len: 32'(n - n / 3 - 1 - 20), addr: XTS_SRC + 64'h4_0001});
  j.predict(d, 3, cx, cfg, m);
  check(j.status == ST_SG_MISMATCH && j.phase == PH_SG, "XTS source list short: SG_MISMATCH");
  found = 1'b1;
  for (int unsigned o = 0; o < n; o++) begin
    if (o < 16 * ((n - 20) / 16)) begin
      if (!(j.dst.exists(
              at[o]
          ) && j.dst[at[o]].kind == EXP_EITHER && j.dst[at[o]].value == v.ct[o]))
        found = 1'b0;
    end else if (!(j.dst.exists(
            at[o]
        ) && j.dst[at[o]].kind == EXP_EXACT && j.dst[at[o]].value == m.read_byte(
            at[o]
        ))) begin
      found = 1'b0;
    end
  end
  check(found, "XTS SG mismatch: whole gathered blocks may be written, the rest kept");
  // Flush.
  m = new(8'h5a);
  d = xts_desc(m, v, DIR_ENC, 1'b0, at);
  j.predict(d, 3, cx, cfg, m);
  j.allow_abort();
  cp               = j.cpl(1'b0);
  cp.status        = ST_ABORTED;
  cp.err_phase     = PH_NONE;
  cp.bytes_written = n / 2;
  found            = 1'b1;
  foreach (at[o]) begin
    // A byte whose output equals its old value stays exact (either way it reads the same).
    if (!(j.dst.exists(
            at[o]
        ) && j.dst[at[o]].value == v.ct[o] &&
            (j.dst[at[o]].kind == EXP_EITHER || v.ct[o] == j.dst[at[o]].old)))
      found = 1'b0;
  end
  check(j.check_cpl(cp, 1'b0, why) && found,
        "XTS job in a flush: ABORTED with any part of the output");
endfunction

function automatic bit has_ph(phase_e ph[$], phase_e p);
  foreach (ph[k]) if (ph[k] == p) return 1'b1;
  return 1'b0;
endfunction

function automatic void xts_bad(desc_t d, jice_eng_cfg_t cfg, jice_mem_model m, jice_ctx_info_t cx,
                                string reason);
  jice_job_ref j;
  j = new();
  j.predict(d, 3, cx, cfg, m);
  check(
      j.status == ST_DESC_MALFORMED && j.phase == PH_DISPATCH && j.reason == reason &&
            j.bw_max == 0,
      {"XTS descriptor check: ", reason, " (model: ", j.reason, ")"});
endfunction

function automatic void xts_denied(desc_t d, int unsigned q, jice_ctx_info_t cx, jice_eng_cfg_t cfg,
                                   jice_mem_model m, string reason);
  jice_job_ref j;
  j = new();
  j.predict(d, q, cx, cfg, m);
  check(
      j.status == ST_POLICY_DENIED && j.phase == PH_DISPATCH && j.reason == reason && j.bw_max == 0,
      {"XTS policy: ", reason, " (model: ", j.reason, ")"});
endfunction

// A key import of an XTS key pair (KW under an AES-256 KEK) installs Key1 and Key2: an XTS
// job on the imported target gives the vector's output; a pair with Key1 = Key2 is refused.
function automatic void test_xts_import();
  jice_eng_cfg_t cfg;
  jice_ctx_info_t kek;
  jice_ctx_info_t tgt;
  jice_mem_model m;
  jice_job_ref j;
  xts_vec_t v;
  imp_attr_t a;
  bytes_t p;
  bytes_t k2b;
  bytes_t blob;
  desc_t d;
  longint unsigned at[$];
  if (xts_file_vecs.size() == 0) return;
  v   = xts_pick();
  cfg = eng_cfg(256, 8, 3'b111, 40, 1'b0, 1'b1, 1'b1);
  kek = imp_kek(hx("000102030405060708090a0b0c0d0e0f101112131415161718191a1b1c1d1e1f"), KS_256);
  a   = jice_import_ref::attr(9, v.ks, USE_XTS, kek.state.policy);
  p   = jice_bytes::key_bytes(v.key1, 4 * jice_aes_ref::nk(v.ks));
  k2b = jice_bytes::key_bytes(v.key2, 4 * jice_aes_ref::nk(v.ks));
  foreach (k2b[k]) p.push_back(k2b[k]);
  check(jice_keywrap_ref::kw_ae(kek.key, KS_256, p, blob), "XTS import: KW of the key pair");
  m = new(8'h00);
  d = imp_put(m, ALG_KW_IMPORT, a, blob);
  j = new();
  j.predict(d, 0, kek, cfg, m);
  check(j.status == ST_OK && j.imp_install && j.imp_key2 == v.key2, "XTS import: OK, Key2");
  tgt = j.target_after(job_ctx(hx("00112233445566778899aabbccddeeff"), KS_128));
  check(tgt.key == v.key1 && tgt.key2 == v.key2 && tgt.state.usage == USE_XTS,
        "XTS import: the target holds Key1 and Key2");
  m = new(8'h5a);
  d = xts_desc(m, v, DIR_DEC, 1'b0, at);
  j.predict(d, 3, tgt, cfg, m);
  check(j.status == ST_OK && dst_is(j, at, v.pt, EXP_EXACT),
        "XTS job on the imported target decrypts the vector");
  // A GCM import afterwards clears Key2.
  a = jice_import_ref::attr(9, KS_128, USE_GCM, kek.state.policy);
  p = hx("00112233445566778899aabbccddeeff");
  check(jice_keywrap_ref::kw_ae(kek.key, KS_256, p, blob), "GCM import: KW of the key");
  m = new(8'h00);
  d = imp_put(m, ALG_KW_IMPORT, a, blob);
  j.predict(d, 0, kek, cfg, m);
  tgt = j.target_after(tgt);
  check(j.status == ST_OK && tgt.key2 == '0 && tgt.state.usage == USE_GCM,
        "GCM import over an XTS context leaves no Key2");
endfunction

function automatic void test_xts(string ieee_path, string vec_path);
  test_xts_alpha();
  test_xts_install();
  test_xts_ieee_file(ieee_path);
  test_xts_vector_file(vec_path);
  test_xts_jobs();
  test_xts_import();
endfunction
