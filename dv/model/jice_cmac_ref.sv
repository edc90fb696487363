// jice_cmac_ref: AES-CMAC of NIST SP 800-38B, "Recommendation for Block Cipher Modes of
//                Operation: The CMAC Mode for Authentication", and the static parts of a
//                CMAC job ("Memory and record formats", "CMAC descriptor (ALG 1)").
// Function: dbl() the doubling of section 6.1 on a 128-bit string (bit 127 its first bit,
//           R_128 = 0^120 || 10000111); subkeys() K1 and K2 from L = CIPH_K(0^128), computed
//           here from the key; mac_full() the 16-byte MAC C_n of section 6.2 (n = max(1,
//           ceil(Mlen/128)), the last block XORed with K1 when complete, else padded with
//           10^j and XORed with K2, C_0 = 0, C_i = CIPH_K(C_(i-1) XOR M_i)); mac() its first
//           tag_len bytes (MSB_Tlen); verify() section 6.3 on a MAC of 4 to 16 bytes. For the
//           job model: the CMAC checks at dispatch in the order the formats page lists them
//           (malformed_reason, "" when all pass), the context checks after its read
//           (policy_reason: usage CMAC, ALLOW_LA, the queue's ALLOW_QUEUE bit, ALLOW_ENC for
//           generate and ALLOW_DEC for verify, key size), the destination total (TAG_LEN on
//           generate, 0 on verify) and desc(), the descriptor of a CMAC job from its fields.
// Byte strings are bytes_t, index 0 first; a block holds byte 0 in bits [127:120].
class jice_cmac_ref;

  // R_128 of section 5.3: the constant of the doubling.
  localparam logic [127:0] R128 = 128'h87;

  // dbl(x) = x << 1 when the first bit of x is 0, else (x << 1) XOR R_128.
  static function logic [127:0] dbl(logic [127:0] x);
    return x[127] ? ((x << 1) ^ R128) : (x << 1);
  endfunction

  // Section 6.1: L = CIPH_K(0^128); K1 = dbl(L); K2 = dbl(K1).
  static function void subkeys(logic [255:0] key, key_size_e ks, output logic [127:0] k1,
                               output logic [127:0] k2);
    logic [127:0] l;
    l  = jice_aes_ref::encrypt(key, ks, '0);
    k1 = dbl(l);
    k2 = dbl(k1);
  endfunction

  // Block i of msg (16 bytes from 16i), zeros past the end of msg.
  static function logic [127:0] block(bytes_t msg, int unsigned i);
    logic [127:0] b;
    b = '0;
    for (int unsigned k = 0; k < 16; k++) begin
      if (16 * i + k < msg.size()) b[127-8*k-:8] = msg[16*i+k];
    end
    return b;
  endfunction

  // Section 6.2, steps 1 to 6 (T before the truncation of step 7).
  static function logic [127:0] mac_full(logic [255:0] key, key_size_e ks, bytes_t msg);
    logic [ 31:0] w   [$];
    logic [127:0] k1;
    logic [127:0] k2;
    logic [127:0] c;
    logic [127:0] mn;
    int unsigned  n;
    int unsigned  r;
    subkeys(key, ks, k1, k2);
    // Step 2: n = ceil(Mlen/b), and 1 for the empty message.
    n = (msg.size() + 15) / 16;
    if (n == 0) n = 1;
    // Step 3: M_n* = K1 XOR M_n when M_n is a complete block, else K2 XOR (M_n || 10^j).
    r = msg.size() % 16;
    if (msg.size() > 0 && r == 0) begin
      mn = block(msg, n - 1) ^ k1;
    end else begin
      mn = block(msg, n - 1);
      mn[127-8*r-:8] = 8'h80;
      mn = mn ^ k2;
    end
    // Steps 5 and 6: C_0 = 0^b; C_i = CIPH_K(C_(i-1) XOR M_i), M_n* for i = n.
    jice_aes_ref::expand_key(key, ks, w);
    c = '0;
    for (int unsigned i = 0; i + 1 < n; i++) c = jice_aes_ref::cipher(w, c ^ block(msg, i));
    c = jice_aes_ref::cipher(w, c ^ mn);
    return c;
  endfunction

  // Step 7: T = MSB_Tlen(C_n), tag_len bytes (1 .. 16).
  static function bytes_t mac(logic [255:0] key, key_size_e ks, bytes_t msg, int unsigned tag_len);
    bytes_t t;
    jice_bytes::put_blk(t, mac_full(key, ks, msg), (tag_len > 16) ? 16 : tag_len);
    return t;
  endfunction

  // Section 6.3: VALID when T' equals the MAC of the message with T' 's length; a T' outside
  // 4 .. 16 bytes is INVALID (the engine's MAC lengths).
  static function bit verify(logic [255:0] key, key_size_e ks, bytes_t msg, bytes_t t);
    if (t.size() < 4 || t.size() > 16) return 1'b0;
    return jice_bytes::equal(mac(key, ks, msg, t.size()), t);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Job fields and checks
  // ---------------------------------------------------------------------------------------
  static function bit is_cmac(desc_t d);
    return d.ctrl.alg == 3'(ALG_CMAC);
  endfunction

  // Source total: the message, plus the expected MAC on verify.
  static function int unsigned src_total(desc_t d);
    return int'(d.pld_len[23:0]) + ((d.ctrl.dir == DIR_DEC) ? int'(d.ctrl.tag_len) : 0);
  endfunction

  // Destination total: the MAC on generate, nothing on verify.
  static function int unsigned dst_total(desc_t d);
    return (d.ctrl.dir == DIR_ENC) ? int'(d.ctrl.tag_len) : 0;
  endfunction

  static function bit addr_high(logic [63:0] a, int unsigned addr_w);
    if (addr_w >= 64) return 1'b0;
    return (a >> addr_w) != 64'h0;
  endfunction

  // The CMAC checks at dispatch ("CMAC descriptor (ALG 1)", in the order listed there, then
  // the reserved fields and the context index of "Descriptor checks"); "" when all pass. The
  // ALG checks (reserved, built) come first, in jice_job_ref.
  static function string malformed_reason(desc_t d, jice_eng_cfg_t ecfg);
    desc_ctrl_t c;
    c = d.ctrl;
    if (c.iv_inline) return "CMAC: IV_INLINE set";
    if (c.aad_sg) return "CMAC: AAD_SG set";
    if (c.dst_sg) return "CMAC: DST_SG set";
    if (c.iv_len != '0) return "CMAC: IV_LEN not zero";
    if (d.aad_len != '0) return "CMAC: AADLEN not zero";
    if (d.sgcnt.aad_cnt != '0) return "CMAC: SGCNT[9:0] not zero";
    if (d.sgcnt.dst_cnt != '0) return "CMAC: SGCNT[29:20] not zero";
    if (d.iv_field != '0) return "CMAC: IV field not zero";
    if (d.aad_ptr != '0) return "CMAC: AADPTR not zero";
    if (c.du_size != '0) return "DU_SIZE not zero";
    if (c.tag_len < 5'd4 || c.tag_len > 5'd16) return "CMAC: TAG_LEN outside 4 .. 16";
    if (c.dir == DIR_DEC && d.dst_ptr != '0) return "CMAC: DSTPTR not zero on verify";
    if (c.rsvd23) return "CTRL reserved bit set";
    if (d.sgcnt.rsvd != '0) return "SGCNT reserved bit set";
    if (d.pld_len[31:24] != '0) return "PLDLEN reserved bit set";
    if (int'(c.ctx) >= ecfg.num_ctx) return "CTX out of range";
    if (c.src_sg && d.sgcnt.src_cnt == '0 && src_total(d) != 0) return "source SG count 0";
    if (src_total(d) != 0 && addr_high(d.src_ptr, ecfg.axi_addr_w)) begin
      return "SRCPTR above AXI_ADDR_W";
    end
    if (c.dir == DIR_ENC && addr_high(d.dst_ptr, ecfg.axi_addr_w)) return "DSTPTR above AXI_ADDR_W";
    return "";
  endfunction

  // After the context read ("CMAC descriptor (ALG 1)"): "" when the context may serve it.
  static function string policy_reason(desc_t d, int unsigned q, jice_ctx_info_t cx,
                                       jice_eng_cfg_t ecfg);
    policy_t p;
    p = cx.state.policy;
    if (cx.state.usage != USE_CMAC) return "context usage not CMAC";
    if (!p.allow_la) return "look-aside path not allowed";
    if (q >= 8 || !p.allow_queue[q]) return "queue not allowed";
    if (d.ctrl.dir == DIR_ENC && !p.allow_enc) return "CMAC generate not allowed (ALLOW_ENC)";
    if (d.ctrl.dir == DIR_DEC && !p.allow_dec) return "CMAC verify not allowed (ALLOW_DEC)";
    if (cx.state.key_size == 2'd3 || !ecfg.ks_mask[cx.state.key_size]) begin
      return "key size not in the configuration";
    end
    return "";
  endfunction

  // The descriptor of a CMAC job: generate (DIR_ENC) or verify (DIR_DEC) of len message bytes
  // at src (or its SG list of sg_cnt entries when sg_cnt > 0), the MAC at dst on generate.
  static function desc_t desc(int unsigned ctx, dir_e dir, int unsigned tag_len,
                              longint unsigned src, int unsigned len, longint unsigned dst,
                              int unsigned sg_cnt, logic [63:0] cookie, bit irq);
    desc_t d;
    d               = '0;
    d.ctrl.alg      = 3'(ALG_CMAC);
    d.ctrl.dir      = dir;
    d.ctrl.tag_len  = 5'(tag_len);
    d.ctrl.ctx      = 8'(ctx);
    d.ctrl.irq      = irq;
    d.ctrl.src_sg   = (sg_cnt > 0);
    d.sgcnt.src_cnt = 10'(sg_cnt);
    d.pld_len       = 32'(len);
    d.src_ptr       = src;
    d.dst_ptr       = (dir == DIR_ENC) ? dst : 64'h0;
    d.cookie        = cookie;
    return d;
  endfunction

endclass : jice_cmac_ref
