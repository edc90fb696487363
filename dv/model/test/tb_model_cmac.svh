// AES-CMAC test of tb_model: jice_cmac_ref (NIST SP 800-38B) and the CMAC job semantics of
// jice_job_ref ("Memory and record formats", "CMAC descriptor (ALG 1)"; "Reference model",
// "CMAC and XTS semantics").
// 1. dv/tests/fixtures/cmac_sp800_38b.txt (+cmac_sp800_38b=<path>): the examples of SP 800-38B,
//    appendix D, typed in: subkeys K1 and K2, the 16-byte MAC, every truncation 4..16 as
//    its prefix, verify of the MAC and of the MAC with each bit position class flipped.
// 2. dv/tests/cases/cmac_vectors.txt (+cmac_vectors=<path>, the Python cryptography package,
//    dv/tests/gen_cmac.py): a pass line's MAC is the model's MAC of its length and verifies;
//    a fail line does not verify. A file that cannot be opened, a line that does not parse,
//    or a file lacking pass and fail lines, a key size, a MAC length 4..16 or a residue of
//    the message length modulo 16 fails the test.
// 3. Job semantics, directed: expected MACs from the SP 800-38B examples; statuses, phases
//    and reasons from the formats page's check list, worked out beside each case.

// The doubling of section 6.1 on values worked out by hand: a shift without the constant,
// a shift with it, and the all-ones string.
function automatic void test_cmac_dbl();
  check(jice_cmac_ref::dbl(128'h1) == 128'h2, "CMAC dbl(1) = 2");
  check(jice_cmac_ref::dbl({1'b1, 127'h0}) == 128'h87, "CMAC dbl(10^127) = R_128");
  check(jice_cmac_ref::dbl({1'b0, {127{1'b1}}}) == {{127{1'b1}}, 1'b0}, "CMAC dbl(01^127)");
  check(jice_cmac_ref::dbl({128{1'b1}}) == ({{127{1'b1}}, 1'b0} ^ 128'h87), "CMAC dbl(1^128)");
endfunction

function automatic key_size_e cmac_ks(string bits, output bit ok);
  ok = 1'b1;
  case (bits)
    "128": return KS_128;
    "192": return KS_192;
    "256": return KS_256;
    default: begin
      ok = 1'b0;
      return KS_128;
    end
  endcase
endfunction

// Opens a vector file and returns its data lines split into fields.
function automatic bit cmac_lines(string path, string what, ref string lines[$][$],
                                  ref int unsigned line_no[$]);
  int fd;
  string line;
  string f[$];
  int code;
  int unsigned n;
  lines   = {};
  line_no = {};
  fd      = $fopen(path, "r");
  check(fd != 0, {what, " opens: ", path});
  if (fd == 0) return 1'b0;
  n = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    code = $fgets(line, fd);
    if (code == 0) break;
    n++;
    if (n > MAX_LINES) begin
      check(1'b0, $sformatf("%s: more than %0d lines", what, MAX_LINES));
      break;
    end
    split_fields(line, f);
    if (f.size() == 0 || f[0][0] == "#") continue;
    lines.push_back(f);
    line_no.push_back(n);
  end
  $fclose(fd);
  return 1'b1;
endfunction

function automatic void test_cmac_sp800_38b(string path);
  string lines[$][$];
  int unsigned ln[$];
  key_size_e ks;
  bit ok;
  bytes_t key_b;
  bytes_t k1_b;
  bytes_t k2_b;
  bytes_t msg;
  bytes_t mac;
  bytes_t t;
  logic [127:0] k1;
  logic [127:0] k2;
  string where;
  int unsigned n_ex;
  bit sizes[int unsigned];
  if (!cmac_lines(path, "SP 800-38B example file", lines, ln)) return;
  n_ex = 0;
  foreach (lines[i]) begin
    where = $sformatf("SP 800-38B file line %0d (%s)", ln[i], lines[i][0]);
    ok = (lines[i].size() == 7);
    if (ok) ks = cmac_ks(lines[i][1], ok);
    ok = ok && jice_bytes::from_hex(lines[i][2], key_b) &&
        jice_bytes::from_hex(lines[i][3], k1_b) && jice_bytes::from_hex(lines[i][4], k2_b) &&
        jice_bytes::from_hex(lines[i][5], msg) && jice_bytes::from_hex(lines[i][6], mac);
    ok = ok && key_b.size() == 4 * jice_aes_ref::nk(ks) && k1_b.size() == 16 && k2_b.size() == 16 &&
        mac.size() == 16;
    check(ok, {where, ": parses"});
    if (!ok) continue;
    n_ex++;
    sizes[int'(ks)] = 1'b1;
    jice_cmac_ref::subkeys(jice_bytes::to_key(key_b), ks, k1, k2);
    check(k1 == jice_bytes::to_blk(k1_b, 0), {where, ": K1"});
    check(k2 == jice_bytes::to_blk(k2_b, 0), {where, ": K2"});
    check(jice_cmac_ref::mac_full(jice_bytes::to_key(key_b), ks, msg) == jice_bytes::to_blk(mac, 0),
          {where, ": MAC"});
    for (int unsigned tl = 4; tl <= 16; tl++) begin
      t = jice_cmac_ref::mac(jice_bytes::to_key(key_b), ks, msg, tl);
      check(jice_bytes::equal(t, jice_bytes::head(mac, tl)), $sformatf(
            "%s: MAC of %0d bytes", where, tl));
      check(jice_cmac_ref::verify(jice_bytes::to_key(key_b), ks, msg, t), $sformatf(
            "%s: verify of %0d bytes", where, tl));
      // Flip the first, a middle and the last bit of the truncated MAC.
      foreach (t[k]) begin
        if (k != 0 && k != tl / 2 && k != tl - 1) continue;
        t[k] ^= (k == 0) ? 8'h80 : (k == tl - 1) ? 8'h01 : 8'h10;
        check(!jice_cmac_ref::verify(jice_bytes::to_key(key_b), ks, msg, t), $sformatf(
              "%s: verify refuses MAC of %0d bytes with byte %0d changed", where, tl, k));
        t[k] ^= (k == 0) ? 8'h80 : (k == tl - 1) ? 8'h01 : 8'h10;
      end
    end
    // A message one byte longer or shorter changes the MAC.
    t = msg;
    t.push_back(8'h00);
    check(!jice_cmac_ref::verify(jice_bytes::to_key(key_b), ks, t, mac), {
          where, ": a longer message"});
  end
  $display("tb_model: %0d SP 800-38B examples from %s", n_ex, path);
  check(n_ex == 12 && sizes.num() == 3, "SP 800-38B file: 12 examples of the three key sizes");
endfunction

function automatic void test_cmac_file(string path);
  string lines[$][$];
  int unsigned ln[$];
  key_size_e ks;
  bit ok;
  bytes_t key_b;
  bytes_t msg;
  bytes_t mac;
  string where;
  int unsigned n_pass;
  int unsigned n_fail;
  bit sizes[int unsigned];
  bit tls[int unsigned];
  bit res[int unsigned];
  int unsigned max_len;
  if (!cmac_lines(path, "CMAC vector file", lines, ln)) return;
  n_pass  = 0;
  n_fail  = 0;
  max_len = 0;
  foreach (lines[i]) begin
    where = $sformatf("CMAC vector file line %0d (%s)", ln[i], lines[i][0]);
    ok = (lines[i].size() == 6);
    if (ok) ks = cmac_ks(lines[i][1], ok);
    ok = ok && jice_bytes::from_hex(lines[i][2], key_b) && jice_bytes::from_hex(lines[i][3], msg) &&
        jice_bytes::from_hex(lines[i][4], mac) && (lines[i][5] inside {"pass", "fail"});
    ok = ok && key_b.size() == 4 * jice_aes_ref::nk(ks) && mac.size() >= 4 && mac.size() <= 16;
    check(ok, {where, ": parses"});
    if (!ok) continue;
    if (lines[i][5] == "pass") begin
      n_pass++;
      sizes[int'(ks)] = 1'b1;
      tls[mac.size()] = 1'b1;
      res[msg.size()%16] = 1'b1;
      if (msg.size() > max_len) max_len = msg.size();
      check(jice_bytes::equal(
            jice_cmac_ref::mac(jice_bytes::to_key(key_b), ks, msg, mac.size()), mac), {
            where, ": MAC"});
      check(jice_cmac_ref::verify(jice_bytes::to_key(key_b), ks, msg, mac), {where, ": verify"});
    end else begin
      n_fail++;
      check(!jice_cmac_ref::verify(jice_bytes::to_key(key_b), ks, msg, mac), {
            where, ": verify refuses"});
    end
  end
  $display("tb_model: %0d pass and %0d fail CMAC vectors from %s", n_pass, n_fail, path);
  check(n_pass > 0 && n_fail > 0, "CMAC vector file: pass and fail lines");
  check(sizes.num() == 3, "CMAC vector file: every key size");
  check(tls.num() == 13, "CMAC vector file: every MAC length 4..16");
  check(res.num() == 16, "CMAC vector file: every residue of the length modulo 16");
  check(max_len >= 9216, "CMAC vector file: a message of 9 KiB");
endfunction

// ---------------------------------------------------------------------------------------
// Job semantics
// ---------------------------------------------------------------------------------------
localparam logic [63:0] CMAC_MSG_AT = 64'h9001;  // message at an odd address
localparam logic [63:0] CMAC_DST_AT = 64'hA00B;  // MAC destination at an odd address
localparam logic [63:0] CMAC_LIST_AT = 64'hB000;

// The SP 800-38B appendix D example message (64 bytes) and the AES-128 example key.
function automatic bytes_t cmac_ex_msg(int unsigned n);
  return jice_bytes::head(
      hx(
          {
            "6bc1bee22e409f96e93d7e117393172aae2d8a571e03ac9c9eb76fac45af8e51",
            "30c81c46a35ce411e5fbc1191a0a52eff69f2445df4f9b17ad2b417be66c3710"
          }
      ),
      n
  );
endfunction

function automatic jice_ctx_info_t cmac_ctx();
  jice_ctx_info_t c;
  c             = job_ctx(hx("2b7e151628aed2a6abf7158809cf4f3c"), KS_128);
  c.state.usage = USE_CMAC;
  return c;
endfunction

// A CMAC descriptor of the first n bytes of the example message at CMAC_MSG_AT (with the
// expected MAC exp after it on verify), written into m.
function automatic desc_t cmac_put(jice_mem_model m, dir_e dir, int unsigned n, int unsigned tl,
                                   bytes_t exp = {});
  bytes_t src;
  src = cmac_ex_msg(n);
  if (dir == DIR_DEC) foreach (exp[k]) src.push_back(exp[k]);
  m.write_bytes(CMAC_MSG_AT, src);
  return jice_cmac_ref::desc(
      3, dir, tl, CMAC_MSG_AT, n, CMAC_DST_AT, 0, 64'hc0c0_0000_0000_0001, 1'b1
  );
endfunction

// The MAC bytes at CMAC_DST_AT after the job, applied to a copy of the memory.
function automatic bit cmac_dst_is(jice_job_ref j, jice_mem_model m, bytes_t exp,
                                   jice_exp_kind_e k);
  if (j.dst.size() != exp.size()) return 1'b0;
  foreach (exp[o]) begin
    if (!j.dst.exists(CMAC_DST_AT + 64'(o))) return 1'b0;
    // EXP_OLD: the model predicts the byte before the job, exactly.
    if (k == EXP_OLD) begin
      if (j.dst[CMAC_DST_AT+64'(o)].kind != EXP_EXACT) return 1'b0;
      if (j.dst[CMAC_DST_AT+64'(o)].value != m.read_byte(CMAC_DST_AT + 64'(o))) return 1'b0;
      continue;
    end
    if (j.dst[CMAC_DST_AT+64'(o)].kind != k) return 1'b0;
    if (j.dst[CMAC_DST_AT+64'(o)].value != exp[o]) return 1'b0;
  end
  return 1'b1;
endfunction

// Every predicted destination byte keeps its value before the job (each of the descriptor's
// destination bytes listed).
function automatic bit cmac_dst_old(jice_job_ref j, jice_mem_model m);
  if (j.dst.size() != j.dst_total) return 1'b0;
  foreach (j.dst[a]) begin
    if (j.dst[a].kind != EXP_EXACT || j.dst[a].value != m.read_byte(a)) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic void test_cmac_job();
  jice_mem_model m;
  jice_mem_model m2;
  jice_job_ref j;
  jice_eng_cfg_t cfg;
  jice_eng_cfg_t bc;
  jice_ctx_info_t cx;
  jice_ctx_info_t c2;
  desc_t d;
  desc_t g;
  desc_t bad[$];
  string why[$];
  bytes_t t40;
  bytes_t t0;
  bytes_t t16;
  bytes_t e;
  cpl_t r;
  string s;
  string msgs[$];
  phase_e ph[$];
  logic [63:0] seg_addr[$];
  int unsigned seg_len[$];
  longint unsigned at[$];
  bit ok;
  cfg = eng_cfg(256, 8, 3'b111, 40, 1'b1, 1'b0, 1'b1);
  bc  = eng_cfg(16, 2, 3'b101, 32, 1'b1, 1'b0, 1'b1);
  cx  = cmac_ctx();
  j   = new();
  // SP 800-38B, D.1, examples 1 to 3 (AES-128): the MACs of 0, 16 and 40 bytes.
  t0  = hx("bb1d6929e95937287fa37d129b756746");
  t16 = hx("070a16b46b4d4144f79bdd9dd04a287c");
  t40 = hx("dfa66747de9ae63030ca32611497c827");

  // Generate, 40 bytes, every MAC length: the MAC's first TAG_LEN bytes at DSTPTR, BYTES =
  // TAG_LEN, no other byte.
  for (int unsigned tl = 4; tl <= 16; tl++) begin
    m = new(8'h5a);
    d = cmac_put(m, DIR_ENC, 40, tl);
    j.predict(d, 2, cx, cfg, m);
    check(j.status == ST_OK && j.phase == PH_NONE && j.bw_min == tl && j.bw_max == tl, $sformatf(
          "CMAC job: generate of 40 bytes, TAG_LEN %0d: %s %s", tl, j.status.name(), j.reason));
    check(cmac_dst_is(j, m, jice_bytes::head(t40, tl), EXP_EXACT), $sformatf(
          "CMAC job: MAC bytes of TAG_LEN %0d at DSTPTR", tl));
  end
  // The empty message and one block (K2 and K1).
  m = new(8'h00);
  d = cmac_put(m, DIR_ENC, 0, 16);
  j.predict(d, 2, cx, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, t0, EXP_EXACT), "CMAC job: empty message");
  d = cmac_put(m, DIR_ENC, 16, 8);
  j.predict(d, 2, cx, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, jice_bytes::head(t16, 8), EXP_EXACT),
        "CMAC job: one complete block");
  // The completion record: COOKIE, STATUS, ERR_PHASE, QUEUE, CTX, BYTES = TAG_LEN.
  r = j.cpl(1'b1);
  check(
      r.cookie == 64'hc0c0_0000_0000_0001 && r.status == ST_OK && r.err_phase == PH_NONE &&
        r.qid == 2 && r.ctx == 3 && r.bytes_written == 8 && r.phase == 1'b1,
      "CMAC job: completion record");
  ok = j.check_cpl(r, 1'b1, s);
  check(ok, {"CMAC job: check_cpl of the record: ", s});
  r.bytes_written = 0;
  check(!j.check_cpl(r, 1'b1, s), "CMAC job: check_cpl refuses BYTES 0 on generate");
  // check_dst: the memory with the MAC written passes, the memory before it does not.
  m2 = m.copy();
  m2.write_bytes(CMAC_DST_AT, jice_bytes::head(t16, 8));
  msgs = {};
  check(j.check_dst(m2, msgs) == 0, "CMAC job: check_dst with the MAC written");
  check(j.check_dst(m, msgs) == 8, "CMAC job: check_dst refuses the memory without the MAC");

  // Verify: the expected MAC after the message; OK with the right one, AUTH_FAIL with a bit
  // flipped; nothing written, BYTES 0, DSTPTR zero.
  for (int unsigned tl = 4; tl <= 16; tl += 4) begin
    m = new(8'h00);
    d = cmac_put(m, DIR_DEC, 40, tl, jice_bytes::head(t40, tl));
    j.predict(d, 2, cx, cfg, m);
    check(j.status == ST_OK && j.dst.size() == 0 && j.bw_max == 0 && j.tag_match, $sformatf(
          "CMAC job: verify pass, TAG_LEN %0d: %s %s", tl, j.status.name(), j.reason));
    e = jice_bytes::head(t40, tl);
    e[tl-1] ^= 8'h01;
    d = cmac_put(m, DIR_DEC, 40, tl, e);
    j.predict(d, 2, cx, cfg, m);
    check(j.status == ST_AUTH_FAIL && j.phase == PH_NONE && j.dst.size() == 0 && j.bw_max == 0,
          $sformatf("CMAC job: verify fail, TAG_LEN %0d", tl));
  end
  m = new(8'h00);
  d = cmac_put(m, DIR_DEC, 0, 16, t0);
  j.predict(d, 2, cx, cfg, m);
  check(j.status == ST_OK, "CMAC job: verify of the empty message");
  d = cmac_put(m, DIR_DEC, 0, 16, t16);
  j.predict(d, 2, cx, cfg, m);
  check(j.status == ST_AUTH_FAIL, "CMAC job: verify of the empty message against another MAC");

  // Source SG list on verify: 40 message bytes and 8 MAC bytes over three entries, the
  // second split between the message and the MAC, one of length zero.
  m = new(8'h00);
  e = cmac_ex_msg(40);
  foreach (t40[k]) if (k < 8) e.push_back(t40[k]);
  seg_addr = '{64'hC003, 64'hC105, 64'hC200, 64'hC307};
  seg_len  = '{30, 0, 14, 4};
  put_sg(m, CMAC_LIST_AT, seg_addr, seg_len, e, at);
  d = jice_cmac_ref::desc(3, DIR_DEC, 8, CMAC_LIST_AT | 64'h9, 40, 0, 4, 64'h1, 1'b0);
  j.predict(d, 0, cx, cfg, m);
  check(j.status == ST_OK, {"CMAC job: SG list split between message and MAC: ", j.reason});
  // A short list, a trailing non-empty entry: SG_MISMATCH, phase SG, nothing written.
  g = d;
  g.sgcnt.src_cnt = 3;
  j.predict(g, 0, cx, cfg, m);
  check(j.status == ST_SG_MISMATCH && j.phase == PH_SG && j.dst.size() == 0,
        "CMAC job: short source list");
  m.write_sg(CMAC_LIST_AT + 64, '{rsvd: '0, len: 1, addr: 64'hC400});
  g.sgcnt.src_cnt = 5;
  j.predict(g, 0, cx, cfg, m);
  check(j.status == ST_SG_MISMATCH && j.phase == PH_SG, "CMAC job: trailing non-empty entry");
  // Generate over an SG list of two entries: the MAC at DSTPTR.
  seg_addr = '{64'hD001, 64'hD100};
  seg_len  = '{30, 10};
  put_sg(m, CMAC_LIST_AT + 64'h100, seg_addr, seg_len, cmac_ex_msg(40), at);
  d = jice_cmac_ref::desc(3, DIR_ENC, 16, CMAC_LIST_AT + 64'h100, 40, CMAC_DST_AT, 2, 64'h2, 1'b0);
  j.predict(d, 0, cx, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, t40, EXP_EXACT), "CMAC job: generate over a list");
  // Errors of the SG phase: read error, phase SG, nothing written.
  j.predict(d, 0, cx, cfg, m, '{PH_SG, AXI_DECERR});
  check(j.status == ST_RD_DECERR && j.phase == PH_SG && j.err_applied && cmac_dst_is(
        j, m, t40, EXP_OLD) && j.bw_max == 0, "CMAC job: SG list read error");

  // Read and write errors on a contiguous source.
  m = new(8'h33);
  d = cmac_put(m, DIR_ENC, 40, 12);
  j.predict(d, 1, cx, cfg, m);
  j.access_phases(ph);
  check(
      ph.size() == 4 && (PH_PLD inside {ph}) && (PH_TAG_WR inside {ph}) &&
        !(PH_ETAG inside {ph}) && !(PH_SG inside {ph}),
      "CMAC job: access phases of a generate");
  j.predict(d, 1, cx, cfg, m, '{PH_PLD, AXI_SLVERR});
  check(j.status == ST_RD_SLVERR && j.phase == PH_PLD && cmac_dst_is(
        j, m, jice_bytes::head(t40, 12), EXP_OLD) && j.bw_max == 0,
        "CMAC job: message read error, nothing written");
  j.predict(d, 1, cx, cfg, m, '{PH_TAG_WR, AXI_DECERR});
  check(
      j.status == ST_WR_DECERR && j.phase == PH_TAG_WR && j.bw_min == 0 && j.bw_max == 11 &&
        cmac_dst_is(
      j, m, jice_bytes::head(t40, 12), EXP_EITHER), "CMAC job: MAC write error");
  j.predict(d, 1, cx, cfg, m, '{PH_ETAG, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no expected-MAC read on generate");
  j.predict(d, 1, cx, cfg, m, '{PH_DATA_WR, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no data write");
  j.predict(d, 1, cx, cfg, m, '{PH_IV, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no IV read");
  j.predict(d, 1, cx, cfg, m, '{PH_SG, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no list read without SRC_SG");
  d = cmac_put(m, DIR_DEC, 40, 12, jice_bytes::head(t40, 12));
  j.predict(d, 1, cx, cfg, m);
  j.access_phases(ph);
  check(ph.size() == 4 && (PH_ETAG inside {ph}) && !(PH_TAG_WR inside {ph}),
        "CMAC job: access phases of a verify");
  j.predict(d, 1, cx, cfg, m, '{PH_ETAG, AXI_DECERR});
  check(j.status == ST_RD_DECERR && j.phase == PH_ETAG && j.bw_max == 0,
        "CMAC job: expected-MAC read error");
  j.predict(d, 1, cx, cfg, m, '{PH_TAG_WR, AXI_DECERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no MAC write on verify");
  d = cmac_put(m, DIR_ENC, 0, 4);
  j.predict(d, 1, cx, cfg, m, '{PH_PLD, AXI_SLVERR});
  check(!j.err_applied && j.status == ST_OK, "CMAC job: no message read of an empty message");
  // A completion write error leaves the job's prediction and halts the queue.
  d = cmac_put(m, DIR_ENC, 40, 16);
  j.predict(d, 1, cx, cfg, m, '{PH_CPL_WR, AXI_SLVERR});
  check(j.status == ST_OK && j.halts_queue && !j.cpl_exact, "CMAC job: completion write error");
  // Abort: the clean completion or ABORTED, the MAC bytes EXP_EITHER.
  j.predict(d, 1, cx, cfg, m);
  j.allow_abort();
  r = j.cpl(1'b0);
  r.status = ST_ABORTED;
  r.err_phase = PH_NONE;
  r.bytes_written = 0;
  ok = j.check_cpl(r, 1'b0, s);
  check(ok && cmac_dst_is(j, m, t40, EXP_EITHER), {"CMAC job: ABORTED after allow_abort: ", s});
  r.status = ST_CTX_INVALID;
  check(!j.check_cpl(r, 1'b0, s), "CMAC job: CTX_INVALID refused without allow_kill");
  // A zeroize in flight: CTX_INVALID, phase NONE, BYTES 0, or the clean end.
  j.predict(d, 1, cx, cfg, m);
  j.allow_kill();
  ok = j.check_cpl(r, 1'b0, s);
  check(ok && cmac_dst_is(j, m, t40, EXP_EITHER), {"CMAC job: CTX_INVALID after allow_kill: ", s});
  r.bytes_written = 16;
  check(!j.check_cpl(r, 1'b0, s), "CMAC job: CTX_INVALID with BYTES 16 refused");
  r.bytes_written = 0;
  r.err_phase = PH_DISPATCH;
  check(!j.check_cpl(r, 1'b0, s), "CMAC job: CTX_INVALID in flight with phase DISPATCH refused");
  r  = j.cpl(1'b0);
  ok = j.check_cpl(r, 1'b0, s);
  check(ok, {"CMAC job: the clean end after allow_kill: ", s});
  r.status = ST_ABORTED;
  r.err_phase = PH_NONE;
  r.bytes_written = 0;
  check(!j.check_cpl(r, 1'b0, s), "CMAC job: ABORTED refused without allow_abort");

  // Checks at dispatch: each alone, with its reason; DESC_MALFORMED, phase DISPATCH, the MAC
  // destination unchanged.
  m   = new(8'h00);
  d   = cmac_put(m, DIR_ENC, 40, 16);
  bad = {};
  why = {};
  bad.push_back(d);
  bad[$].ctrl.iv_inline = 1'b1;
  why.push_back("CMAC: IV_INLINE set");
  bad.push_back(d);
  bad[$].ctrl.aad_sg = 1'b1;
  why.push_back("CMAC: AAD_SG set");
  bad.push_back(d);
  bad[$].ctrl.dst_sg = 1'b1;
  why.push_back("CMAC: DST_SG set");
  bad.push_back(d);
  bad[$].ctrl.iv_len = 7'd12;
  why.push_back("CMAC: IV_LEN not zero");
  bad.push_back(d);
  bad[$].aad_len = 32'd1;
  why.push_back("CMAC: AADLEN not zero");
  bad.push_back(d);
  bad[$].aad_len = 32'h0100_0000;
  why.push_back("CMAC: AADLEN not zero");
  bad.push_back(d);
  bad[$].sgcnt.aad_cnt = 10'd1;
  why.push_back("CMAC: SGCNT[9:0] not zero");
  bad.push_back(d);
  bad[$].sgcnt.dst_cnt = 10'd1;
  why.push_back("CMAC: SGCNT[29:20] not zero");
  bad.push_back(d);
  bad[$].iv_field[127:120] = 8'h01;
  why.push_back("CMAC: IV field not zero");
  bad.push_back(d);
  bad[$].iv_field[7:0] = 8'h01;
  why.push_back("CMAC: IV field not zero");
  bad.push_back(d);
  bad[$].aad_ptr = 64'h10;
  why.push_back("CMAC: AADPTR not zero");
  bad.push_back(d);
  bad[$].ctrl.du_size = 2'd1;
  why.push_back("DU_SIZE not zero");
  bad.push_back(d);
  bad[$].ctrl.tag_len = 5'd3;
  why.push_back("CMAC: TAG_LEN outside 4 .. 16");
  bad.push_back(d);
  bad[$].ctrl.tag_len = 5'd0;
  why.push_back("CMAC: TAG_LEN outside 4 .. 16");
  bad.push_back(d);
  bad[$].ctrl.tag_len = 5'd17;
  why.push_back("CMAC: TAG_LEN outside 4 .. 16");
  bad.push_back(d);
  bad[$].ctrl.dir = DIR_DEC;
  why.push_back("CMAC: DSTPTR not zero on verify");
  bad.push_back(d);
  bad[$].ctrl.rsvd23 = 1'b1;
  why.push_back("CTRL reserved bit set");
  bad.push_back(d);
  bad[$].sgcnt.rsvd = 2'd2;
  why.push_back("SGCNT reserved bit set");
  bad.push_back(d);
  bad[$].pld_len[31] = 1'b1;
  why.push_back("PLDLEN reserved bit set");
  bad.push_back(d);
  bad[$].ctrl.ctx = 8'd16;
  why.push_back("bc: CTX out of range");
  bad.push_back(d);
  bad[$].ctrl.src_sg = 1'b1;
  why.push_back("source SG count 0");
  bad.push_back(d);
  bad[$].src_ptr = 64'h1 << 40;
  why.push_back("SRCPTR above AXI_ADDR_W");
  bad.push_back(d);
  bad[$].dst_ptr = 64'h1 << 40;
  why.push_back("DSTPTR above AXI_ADDR_W");
  bad.push_back(d);
  bad[$].dst_ptr = 64'h1 << 32;
  why.push_back("bc: DSTPTR above AXI_ADDR_W");
  bad.push_back(d);
  bad[$].ctrl.alg = 3'd5;
  why.push_back("ALG reserved");
  foreach (bad[k]) begin
    string w;
    bit on_bc;
    on_bc = (why[k].len() > 4 && why[k].substr(0, 3) == "bc: ");
    w = on_bc ? why[k].substr(4, why[k].len() - 1) : why[k];
    j.predict(bad[k], 1, cx, on_bc ? bc : cfg, m);
    check(
        j.status == ST_DESC_MALFORMED && j.phase == PH_DISPATCH && j.reason == w &&
          j.bw_max == 0 && cmac_dst_old(
        j, m), $sformatf("CMAC job: check %0d (%s): %s %s", k, why[k], j.status.name(), j.reason));
  end
  // Near misses that pass: TAG_LEN 4 and 16, an empty message with SRC_SG and count 0 on
  // generate (no source bytes), SRCPTR with junk when the source total is zero, a 40-bit
  // address just below 2^40, DSTPTR just below 2^32 in the 32-bit configuration.
  g = d;
  g.ctrl.src_sg = 1'b1;
  g.pld_len = 0;
  g.src_ptr = 64'hFFFF_0000_0000_0000;
  j.predict(g, 1, cx, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, t0, EXP_EXACT), {
        "CMAC job: empty message, SRC_SG with count 0: ", j.reason});
  g = d;
  g.dst_ptr = (64'h1 << 40) - 64'h10;
  j.predict(g, 1, cx, cfg, m);
  check(j.status == ST_OK, {"CMAC job: DSTPTR just below 2^40: ", j.reason});
  g = d;
  g.dst_ptr = (64'h1 << 32) - 64'h10;
  g.ctrl.ctx = 8'd15;
  j.predict(g, 1, cx, bc, m);
  check(j.status == ST_OK, {"CMAC job: 16 contexts, 32-bit DSTPTR: ", j.reason});
  // The ALG field: CMAC not built.
  j.predict(d, 1, cx, eng_cfg(256, 8, 3'b111, 40, 1'b0, 1'b0, 1'b1), m);
  check(j.status == ST_DESC_MALFORMED && j.reason == "ALG not built" && cmac_dst_is(
        j, m, t40, EXP_OLD), "CMAC job: ALG 1 without CMAC_EN");
  // Context: not valid (after the malformed checks), then usage and policy.
  c2 = cx;
  c2.valid = 1'b0;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_CTX_INVALID && j.phase == PH_DISPATCH, "CMAC job: context not valid");
  j.predict(bad[0], 1, c2, cfg, m);
  check(j.status == ST_DESC_MALFORMED, "CMAC job: malformed before CTX_INVALID");
  begin
    usage_e us[3];
    us = '{USE_GCM, USE_XTS, USE_KEK};
    foreach (us[k]) begin
      c2 = cx;
      c2.state.usage = us[k];
      j.predict(d, 1, c2, cfg, m);
      check(
          j.status == ST_POLICY_DENIED && j.phase == PH_DISPATCH &&
            j.reason == "context usage not CMAC",
          $sformatf("CMAC job: on a context of usage %0d", us[k]));
    end
  end
  c2 = cx;
  c2.valid = 1'b0;
  c2.state.usage = USE_GCM;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_CTX_INVALID, "CMAC job: CTX_INVALID before the usage");
  c2 = cx;
  c2.state.policy.allow_la = 1'b0;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_POLICY_DENIED && j.reason == "look-aside path not allowed",
        "CMAC job: ALLOW_LA");
  c2 = cx;
  c2.state.policy.allow_queue[1] = 1'b0;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_POLICY_DENIED && j.reason == "queue not allowed", "CMAC job: ALLOW_QUEUE");
  j.predict(d, 2, c2, cfg, m);
  check(j.status == ST_OK, "CMAC job: another queue allowed");
  c2 = cx;
  c2.state.policy.allow_enc = 1'b0;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_POLICY_DENIED && cmac_dst_is(j, m, t40, EXP_OLD),
        "CMAC job: generate without ALLOW_ENC");
  g = cmac_put(m, DIR_DEC, 40, 16, t40);
  j.predict(g, 1, c2, cfg, m);
  check(j.status == ST_OK, "CMAC job: verify without ALLOW_ENC");
  c2 = cx;
  c2.state.policy.allow_dec = 1'b0;
  j.predict(g, 1, c2, cfg, m);
  check(j.status == ST_POLICY_DENIED, "CMAC job: verify without ALLOW_DEC");
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_OK, "CMAC job: generate without ALLOW_DEC");
  c2 = cx;
  c2.state.policy.allow_il = 1'b0;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_OK, "CMAC job: ALLOW_IL not needed");
  c2 = cx;
  c2.state.key_size = KS_192;
  j.predict(d, 1, c2, bc, m);
  check(j.status == ST_POLICY_DENIED && j.reason == "key size not in the configuration",
        "CMAC job: AES-192 key where the configuration has none");
  // A policy-denied job ignores its read errors.
  c2 = cx;
  c2.state.usage = USE_GCM;
  j.predict(d, 1, c2, cfg, m, '{PH_PLD, AXI_SLVERR});
  check(j.status == ST_POLICY_DENIED && !j.err_applied, "CMAC job: policy before read errors");
  // A GCM job on a CMAC context: POLICY_DENIED.
  g = d;
  g.ctrl.alg = 3'(ALG_GCM);
  g.ctrl.iv_inline = 1'b1;
  g.ctrl.iv_len = 7'd12;
  j.predict(g, 1, cx, cfg, m);
  check(j.status == ST_POLICY_DENIED && j.reason == "context usage not GCM",
        "CMAC job: GCM job on a CMAC context");
  // AES-192 and AES-256 MACs in a job: SP 800-38B D.2 example 7, D.3 example 11 (40 bytes).
  c2 = job_ctx(hx("8e73b0f7da0e6452c810f32b809079e562f8ead2522c6b7b"), KS_192);
  c2.state.usage = USE_CMAC;
  d = cmac_put(m, DIR_ENC, 40, 16);
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, hx("8a1de5be2eb31aad089a82e6ee908b0e"), EXP_EXACT),
        "CMAC job: AES-192 example 7");
  c2 = job_ctx(hx("603deb1015ca71be2b73aef0857d77811f352c073b6108d72d9810a30914dff4"), KS_256);
  c2.state.usage = USE_CMAC;
  j.predict(d, 1, c2, cfg, m);
  check(j.status == ST_OK && cmac_dst_is(j, m, hx("aaf3d8f1de5640c232f5b169b9c911e6"), EXP_EXACT),
        "CMAC job: AES-256 example 11");
endfunction
