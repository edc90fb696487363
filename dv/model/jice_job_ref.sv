// jice_job_ref: look-aside job semantics of the specification ("Memory and record formats",
//               "Errors and abort", "Unit interfaces": scheduler, read DMA, write DMA).
// Function: predict() takes a descriptor, the queue index, the context (validity, key, key
//           size, policy), the engine configuration, the memory before the job and an
//           optional injected bus error (phase and AXI response), and gives:
//           - status and error phase (first error of the job, checks in engine order:
//             descriptor checks, context validity, policy at dispatch; then SG lists, IV,
//             AAD, payload, expected tag reads; then data and tag writes);
//           - the expected destination bytes (payload, then the tag on encryption, scattered
//             along the destination), each EXP_EXACT (must match), EXP_EITHER (expected value
//             or the value before the job: output that may or may not have been written) or
//             EXP_ANY (not defined);
//           - the completion record (bytes written as a range where a bus error leaves it
//             open), whether a completion is written at all, and whether the queue halts.
//           An injected error whose phase has no access in this job is not applied
//           (err_applied = 0) and the prediction is that of a clean run.
//           allow_abort() widens the prediction for a job in flight during a queue flush: the
//           completion may be the clean one or ABORTED.
//           Key import (ALG 3 and 4, jice_import_ref): the import checks at dispatch, the
//           KEK context's usage and policy, the blob read (phase BLOB), the unwrap (KW-AD or
//           KWP-AD, UNWRAP_FAIL) and, on OK, the install of the target (imp_install, the key,
//           salt word and Key2 unwrapped; target_after() gives the target context after it).
//           An import writes no destination byte. ALG 0 needs a context of usage GCM.
//           AES-XTS (ALG 2, jice_xts_ref): the XTS descriptor checks, the context's usage
//           (XTS) and policy, then as a GCM job without IV, AAD and tag: the source and
//           destination lists, the payload read and the data write; the output is the XTS
//           encryption or decryption of the payload, unit by unit, under Key1 and Key2 of
//           the context.
//           AES-CMAC (ALG 1, jice_cmac_ref): the CMAC checks at dispatch, the context's
//           usage (CMAC) and policy, the source SG list (SG), the message (PLD) and on verify
//           the expected MAC (ETAG) reads, the MAC (tag) over the message gathered along the
//           source; generate writes it at DSTPTR (TAG_WR), verify compares it with the
//           expected MAC (AUTH_FAIL) and writes nothing.
class jice_job_ref;

  // Inputs of the last predict().
  desc_t d;
  int unsigned qid;
  jice_ctx_info_t ctx;
  jice_eng_cfg_t cfg;
  jice_err_inj_t inj;

  // Job fields derived from the descriptor. src_total: the payload, plus the expected tag on
  // decryption; dst_total: the payload, plus the tag on encryption.
  bit enc;
  int unsigned tag_len;
  int unsigned aad_total;
  int unsigned src_total;
  int unsigned dst_total;

  // Segments of the fields (one segment {pointer, total} without an SG list).
  sg_t aad_segs[$];
  sg_t src_segs[$];
  sg_t dst_segs[$];

  // An XTS job (ALG 2).
  bit xts;

  // Data read and computed, valid when the job got as far as the crypto: IV, AAD, input
  // payload, expected tag read from the source (decryption), output payload (ciphertext or
  // plaintext), computed tag (tag_len bytes), decryption tag match.
  bytes_t iv;
  bytes_t aad;
  bytes_t pld;
  bytes_t etag;
  bytes_t out;
  bytes_t tag;
  bit tag_match;
  bit crypto_done;

  // Prediction. reason: why the job ended with its status; has_cpl: a completion record is
  // written; cpl_exact: the completion record in memory is reliable (no CPL_WR error);
  // bw_min..bw_max: range of the completion BYTES field; lists_done: the SG lists were read
  // and add up.
  status_e status;
  phase_e phase;
  string reason;
  bit err_applied;
  bit has_cpl;
  bit cpl_exact;
  bit halts_queue;
  status_e halt_status;
  phase_e halt_phase;
  int unsigned bw_min;
  int unsigned bw_max;
  bit abort_ok;
  bit kill_ok;
  bit lists_done;
  bit aad_bad;
  bit src_bad;
  bit dst_bad;

  // Expected destination bytes by address.
  jice_exp_byte_t dst[longint unsigned];

  // AES-CMAC (is_cmac: ALG 1): the message is pld, the expected MAC etag, the computed MAC
  // (TAG_LEN bytes) tag, tag_match the verify result.
  bit is_cmac;

  // Key import (is_imp: ALG 3 or 4): the attributes, the blob read, the plaintext length the
  // attributes need; imp_install: the unwrap passed and the target is installed with
  // imp_key, imp_salt (SSCI and salt with XPN, else zero) and imp_key2 (usage XTS).
  bit is_imp;
  imp_attr_t imp_attr;
  bytes_t blob;
  int unsigned imp_plen;
  bit imp_install;
  logic [255:0] imp_key;
  ctx_salt_t imp_salt;
  logic [255:0] imp_key2;

  localparam int unsigned UNCHANGED_MAX = 65536;

  function new();
    clear();
  endfunction

  function void clear();
    d           = '0;
    qid         = 0;
    enc         = 1'b1;
    xts         = 1'b0;
    tag_len     = 0;
    aad_total   = 0;
    src_total   = 0;
    dst_total   = 0;
    aad_segs    = {};
    src_segs    = {};
    dst_segs    = {};
    iv          = {};
    aad         = {};
    pld         = {};
    etag        = {};
    out         = {};
    tag         = {};
    tag_match   = 1'b0;
    crypto_done = 1'b0;
    status      = ST_OK;
    phase       = PH_NONE;
    reason      = "";
    err_applied = 1'b0;
    has_cpl     = 1'b1;
    cpl_exact   = 1'b1;
    halts_queue = 1'b0;
    halt_status = ST_OK;
    halt_phase  = PH_NONE;
    bw_min      = 0;
    bw_max      = 0;
    abort_ok    = 1'b0;
    kill_ok     = 1'b0;
    lists_done  = 1'b0;
    dst.delete();
    is_cmac     = 1'b0;
    is_imp      = 1'b0;
    imp_attr    = '0;
    blob        = {};
    imp_plen    = 0;
    imp_install = 1'b0;
    imp_key     = '0;
    imp_salt    = '0;
    imp_key2    = '0;
  endfunction

  static function bit is_import(desc_t dsc);
    return dsc.ctrl.alg == 3'(ALG_KW_IMPORT) || dsc.ctrl.alg == 3'(ALG_KWP_IMPORT);
  endfunction

  static function bit is_xts_desc(desc_t dsc);
    return dsc.ctrl.alg == 3'(ALG_XTS);
  endfunction

  // ALG built by the configuration (ALG 0 always; 5..7 never).
  static function bit alg_built(logic [2:0] alg, jice_eng_cfg_t ecfg);
    case (alg)
      3'(ALG_GCM): return 1'b1;
      3'(ALG_CMAC): return ecfg.cmac_en;
      3'(ALG_XTS): return ecfg.xts_en;
      3'(ALG_KW_IMPORT), 3'(ALG_KWP_IMPORT): return ecfg.kwrap_en;
      default: return 1'b0;
    endcase
  endfunction

  // The target context of an import after its completion: installed when the import passed,
  // else old unchanged (old: the target as it was before the import).
  function jice_ctx_info_t target_after(jice_ctx_info_t old);
    jice_ctx_info_t x;
    if (!imp_install) return old;
    x      = jice_import_ref::installed(old, imp_attr, imp_key, imp_salt);
    x.key2 = (imp_attr.usage == 2'(USE_XTS)) ? imp_key2 : '0;
    return x;
  endfunction

  function int unsigned target();
    return int'(imp_attr.tgt_ctx);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Descriptor checks (specification, "Memory and record formats", descriptor checks)
  // ---------------------------------------------------------------------------------------
  // An import reads its blob (BLOB_LEN in the PLDLEN field) and writes no destination byte;
  // an XTS job reads and writes PLDLEN bytes (no tag).
  static function int unsigned src_bytes(desc_t dsc);
    if (is_import(dsc) || is_xts_desc(dsc)) return int'(dsc.pld_len[23:0]);
    return int'(dsc.pld_len[23:0]) + ((dsc.ctrl.dir == DIR_DEC) ? int'(dsc.ctrl.tag_len) : 0);
  endfunction

  static function int unsigned dst_bytes(desc_t dsc);
    if (is_import(dsc)) return 0;
    if (is_xts_desc(dsc)) return int'(dsc.pld_len[23:0]);
    if (jice_cmac_ref::is_cmac(dsc)) return jice_cmac_ref::dst_total(dsc);
    return int'(dsc.pld_len[23:0]) + ((dsc.ctrl.dir == DIR_ENC) ? int'(dsc.ctrl.tag_len) : 0);
  endfunction

  static function bit addr_high(logic [63:0] a, int unsigned addr_w);
    if (addr_w >= 64) return 1'b0;
    return (a >> addr_w) != 64'h0;
  endfunction

  // "" when the descriptor passes every check, else the first failing check.
  static function string malformed_reason(desc_t dsc, jice_eng_cfg_t ecfg);
    desc_ctrl_t  c;
    int unsigned src_t;
    int unsigned dst_t;
    c     = dsc.ctrl;
    src_t = src_bytes(dsc);
    dst_t = dst_bytes(dsc);
    // The algorithm first: it decides the descriptor's layout.
    if (c.alg > 3'(ALG_KWP_IMPORT)) return "ALG reserved";
    if (!alg_built(c.alg, ecfg)) return "ALG not built";
    if (is_import(dsc)) return jice_import_ref::malformed_reason(dsc, ecfg);
    if (is_xts_desc(dsc)) return jice_xts_ref::malformed_reason(dsc, ecfg);
    if (c.alg == 3'(ALG_CMAC)) return jice_cmac_ref::malformed_reason(dsc, ecfg);
    if (c.rsvd23) return "CTRL reserved bit set";
    if (c.du_size != '0) return "DU_SIZE not zero";
    if (dsc.sgcnt.rsvd != '0) return "SGCNT reserved bit set";
    if (dsc.aad_len[31:24] != '0) return "AADLEN reserved bit set";
    if (dsc.pld_len[31:24] != '0) return "PLDLEN reserved bit set";
    if (!c.iv_inline && dsc.iv_field[127:64] != '0) return "IV bytes 32..39 not zero";
    if (!tag_len_ok(c.tag_len)) return "TAG_LEN not allowed";
    if (c.iv_len == '0 || c.iv_len > 7'd64) return "IV_LEN 0 or above 64";
    if (c.iv_inline && c.iv_len > 7'd16) return "inline IV above 16 bytes";
    if (int'(c.ctx) >= ecfg.num_ctx) return "CTX out of range";
    if (c.aad_sg && dsc.sgcnt.aad_cnt == '0 && dsc.aad_len[23:0] != '0) begin
      return "AAD SG count 0";
    end
    if (c.src_sg && dsc.sgcnt.src_cnt == '0 && src_t != 0) return "source SG count 0";
    if (c.dst_sg && dsc.sgcnt.dst_cnt == '0 && dst_t != 0) return "destination SG count 0";
    if (!c.iv_inline && addr_high(dsc.iv_field[63:0], ecfg.axi_addr_w)) begin
      return "IV pointer above AXI_ADDR_W";
    end
    if (dsc.aad_len[23:0] != '0 && addr_high(dsc.aad_ptr, ecfg.axi_addr_w)) begin
      return "AADPTR above AXI_ADDR_W";
    end
    if (src_t != 0 && addr_high(dsc.src_ptr, ecfg.axi_addr_w)) return "SRCPTR above AXI_ADDR_W";
    if (dst_t != 0 && addr_high(dsc.dst_ptr, ecfg.axi_addr_w)) return "DSTPTR above AXI_ADDR_W";
    return "";
  endfunction

  static function bit malformed(desc_t dsc, jice_eng_cfg_t ecfg);
    return malformed_reason(dsc, ecfg) != "";
  endfunction

  // "" when the context's usage policy and the configuration allow the job.
  static function string policy_reason(desc_t dsc, int unsigned q, jice_ctx_info_t cx,
                                       jice_eng_cfg_t ecfg);
    policy_t p;
    if (is_import(dsc)) return jice_import_ref::policy_reason(q, cx, ecfg);
    if (is_xts_desc(dsc)) return jice_xts_ref::policy_reason(dsc, q, cx, ecfg);
    if (jice_cmac_ref::is_cmac(dsc)) return jice_cmac_ref::policy_reason(dsc, q, cx, ecfg);
    p = cx.state.policy;
    if (cx.state.usage != USE_GCM) return "context usage not GCM";
    if (!p.allow_la) return "look-aside path not allowed";
    if (dsc.ctrl.dir == DIR_ENC && !p.allow_enc) return "encryption not allowed";
    if (dsc.ctrl.dir == DIR_DEC && !p.allow_dec) return "decryption not allowed";
    if (q >= 8 || !p.allow_queue[q]) return "queue not allowed";
    if (cx.state.key_size == 2'd3 || !ecfg.ks_mask[cx.state.key_size]) begin
      return "key size not in the configuration";
    end
    return "";
  endfunction

  static function status_e rd_status(logic [1:0] resp);
    return (resp == AXI_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
  endfunction

  static function status_e wr_status(logic [1:0] resp);
    return (resp == AXI_DECERR) ? ST_WR_DECERR : ST_WR_SLVERR;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Prediction
  // ---------------------------------------------------------------------------------------
  function void predict(desc_t desc, int unsigned q, jice_ctx_info_t c, jice_eng_cfg_t e,
                        jice_mem_model mem, jice_err_inj_t err = '{PH_NONE, AXI_OKAY});
    string why;
    clear();
    d         = desc;
    qid       = q;
    ctx       = c;
    cfg       = e;
    inj       = err;
    enc       = (desc.ctrl.dir == DIR_ENC);
    tag_len   = int'(desc.ctrl.tag_len);
    aad_total = int'(desc.aad_len[23:0]);
    src_total = src_bytes(desc);
    dst_total = dst_bytes(desc);
    // Descriptor read error: the queue halts; the job is never dispatched.
    if (err.phase == PH_DESC) begin
      err_applied = 1'b1;
      has_cpl     = 1'b0;
      halts_queue = 1'b1;
      halt_status = rd_status(err.resp);
      halt_phase  = PH_DESC;
      status      = halt_status;
      phase       = PH_DESC;
      reason      = "descriptor read error";
      return;
    end
    // Completion write error: the job itself is unaffected, the queue halts after it.
    if (err.phase == PH_CPL_WR) begin
      err_applied = 1'b1;
      cpl_exact   = 1'b0;
      halts_queue = 1'b1;
      halt_status = wr_status(err.resp);
      halt_phase  = PH_CPL_WR;
    end
    // Checks at dispatch.
    is_imp = is_import(desc);
    if (is_imp) begin
      imp_attr = imp_attr_t'(desc.iv_field);
      imp_plen = jice_import_ref::plain_len(imp_attr);
    end
    is_cmac = jice_cmac_ref::is_cmac(desc);
    xts = is_xts_desc(desc);
    why = malformed_reason(desc, cfg);
    if (why != "") begin
      end_job(ST_DESC_MALFORMED, PH_DISPATCH, why, mem);
      return;
    end
    if (!ctx.valid) begin
      end_job(ST_CTX_INVALID, PH_DISPATCH, "context not valid", mem);
      return;
    end
    why = policy_reason(desc, q, ctx, cfg);
    if (why != "") begin
      end_job(ST_POLICY_DENIED, PH_DISPATCH, why, mem);
      return;
    end
    if (is_imp) begin
      predict_import(mem);
      return;
    end
    if (is_cmac) begin
      predict_cmac(mem);
      return;
    end
    // SG lists: AAD, source, destination, each only with its flag set and a total above 0.
    // The lists run ahead of the data, so a list error can end the job after part of the
    // output was written.
    why = read_lists(mem);
    if (lists_read() && err.phase == PH_SG) begin
      err_applied = 1'b1;
      status      = rd_status(err.resp);
      phase       = PH_SG;
      reason      = "SG list read error";
      partial_output(mem, d.ctrl.dst_sg && dst_total > 0);
      return;
    end
    if (why != "") begin
      status = ST_SG_MISMATCH;
      phase  = PH_SG;
      reason = why;
      partial_output(mem, dst_bad && !aad_bad && !src_bad);
      return;
    end
    // IV, AAD, payload, expected tag.
    if (!desc.ctrl.iv_inline && err.phase == PH_IV) begin
      err_applied = 1'b1;
      end_job(rd_status(err.resp), PH_IV, "IV read error", mem);
      return;
    end
    if (aad_total > 0 && err.phase == PH_AAD) begin
      err_applied = 1'b1;
      end_job(rd_status(err.resp), PH_AAD, "AAD read error", mem);
      return;
    end
    read_inputs(mem);
    run_crypto();
    if (pld.size() > 0 && err.phase == PH_PLD) begin
      // The job ends at the failing beat: a prefix of the output payload may be written.
      err_applied = 1'b1;
      status      = rd_status(err.resp);
      phase       = PH_PLD;
      reason      = "payload read error";
      expect_dst(mem, EXP_EITHER, EXP_OLD);
      bw_min = 0;
      bw_max = pld.size() - 1;
      return;
    end
    if (!enc && !xts && err.phase == PH_ETAG) begin
      // The whole payload was issued before the expected tag: the plaintext is written.
      err_applied = 1'b1;
      status      = rd_status(err.resp);
      phase       = PH_ETAG;
      reason      = "expected-tag read error";
      expect_dst(mem, EXP_EXACT, EXP_OLD);
      bw_min = pld.size();
      bw_max = pld.size();
      return;
    end
    status = (enc || xts || tag_match) ? ST_OK : ST_AUTH_FAIL;
    phase  = PH_NONE;
    reason = (status == ST_OK) ? "" : "tag mismatch";
    expect_dst(mem, EXP_EXACT, EXP_EXACT);
    bw_min = dst_total;
    bw_max = dst_total;
    if (pld.size() > 0 && err.phase == PH_DATA_WR) begin
      // The job runs to its end. The failing burst holds payload bytes only (a burst with a
      // tag byte reports TAG_WR), so the tag is written; any payload byte may be in it.
      err_applied = 1'b1;
      status      = wr_status(err.resp);
      phase       = PH_DATA_WR;
      reason      = "data write error";
      expect_dst(mem, EXP_EITHER, EXP_EXACT);
      bw_min = dst_total - pld.size();
      bw_max = dst_total - 1;
    end else if (enc && !xts && err.phase == PH_TAG_WR) begin
      // The failing burst holds a tag byte; payload bytes can share it only within the same
      // destination segment and the same 256-byte window (the write DMA splits bursts at
      // spans of 16 beats, at most 256 bytes).
      err_applied = 1'b1;
      status      = wr_status(err.resp);
      phase       = PH_TAG_WR;
      reason      = "tag write error";
      expect_dst(mem, EXP_EXACT, EXP_EITHER);
      bw_min = pld.size() - relax_tag_bursts();
      bw_max = dst_total - 1;
    end
  endfunction

  // An import that passed every check at dispatch: the blob read (one extent of BLOB_LEN
  // bytes at BLOB_PTR), the unwrap under the KEK context's key, then the install of the
  // target. No destination byte, BYTES 0.
  function void predict_import(jice_mem_model mem);
    bytes_t pt;
    bw_min = 0;
    bw_max = 0;
    if (inj.phase == PH_BLOB) begin
      err_applied = 1'b1;
      status      = rd_status(inj.resp);
      phase       = PH_BLOB;
      reason      = "blob read error";
      return;
    end
    blob = mem.read_bytes(d.src_ptr, src_total);
    if (!jice_import_ref::unwrap(d.ctrl.alg, ctx.key, ctx.state.key_size, blob, imp_plen, pt)) begin
      status = ST_UNWRAP_FAIL;
      phase  = PH_NONE;
      reason = "unwrap failed";
      return;
    end
    jice_import_ref::split(imp_attr, pt, imp_key, imp_salt, imp_key2);
    pt = {};
    if (imp_attr.usage == 2'(USE_XTS) && imp_key == imp_key2) begin
      status   = ST_KEY_REFUSED;
      phase    = PH_NONE;
      reason   = "XTS Key1 equal to Key2";
      imp_key  = '0;
      imp_salt = '0;
      imp_key2 = '0;
      return;
    end
    imp_install = 1'b1;
    status      = ST_OK;
    phase       = PH_NONE;
    reason      = "";
  endfunction

  // A CMAC job that passed every check at dispatch: the source SG list, the message, the
  // expected MAC on verify, then the MAC. A read error or a list mismatch ends the job with
  // nothing written and BYTES 0 (the MAC is written only at the job's end).
  function void predict_cmac(jice_mem_model mem);
    string  why;
    bytes_t src;
    // The destination: the MAC at DSTPTR, one extent (none on verify).
    dst_segs = {};
    if (dst_total > 0) dst_segs.push_back('{rsvd: '0, len: dst_total, addr: d.dst_ptr});
    src_segs = {};
    why      = "";
    if (d.ctrl.src_sg && src_total > 0) begin
      why = read_list(mem, d.src_ptr, int'(d.sgcnt.src_cnt), src_total, "source", cfg.axi_addr_w,
                      src_segs);
      src_bad = (why != "");
    end else begin
      src_segs.push_back('{rsvd: '0, len: src_total, addr: d.src_ptr});
    end
    lists_done = 1'b1;
    if (d.ctrl.src_sg && src_total > 0 && inj.phase == PH_SG) begin
      err_applied = 1'b1;
      end_job(rd_status(inj.resp), PH_SG, "source SG list read error", mem);
      return;
    end
    if (why != "") begin
      end_job(ST_SG_MISMATCH, PH_SG, why, mem);
      return;
    end
    if (d.pld_len[23:0] != '0 && inj.phase == PH_PLD) begin
      err_applied = 1'b1;
      end_job(rd_status(inj.resp), PH_PLD, "message read error", mem);
      return;
    end
    if (!enc && inj.phase == PH_ETAG) begin
      err_applied = 1'b1;
      end_job(rd_status(inj.resp), PH_ETAG, "expected-MAC read error", mem);
      return;
    end
    src  = gather(mem, src_segs, src_total);
    pld  = jice_bytes::head(src, int'(d.pld_len[23:0]));
    etag = {};
    for (int unsigned k = pld.size(); k < src.size(); k++) etag.push_back(src[k]);
    tag         = jice_cmac_ref::mac(ctx.key, ctx.state.key_size, pld, tag_len);
    out         = {};
    crypto_done = 1'b1;
    if (!enc) begin
      tag_match = jice_bytes::equal(etag, tag);
      status    = tag_match ? ST_OK : ST_AUTH_FAIL;
      phase     = PH_NONE;
      reason    = tag_match ? "" : "MAC mismatch";
      dst.delete();
      bw_min = 0;
      bw_max = 0;
      return;
    end
    status = ST_OK;
    phase  = PH_NONE;
    reason = "";
    cmac_expect_dst(mem, EXP_EXACT);
    bw_min = tag_len;
    bw_max = tag_len;
    if (inj.phase == PH_TAG_WR) begin
      // The MAC is one write burst (TAG_LEN bytes, one extent): any of it may be written.
      err_applied = 1'b1;
      status      = wr_status(inj.resp);
      phase       = PH_TAG_WR;
      reason      = "MAC write error";
      cmac_expect_dst(mem, EXP_EITHER);
      bw_min = 0;
      bw_max = tag_len - 1;
    end
  endfunction

  // The MAC bytes at DSTPTR with expectation k (all of them MAC bytes, is_tag set).
  function void cmac_expect_dst(jice_mem_model mem, jice_exp_kind_e k);
    jice_exp_byte_t  x;
    longint unsigned a;
    dst.delete();
    for (int unsigned o = 0; o < dst_total; o++) begin
      a        = d.dst_ptr + 64'(o);
      x.old    = mem.read_byte(a);
      x.value  = (o < tag.size()) ? tag[o] : x.old;
      x.is_tag = 1'b1;
      x.kind   = k;
      dst[a]   = x;
    end
  endfunction

  // Payload bytes that may share a write burst with a tag byte become EXP_EITHER; returns
  // their number.
  function int unsigned relax_tag_bursts();
    bit tag_win[string];
    longint unsigned a;
    int unsigned seg;
    int unsigned n;
    int unsigned plen;
    plen = int'(d.pld_len[23:0]);
    n    = 0;
    for (int unsigned o = plen; o < dst_total; o++) begin
      if (dst_seg(o, a, seg)) tag_win[$sformatf("%0d:%0h", seg, a>>8)] = 1'b1;
    end
    for (int unsigned o = 0; o < plen; o++) begin
      if (!dst_seg(o, a, seg)) continue;
      if (tag_win.exists($sformatf("%0d:%0h", seg, a >> 8))) begin
        dst[a].kind = EXP_EITHER;
        n++;
      end
    end
    return n;
  endfunction

  // A job that ends before any output: the destination keeps its bytes, nothing is
  // written. Where the engine read no destination SG list, the model reads it (when it adds
  // up) only to know which bytes must stay; destinations above UNCHANGED_MAX bytes are not
  // listed.
  function void end_job(status_e st, phase_e ph, string why_end, jice_mem_model mem);
    sg_t   segs[$];
    string why;
    status = st;
    phase  = ph;
    reason = why_end;
    bw_min = 0;
    bw_max = 0;
    if (dst_total > UNCHANGED_MAX) return;
    if (!lists_done) begin
      dst_segs = {};
      // A CMAC job's destination is one extent, whatever DST_SG says.
      if (d.ctrl.dst_sg && dst_total > 0 && !jice_cmac_ref::is_cmac(d)) begin
        why = read_list(mem, d.dst_ptr, int'(d.sgcnt.dst_cnt), dst_total, "destination",
                        cfg.axi_addr_w, segs);
        if (why != "") return;
        dst_segs = segs;
      end else begin
        dst_segs.push_back('{rsvd: '0, len: dst_total, addr: d.dst_ptr});
      end
    end
    expect_dst(mem, EXP_OLD, EXP_OLD);
  endfunction

  function bit lists_read();
    return (d.ctrl.aad_sg && aad_total > 0) || (d.ctrl.src_sg && src_total > 0) ||
           (d.ctrl.dst_sg && dst_total > 0);
  endfunction

  // Reads one SG list of cnt entries; "" when its lengths add up to the total. The list
  // pointer is taken as 16-byte aligned and the entry addresses as AXI_ADDR_W bits wide (the
  // engine ignores pointer bits [3:0] and entry address bits above AXI_ADDR_W).
  static function string read_list(jice_mem_model mem, logic [63:0] ptr, int unsigned cnt,
                                   int unsigned total, string name, int unsigned addr_w,
                                   ref sg_t segs[$]);
    longint unsigned sum;
    sg_t e;
    segs = {};
    sum  = 0;
    for (int unsigned k = 0; k < cnt; k++) begin
      e = mem.read_sg({ptr[63:4], 4'h0} + 64'(16 * k));
      if (addr_w < 64) e.addr = e.addr & ((64'h1 << addr_w) - 64'h1);
      segs.push_back(e);
      sum += longint'(e.len);
    end
    if (sum != longint'(total)) begin
      return $sformatf("%s SG list adds up to %0d, not %0d", name, sum, total);
    end
    return "";
  endfunction

  // Reads the lists the job has (all of them, also past a mismatch, so that the segments
  // as far as they go are known); "" when every list adds up, else the first mismatch.
  function string read_lists(jice_mem_model mem);
    string why;
    string w;
    why        = "";
    lists_done = 1'b0;
    aad_segs   = {};
    src_segs   = {};
    dst_segs   = {};
    if (d.ctrl.aad_sg && aad_total > 0) begin
      w = read_list(mem, d.aad_ptr, int'(d.sgcnt.aad_cnt), aad_total, "AAD", cfg.axi_addr_w,
                    aad_segs);
      aad_bad = (w != "");
      if (why == "") why = w;
    end else begin
      aad_segs.push_back('{rsvd: '0, len: aad_total, addr: d.aad_ptr});
    end
    if (d.ctrl.src_sg && src_total > 0) begin
      w = read_list(mem, d.src_ptr, int'(d.sgcnt.src_cnt), src_total, "source", cfg.axi_addr_w,
                    src_segs);
      src_bad = (w != "");
      if (why == "") why = w;
    end else begin
      src_segs.push_back('{rsvd: '0, len: src_total, addr: d.src_ptr});
    end
    if (d.ctrl.dst_sg && dst_total > 0) begin
      w = read_list(mem, d.dst_ptr, int'(d.sgcnt.dst_cnt), dst_total, "destination", cfg.axi_addr_w,
                    dst_segs);
      dst_bad = (w != "");
      if (why == "") why = w;
    end else begin
      dst_segs.push_back('{rsvd: '0, len: dst_total, addr: d.dst_ptr});
    end
    lists_done = (why == "");
    return why;
  endfunction

  // Output of a job ended by an SG list error or mismatch: the output bytes the engine can
  // have produced (payload bytes whose input was gathered; the tag only when tag_may is set)
  // may or may not be written, along the destination segments as far as they go; the other
  // destination bytes keep their values.
  function void partial_output(jice_mem_model mem, bit tag_may);
    jice_exp_byte_t x;
    longint unsigned a;
    int unsigned n;
    int unsigned plen;
    read_inputs(mem);
    run_crypto();
    plen = int'(d.pld_len[23:0]);
    n    = 0;
    dst.delete();
    for (int unsigned o = 0; o < dst_total; o++) begin
      if (!dst_addr(o, a)) break;
      x.old    = mem.read_byte(a);
      x.is_tag = (o >= plen);
      x.value  = x.old;
      x.kind   = EXP_EXACT;
      if (!x.is_tag && o < out.size()) begin
        x.value = out[o];
        x.kind  = EXP_EITHER;
      end else if (x.is_tag && tag_may && inputs_whole() && o - plen < tag.size()) begin
        x.value = tag[o-plen];
        x.kind  = EXP_EITHER;
      end
      if (x.kind == EXP_EITHER) n++;
      dst[a] = x;
    end
    bw_min = 0;
    bw_max = n;
  endfunction

  // AAD and payload were gathered in full, so the computed tag is the job's tag.
  function bit inputs_whole();
    return aad.size() == aad_total && pld.size() == int'(d.pld_len[23:0]);
  endfunction

  // Bytes of a field gathered along its segments.
  static function bytes_t gather(jice_mem_model mem, sg_t segs[$], int unsigned total);
    bytes_t b;
    foreach (segs[k]) begin
      for (longint unsigned i = 0; i < longint'(segs[k].len) && b.size() < total; i++) begin
        b.push_back(mem.read_byte(segs[k].addr + i));
      end
    end
    return b;
  endfunction

  // Destination address of output byte o along the destination segments; 0 when the
  // segments end before it.
  function bit dst_addr(int unsigned o, output longint unsigned a);
    int unsigned seg;
    return dst_seg(o, a, seg);
  endfunction

  // Address and segment index of output byte o.
  function bit dst_seg(int unsigned o, output longint unsigned a, output int unsigned seg);
    longint unsigned base;
    base = 0;
    a    = 0;
    seg  = 0;
    foreach (dst_segs[k]) begin
      if (longint'(o) < base + longint'(dst_segs[k].len)) begin
        a   = dst_segs[k].addr + (longint'(o) - base);
        seg = k;
        return 1'b1;
      end
      base += longint'(dst_segs[k].len);
    end
    return 1'b0;
  endfunction

  function void read_inputs(jice_mem_model mem);
    bytes_t src;
    if (d.ctrl.iv_inline) begin
      for (int unsigned k = 0; k < int'(d.ctrl.iv_len); k++) iv.push_back(d.iv_field[8*k+:8]);
    end else begin
      iv = mem.read_bytes(d.iv_field[63:0], int'(d.ctrl.iv_len));
    end
    aad = gather(mem, aad_segs, aad_total);
    src = gather(mem, src_segs, src_total);
    pld = jice_bytes::head(src, int'(d.pld_len[23:0]));
    for (int unsigned k = pld.size(); k < src.size(); k++) etag.push_back(src[k]);
  endfunction

  function void run_crypto();
    if (xts) begin
      run_xts();
    end else if (enc) begin
      jice_gcm_ref::encrypt(ctx.key, ctx.state.key_size, iv, aad, pld, tag_len, out, tag);
    end else begin
      tag_match = jice_gcm_ref::decrypt(ctx.key, ctx.state.key_size, iv, aad, pld, etag, out);
      tag       = gcm_tag_of_ct();
    end
    crypto_done = 1'b1;
  endfunction

  // XTS output. The length rule passed at dispatch. A payload gathered only in part (an SG
  // list that does not add up) has output only for its whole blocks, less the last unit's
  // two stealing blocks, whose outputs need the whole unit: the engine can have written
  // those and no other output byte.
  function void run_xts();
    bytes_t      full;
    int unsigned plen;
    int unsigned cut;
    plen = int'(d.pld_len[23:0]);
    full = pld;
    while (full.size() < plen) full.push_back(8'h00);
    void'(jice_xts_ref::crypt(
        dir_e'(d.ctrl.dir),
        ctx.key,
        ctx.key2,
        ctx.state.key_size,
        jice_xts_ref::desc_tweak(
            d
        ),
        d.ctrl.du_size,
        full,
        out
    ));
    tag = {};
    if (pld.size() >= plen) return;
    cut = 16 * (pld.size() / 16);
    if ((plen % 16) != 0 && cut > 16 * (plen / 16 - 1)) cut = 16 * (plen / 16 - 1);
    while (out.size() > cut) void'(out.pop_back());
  endfunction

  // Decryption: the tag over the received ciphertext (the input payload).
  function bytes_t gcm_tag_of_ct();
    logic [31:0] w[$];
    logic [127:0] h;
    logic [127:0] t;
    bytes_t r;
    jice_aes_ref::expand_key(ctx.key, ctx.state.key_size, w);
    h = jice_aes_ref::cipher(w, '0);
    t = jice_gcm_ref::full_tag(w, h, iv, aad, pld);
    jice_bytes::put_blk(r, t, tag_len);
    return r;
  endfunction

  // Output stream of the job: payload, then the tag on encryption.
  function bytes_t dst_stream();
    bytes_t s;
    s = out;
    if (enc) foreach (tag[k]) s.push_back(tag[k]);
    return s;
  endfunction

  // Sets the expectation of every destination byte: payload bytes kp, tag bytes kt.
  function void expect_dst(jice_mem_model mem, jice_exp_kind_e kp, jice_exp_kind_e kt);
    bytes_t s;
    jice_exp_byte_t x;
    longint unsigned a;
    if (crypto_done) s = dst_stream();
    dst.delete();
    for (int unsigned o = 0; o < dst_total; o++) begin
      if (!dst_addr(o, a)) break;
      x.old    = mem.read_byte(a);
      x.value  = (o < s.size()) ? s[o] : x.old;
      x.is_tag = (o >= int'(d.pld_len[23:0]));
      x.kind   = x.is_tag ? kt : kp;
      if (x.kind == EXP_OLD) begin
        x.kind  = EXP_EXACT;
        x.value = x.old;
      end
      dst[a] = x;
    end
  endfunction

  // A job in flight during a flush of its queue may end ABORTED with any of its output
  // written or not.
  function void allow_abort();
    abort_ok = 1'b1;
    foreach (dst[a]) begin
      if (dst[a].kind == EXP_EXACT && dst[a].value != dst[a].old) dst[a].kind = EXP_EITHER;
    end
  endfunction

  // A CMAC job in flight during a zeroize of its context may end CTX_INVALID, phase NONE,
  // with no MAC written (BYTES 0), or run to its clean end ("CMAC descriptor (ALG 1)",
  // during the job): the MAC bytes may or may not be written.
  function void allow_kill();
    kill_ok = 1'b1;
    foreach (dst[a]) begin
      if (dst[a].kind == EXP_EXACT && dst[a].value != dst[a].old) dst[a].kind = EXP_EITHER;
    end
  endfunction

  // Phases at which this job makes a bus access (from a prediction without error).
  function void access_phases(ref phase_e ph[$]);
    ph = {};
    ph.push_back(PH_DESC);
    ph.push_back(PH_CPL_WR);
    if (malformed(d, cfg) || !ctx.valid || policy_reason(d, qid, ctx, cfg) != "") return;
    if (is_imp) begin
      ph.push_back(PH_BLOB);
      return;
    end
    if (is_cmac) begin
      if (d.ctrl.src_sg && src_total > 0) ph.push_back(PH_SG);
      if (status == ST_SG_MISMATCH) return;
      if (d.pld_len[23:0] != '0) ph.push_back(PH_PLD);
      if (!enc) ph.push_back(PH_ETAG);
      else ph.push_back(PH_TAG_WR);
      return;
    end
    if (lists_read()) ph.push_back(PH_SG);
    if (status == ST_SG_MISMATCH) return;
    if (!d.ctrl.iv_inline) ph.push_back(PH_IV);
    if (aad_total > 0) ph.push_back(PH_AAD);
    if (d.pld_len[23:0] != '0) ph.push_back(PH_PLD);
    if (!enc && !xts) ph.push_back(PH_ETAG);
    if (d.pld_len[23:0] != '0) ph.push_back(PH_DATA_WR);
    if (enc && !xts) ph.push_back(PH_TAG_WR);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Completion record and memory checks
  // ---------------------------------------------------------------------------------------
  function cpl_t cpl(bit phase_bit);
    cpl_t r;
    r               = '0;
    r.cookie        = d.cookie;
    r.status        = status;
    r.err_phase     = phase;
    r.qid           = 4'(qid);
    r.ctx           = d.ctrl.ctx;
    r.bytes_written = bw_max;
    r.phase         = phase_bit;
    return r;
  endfunction

  // 1 when a completion record read back matches the prediction; why says what differs.
  function bit check_cpl(cpl_t got, bit phase_bit, output string why);
    int unsigned lo;
    int unsigned hi;
    bit aborted;
    why     = "";
    aborted = abort_ok && got.status == ST_ABORTED;
    if (kill_ok && got.status == ST_CTX_INVALID && got.err_phase == PH_NONE) begin
      // Killed by a zeroize in flight: checked as an end with phase NONE and BYTES 0.
      aborted = 1'b1;
    end
    lo = aborted ? 0 : bw_min;
    hi = aborted ? ((got.status == ST_CTX_INVALID) ? 0 : dst_total) : bw_max;
    if (got.cookie != d.cookie) why = {why, $sformatf(" cookie %h", got.cookie)};
    if (got.status != status && !aborted) begin
      why = {why, $sformatf(" status %s, expected %s", got.status.name(), status.name())};
    end
    if (aborted && got.err_phase != PH_NONE) begin
      why = {
        why, $sformatf(" phase %s of %s, expected PH_NONE", got.err_phase.name(), got.status.name())
      };
    end
    if (got.err_phase != phase && !aborted) begin
      why = {why, $sformatf(" phase %s, expected %s", got.err_phase.name(), phase.name())};
    end
    if (got.qid != 4'(qid)) why = {why, $sformatf(" queue %0d, expected %0d", got.qid, qid)};
    if (got.ctx != d.ctrl.ctx) why = {why, $sformatf(" ctx %0d", got.ctx)};
    if (got.rsvd != '0) why = {why, " reserved bits set"};
    if (got.phase != phase_bit) why = {why, " phase bit"};
    if (got.bytes_written < lo || got.bytes_written > hi) begin
      why = {why, $sformatf(" bytes written %0d, expected %0d..%0d", got.bytes_written, lo, hi)};
    end
    return why == "";
  endfunction

  // Compares the destination bytes in mem with the prediction; appends one message per
  // differing byte (at most max_msgs) and returns the number of differing bytes.
  function int unsigned check_dst(jice_mem_model mem, ref string msgs[$],
                                  input int unsigned max_msgs = 8);
    int unsigned  n;
    byte unsigned got;
    n = 0;
    foreach (dst[a]) begin
      got = mem.read_byte(a);
      if (dst[a].kind == EXP_ANY) continue;
      if (got == dst[a].value) continue;
      if (dst[a].kind == EXP_EITHER && got == dst[a].old) continue;
      n++;
      if (n <= max_msgs) begin
        msgs.push_back($sformatf(
                       "destination byte %h: %02h, expected %02h%s",
                       a,
                       got,
                       dst[a].value,
                       (dst[a].kind == EXP_EITHER) ? $sformatf(
                           " or %02h", dst[a].old
                       ) : ""
                       ));
      end
    end
    return n;
  endfunction

endclass : jice_job_ref
