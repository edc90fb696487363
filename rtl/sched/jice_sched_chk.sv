// jice_sched_chk: descriptor checks and parse of the queue scheduler.
// Function: registers the prefetch RAM output, evaluates the descriptor checks of the
//           specification (reserved bits, the algorithm and its enable, tag length, IV
//           length, inline IV over 16 bytes, context out of range, SG flag with count 0 and
//           a non-zero total, pointer bits at or above AXI_ADDR_W; for a key import the
//           import checks: fields that must be zero, target, key size, usage, XPN, SSCI and
//           the blob length of the table; for CMAC its checks: no IV, AAD or destination
//           list, MAC length 4..16, no destination on verify; for XTS its checks: inline
//           16-byte tweak, no tag or AAD, DU_SIZE not reserved, every data unit at least 16
//           bytes), parses the descriptor into a job_t (inline IV in internal block order,
//           an XTS job's data-unit size; an import's attributes as they are), and sets the
//           status:
//           ST_DESC_MALFORMED, else ST_CTX_INVALID when the context was not valid at the
//           take, else ST_OK. A job that fails carries zero lengths, zero SG counts and no
//           SG flags.
// Latency:  take in cycle t (take_i with its slot, queue and attributes), descriptor on
//           desc_i in t+1, registered; checks registered in t+2; job_valid_o in t+3.
//           Fully pipelined, one job per cycle.
// Handshakes: none (no backpressure; the job table and job RAM take every job).
module jice_sched_chk
  import jice_pkg::*;
#(
    parameter  int unsigned       NUM_QUEUES = 8,
    parameter  int unsigned       JOB_SLOTS  = 16,
    parameter  int unsigned       NUM_CTX    = 256,
    parameter  int unsigned       AXI_ADDR_W = 40,
    parameter  logic        [2:0] KS_MASK    = 3'b111,              // key sizes built
    parameter  bit                KWRAP_EN   = 1'b1,
    parameter  bit                CMAC_EN    = 1'b0,
    parameter  bit                XTS_EN     = 1'b0,
    localparam int unsigned       QIDX_W     = $clog2(NUM_QUEUES),
    localparam int unsigned       SIDX_W     = $clog2(JOB_SLOTS)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // take (cycle t)
    input  logic               take_i,
    input  logic  [SIDX_W-1:0] take_slot_i,
    input  logic  [QIDX_W-1:0] take_qid_i,
    input  logic               take_ctx_ok_i,
    input  logic  [       2:0] take_axprot_i,
    input  logic  [       3:0] take_axcache_i,
    // descriptor (cycle t+1, prefetch RAM output)
    input  desc_t              desc_i,
    // parsed job (cycle t+3)
    output logic               job_valid_o,
    output job_t               job_o,
    output logic  [      63:0] job_cookie_o
);

  `include "jice_assert.svh"

  localparam int unsigned MAX_INLINE_IV = 16;  // bytes of an inline IV
  localparam int unsigned MAX_IV_LEN = 64;  // bytes
  localparam int unsigned RSVD_LEN_W = 8;  // reserved top byte of AADLEN and PLDLEN
  localparam logic [3:0] KS_OK = {1'b0, KS_MASK};  // key size code 3 is never valid
  localparam logic [PTR_W-1:0] PTR_HI_MASK = (AXI_ADDR_W >= PTR_W) ? '0
                                             : ~((PTR_W'(1) << AXI_ADDR_W) - PTR_W'(1));

  `JICE_STATIC_ASSERT(g_chk_addr, AXI_ADDR_W >= 32 && AXI_ADDR_W <= PTR_W,
                      "jice_sched_chk: AXI_ADDR_W must be 32..64")
  `JICE_STATIC_ASSERT(g_chk_ctx, NUM_CTX >= 2 && NUM_CTX <= MAX_CTX,
                      "jice_sched_chk: NUM_CTX must be 2..MAX_CTX")
  `JICE_STATIC_ASSERT(g_chk_slots, JOB_SLOTS >= 2 && JOB_SLOTS <= MAX_SLOTS,
                      "jice_sched_chk: JOB_SLOTS must be 2..MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_chk_ks, KS_MASK != '0, "jice_sched_chk: KS_MASK must name a key size")

  // Check flags of one descriptor.
  typedef struct packed {
    logic alg;      // ALG reserved or not enabled, DU_SIZE set outside XTS
    logic imp;      // a key import check failed (pointer and context checks apart)
    logic cm;       // a CMAC check failed (pointer, SG and context checks apart)
    logic xts;      // an XTS check failed (pointer, SG and context checks apart)
    logic rsvd;     // a reserved bit set
    logic tag_len;  // tag length not allowed
    logic iv_len;   // IV length 0 or above 64
    logic iv_inl;   // inline IV above 16 bytes
    logic ctx;      // context at or above NUM_CTX
    logic sg;       // SG flag with count 0 and a non-zero total
    logic ptr;      // pointer in use with bits at or above AXI_ADDR_W
  } chk_flags_t;

  // stage R: take attributes, waiting for the RAM output
  logic                    r_valid_q;
  logic       [SIDX_W-1:0] r_slot_q;
  logic       [QIDX_W-1:0] r_qid_q;
  logic                    r_ctx_ok_q;
  logic       [       2:0] r_prot_q;
  logic       [       3:0] r_cache_q;
  // stage D: registered descriptor
  logic                    d_valid_q;
  desc_t                   d_desc_q;
  logic       [SIDX_W-1:0] d_slot_q;
  logic       [QIDX_W-1:0] d_qid_q;
  logic                    d_ctx_ok_q;
  logic       [       2:0] d_prot_q;
  logic       [       3:0] d_cache_q;
  // stage C: check flags and parsed job
  logic                    c_valid_q;
  chk_flags_t              c_flags_q;
  chk_flags_t              c_flags_d;
  logic                    c_ctx_ok_q;
  job_t                    c_job_q;
  job_t                    c_job_d;
  logic       [      63:0] c_cookie_q;
  // stage C decode
  logic                    aad_nz;
  logic                    pld_nz;
  logic                    src_nz;
  logic                    dst_nz;
  logic                    malformed;
  status_e                 status;
  logic                    is_imp;  // ALG 3 or 4 (with KWRAP_EN)
  logic                    is_cm;  // ALG 1 (with CMAC_EN)
  logic                    cm_bad;
  logic                    is_xts;  // ALG 2 (with XTS_EN)
  logic                    xts_bad;
  logic                    gcm_fields;  // the GCM IV and tag checks apply
  imp_attr_t               attr;
  logic                    imp_bad;

  // Blob length of an import by ALG (KWP), key size, usage and XPN ("Key import
  // descriptor", table of blob lengths): bit 7 clear where the table does not allow one.
  function automatic logic [7:0] blob_len(logic kwp, logic [1:0] ks, logic [1:0] usage, logic xpn);
    logic [7:0] r;
    r = 8'd0;
    if (usage == USE_XTS) begin
      if (ks == KS_128) r = 8'h80 | 8'd40;
      if (ks == KS_256) r = 8'h80 | 8'd72;
    end else if (xpn) begin
      if (kwp && (ks == KS_128)) r = 8'h80 | 8'd40;
      if (kwp && (ks == KS_192)) r = 8'h80 | 8'd48;
      if (kwp && (ks == KS_256)) r = 8'h80 | 8'd56;
    end else begin
      if (ks == KS_128) r = 8'h80 | 8'd24;
      if (ks == KS_192) r = 8'h80 | 8'd32;
      if (ks == KS_256) r = 8'h80 | 8'd40;
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stage D logic: check flags. Field totals need no add: TAG_LEN is non-zero for every
  // allowed length, and a disallowed one fails the tag check on its own.
  // ---------------------------------------------------------------------------------------
  function automatic logic ptr_hi(logic [PTR_W-1:0] p);
    return |(p & PTR_HI_MASK);
  endfunction

  always_comb begin : p_totals
    aad_nz = |d_desc_q.aad_len[LEN_W-1:0];
    pld_nz = |d_desc_q.pld_len[LEN_W-1:0];
    src_nz = pld_nz || (d_desc_q.ctrl.dir && (d_desc_q.ctrl.tag_len != '0));
    dst_nz = pld_nz || (!d_desc_q.ctrl.dir && (d_desc_q.ctrl.tag_len != '0));
  end

  // ALG: reserved values and algorithms the configuration lacks; DU_SIZE belongs to XTS.
  function automatic logic alg_bad(logic [2:0] alg, logic [1:0] du);
    logic bad;
    case (alg)
      ALG_GCM:        bad = 1'b0;
      ALG_CMAC:       bad = !CMAC_EN;
      ALG_XTS:        bad = !XTS_EN || (du == 2'd3);
      ALG_KW_IMPORT:  bad = !KWRAP_EN;
      ALG_KWP_IMPORT: bad = !KWRAP_EN;
      default:        bad = 1'b1;
    endcase
    return bad || ((alg != ALG_XTS) && (du != DU_WHOLE));
  endfunction

  assign is_imp = KWRAP_EN && ((d_desc_q.ctrl.alg == ALG_KW_IMPORT) ||
                               (d_desc_q.ctrl.alg == ALG_KWP_IMPORT));
  assign is_cm = CMAC_EN && (d_desc_q.ctrl.alg == ALG_CMAC);
  assign is_xts = XTS_EN && (d_desc_q.ctrl.alg == ALG_XTS);
  assign gcm_fields = !is_imp && !is_cm && !is_xts;
  assign attr = imp_attr_t'(d_desc_q.iv_field);

  // CMAC checks ("CMAC descriptor"): no IV, AAD or destination list; the MAC length 4 .. 16;
  // no destination on verify. Compares with constants, no add.
  always_comb begin : p_cm_checks
    cm_bad = d_desc_q.ctrl.iv_inline || d_desc_q.ctrl.aad_sg || d_desc_q.ctrl.dst_sg
             || (d_desc_q.ctrl.iv_len != '0) || aad_nz || (d_desc_q.sgcnt.aad_cnt != '0)
             || (d_desc_q.sgcnt.dst_cnt != '0) || (d_desc_q.iv_field != '0)
             || (d_desc_q.aad_ptr != '0)
             || (d_desc_q.ctrl.tag_len < TAGLEN_W'(4)) || (d_desc_q.ctrl.tag_len > TAGLEN_W'(16))
             || (d_desc_q.ctrl.dir && (d_desc_q.dst_ptr != '0));
  end

  // XTS checks ("XTS descriptor (ALG 2)"): the tweak inline (IV_LEN 16), no AAD, AAD list or
  // tag; PLDLEN at least 16, and a last data unit of 512 bytes or 4 KiB units at least 16
  // bytes long (PLDLEN[8:0] or PLDLEN[11:0] not in 1 .. 15). DU_SIZE 3 is an ALG check.
  // Compares of fields with constants, no add.
  always_comb begin : p_xts_checks
    logic pld_tail;  // PLDLEN[3:0] not zero: the last unit is not a multiple of 16 bytes
    pld_tail = d_desc_q.pld_len[3:0] != '0;
    xts_bad = !d_desc_q.ctrl.iv_inline || d_desc_q.ctrl.aad_sg || (d_desc_q.ctrl.tag_len != '0)
              || aad_nz || (d_desc_q.sgcnt.aad_cnt != '0) || (d_desc_q.aad_ptr != '0)
              || (32'(d_desc_q.ctrl.iv_len) != BLK_BYTES)
              || (d_desc_q.pld_len[LEN_W-1:4] == '0)
              || ((d_desc_q.ctrl.du_size == DU_512) && (d_desc_q.pld_len[8:4] == '0) && pld_tail)
              || ((d_desc_q.ctrl.du_size == DU_4K) && (d_desc_q.pld_len[11:4] == '0) && pld_tail);
  end

  // Import checks: every field a key import leaves zero, the target (not the KEK, below
  // NUM_CTX), the key size, the usage with its enable and key size, XPN only with GCM, the
  // SSCI only with XPN, and the blob length of the table. Compares with constants, no add.
  always_comb begin : p_imp_checks
    logic [7:0] blen;
    blen = blob_len(d_desc_q.ctrl.alg == ALG_KWP_IMPORT, attr.key_size, attr.usage, attr.xpn);
    imp_bad = !d_desc_q.ctrl.dir || d_desc_q.ctrl.iv_inline || d_desc_q.ctrl.aad_sg
              || d_desc_q.ctrl.src_sg || d_desc_q.ctrl.dst_sg || (d_desc_q.ctrl.tag_len != '0)
              || (d_desc_q.ctrl.iv_len != '0) || (d_desc_q.sgcnt != '0) || aad_nz
              || (d_desc_q.aad_ptr != '0) || (d_desc_q.dst_ptr != '0) || (attr.rsvd != '0)
              || (attr.tgt_ctx == d_desc_q.ctrl.ctx) || (32'(attr.tgt_ctx) >= NUM_CTX)
              || !KS_OK[attr.key_size]
              || ((attr.usage == USE_XTS) && (attr.key_size == KS_192))
              || ((attr.usage == USE_CMAC) && !CMAC_EN) || ((attr.usage == USE_XTS) && !XTS_EN)
              || (attr.xpn && (attr.usage != USE_GCM)) || (!attr.xpn && (attr.ssci != '0))
              || !blen[7] || (d_desc_q.pld_len[LEN_W-1:0] != LEN_W'(blen[6:0]));
  end

  // The GCM field checks (tag length, IV length, inline IV, IV pointer) do not apply to an
  // import, whose IV field holds its attributes, nor to CMAC; their own checks replace them.
  // A CMAC job's source total is PLDLEN plus TAG_LEN on verify, its destination total
  // TAG_LEN on generate, as the GCM totals give (a CMAC verify has no destination).
  always_comb begin : p_checks
    desc_sgcnt_t sgc;
    sgc = d_desc_q.sgcnt;
    c_flags_d.alg = alg_bad(d_desc_q.ctrl.alg, d_desc_q.ctrl.du_size);
    c_flags_d.imp = is_imp && imp_bad;
    c_flags_d.cm = is_cm && cm_bad;
    c_flags_d.xts = is_xts && xts_bad;
    c_flags_d.rsvd    = d_desc_q.ctrl.rsvd23 || (|sgc.rsvd)
                        || (|d_desc_q.aad_len[31:32-RSVD_LEN_W])
                        || (|d_desc_q.pld_len[31:32-RSVD_LEN_W])
                        || (!d_desc_q.ctrl.iv_inline && (|d_desc_q.iv_field[BLK_W-1:PTR_W]));
    c_flags_d.tag_len = gcm_fields && !tag_len_ok(d_desc_q.ctrl.tag_len);
    c_flags_d.iv_len  = gcm_fields && ((d_desc_q.ctrl.iv_len == '0)
                                       || (32'(d_desc_q.ctrl.iv_len) > MAX_IV_LEN));
    c_flags_d.iv_inl  = gcm_fields && d_desc_q.ctrl.iv_inline
                        && (32'(d_desc_q.ctrl.iv_len) > MAX_INLINE_IV);
    c_flags_d.ctx = 32'(d_desc_q.ctrl.ctx) >= NUM_CTX;
    c_flags_d.sg      = (d_desc_q.ctrl.aad_sg && (sgc.aad_cnt == '0) && aad_nz)
                        || (d_desc_q.ctrl.src_sg && (sgc.src_cnt == '0) && src_nz)
                        || (d_desc_q.ctrl.dst_sg && (sgc.dst_cnt == '0) && dst_nz);
    c_flags_d.ptr = (gcm_fields && !d_desc_q.ctrl.iv_inline && ptr_hi(d_desc_q.iv_field[PTR_W-1:0]))
        || (aad_nz && ptr_hi(d_desc_q.aad_ptr)) || (src_nz && ptr_hi(d_desc_q.src_ptr)) ||
        (dst_nz && ptr_hi(d_desc_q.dst_ptr));
  end

  // ---------------------------------------------------------------------------------------
  // Stage D logic: parse. Inline IV byte k (field bits [8k+7:8k]) goes to job bits
  // [127-8k -: 8]; bytes at or beyond iv_len are zero.
  // ---------------------------------------------------------------------------------------
  always_comb begin : p_parse
    c_job_d           = '0;
    c_job_d.alg       = alg_e'(d_desc_q.ctrl.alg);
    c_job_d.du_size   = is_xts ? du_size_e'(d_desc_q.ctrl.du_size) : DU_WHOLE;
    c_job_d.slot      = SLOT_W'(d_slot_q);
    c_job_d.qid       = QUEUE_W'(d_qid_q);
    c_job_d.ctx       = d_desc_q.ctrl.ctx;
    c_job_d.dir       = dir_e'(d_desc_q.ctrl.dir);
    c_job_d.iv_inline = d_desc_q.ctrl.iv_inline;
    c_job_d.aad_sg    = d_desc_q.ctrl.aad_sg;
    c_job_d.src_sg    = d_desc_q.ctrl.src_sg;
    c_job_d.dst_sg    = d_desc_q.ctrl.dst_sg;
    c_job_d.irq       = d_desc_q.ctrl.irq;
    c_job_d.tag_len   = d_desc_q.ctrl.tag_len;
    c_job_d.iv_len    = d_desc_q.ctrl.iv_len;
    c_job_d.aad_cnt   = d_desc_q.sgcnt.aad_cnt;
    c_job_d.src_cnt   = d_desc_q.sgcnt.src_cnt;
    c_job_d.dst_cnt   = d_desc_q.sgcnt.dst_cnt;
    c_job_d.aad_len   = d_desc_q.aad_len[LEN_W-1:0];
    c_job_d.pld_len   = d_desc_q.pld_len[LEN_W-1:0];
    for (int unsigned k = 0; k < BLK_BYTES; k++) begin
      if (d_desc_q.ctrl.iv_inline && (32'(d_desc_q.ctrl.iv_len) > k)) begin
        c_job_d.iv[BLK_W-1-8*k-:8] = d_desc_q.iv_field[8*k+:8];
      end
    end
    c_job_d.iv_ptr = d_desc_q.ctrl.iv_inline ? '0 : d_desc_q.iv_field[PTR_W-1:0];
    // A key import: its attributes (byte 24 in bits [7:0]) in iv, no IV pointer; the blob
    // pointer and length are the source pointer and the payload length.
    if (is_imp) begin
      c_job_d.iv     = d_desc_q.iv_field;
      c_job_d.iv_ptr = '0;
    end
    c_job_d.aad_ptr = d_desc_q.aad_ptr;
    c_job_d.src_ptr = d_desc_q.src_ptr;
    c_job_d.dst_ptr = d_desc_q.dst_ptr;
    c_job_d.axprot  = d_prot_q;
    c_job_d.axcache = d_cache_q;
    c_job_d.status  = ST_OK;
  end

  // ---------------------------------------------------------------------------------------
  // Stage C logic: status and the cleared fields of a failed job.
  // ---------------------------------------------------------------------------------------
  assign malformed = |c_flags_q;

  always_comb begin : p_status
    if (malformed) begin
      status = ST_DESC_MALFORMED;
    end else if (!c_ctx_ok_q) begin
      status = ST_CTX_INVALID;
    end else begin
      status = ST_OK;
    end
  end

  always_comb begin : p_job_out
    job_o        = c_job_q;
    job_o.status = status;
    if (status != ST_OK) begin
      job_o.aad_sg  = 1'b0;
      job_o.src_sg  = 1'b0;
      job_o.dst_sg  = 1'b0;
      job_o.aad_cnt = '0;
      job_o.src_cnt = '0;
      job_o.dst_cnt = '0;
      job_o.aad_len = '0;
      job_o.pld_len = '0;
    end
  end

  // Attribute fields without a check here: the policy (any value installs) and bytes 32..39,
  // which the reserved-bit check of the IV field covers.
  logic unused_attr;
  assign unused_attr  = ^{attr.policy, attr.rsvd_hi};

  assign job_valid_o  = c_valid_q;
  assign job_cookie_o = c_cookie_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_valid_regs
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      r_valid_q <= take_i;
      d_valid_q <= r_valid_q;
      c_valid_q <= d_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_r_regs
    if (take_i) begin
      r_slot_q   <= take_slot_i;
      r_qid_q    <= take_qid_i;
      r_ctx_ok_q <= take_ctx_ok_i;
      r_prot_q   <= take_axprot_i;
      r_cache_q  <= take_axcache_i;
    end
  end

  // The RAM output is registered before any logic.
  always_ff @(posedge clk_i) begin : p_d_regs
    if (r_valid_q) begin
      d_desc_q   <= desc_i;
      d_slot_q   <= r_slot_q;
      d_qid_q    <= r_qid_q;
      d_ctx_ok_q <= r_ctx_ok_q;
      d_prot_q   <= r_prot_q;
      d_cache_q  <= r_cache_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_c_regs
    if (d_valid_q) begin
      c_flags_q  <= c_flags_d;
      c_ctx_ok_q <= d_ctx_ok_q;
      c_job_q    <= c_job_d;
      c_cookie_q <= d_desc_q.cookie;
    end
  end

  // Assertions
  `JICE_ASSERT_KNOWN(a_job_known, job_valid_o ? job_o : '0)
  `JICE_ASSERT(a_ok_is_wellformed,
               job_valid_o && (job_o.status == ST_OK) && (job_o.alg == ALG_GCM) |-> tag_len_ok(
               job_o.tag_len) && (job_o.iv_len != '0) && (32'(job_o.ctx) < NUM_CTX))
`ifndef SYNTHESIS
  // Shape of a job that passed its checks (assertions only).
  logic job_ok;
  logic job_imp;
  logic imp_shape_ok;
  logic alg_ok;
  logic job_cm;
  logic cm_shape_ok;
  logic job_xts;

  assign job_ok = job_valid_o && (job_o.status == ST_OK);
  assign job_cm = (job_o.alg == ALG_CMAC);
  assign job_xts = (job_o.alg == ALG_XTS);
  assign cm_shape_ok = (job_o.tag_len >= TAGLEN_W'(4)) && (job_o.tag_len <= TAGLEN_W'(16))
                       && (job_o.iv_len == '0) && (job_o.aad_len == '0) && !job_o.iv_inline
                       && !job_o.aad_sg && !job_o.dst_sg && (job_o.iv == '0)
                       && ((job_o.dir == DIR_ENC) || (job_o.dst_ptr == '0));
  assign job_imp = (job_o.alg == ALG_KW_IMPORT) || (job_o.alg == ALG_KWP_IMPORT);
  assign imp_shape_ok = (job_o.dir == DIR_DEC) && (job_o.tag_len == '0) && (job_o.iv_len == '0)
                        && (job_o.aad_len == '0) && (job_o.dst_ptr == '0) && (job_o.iv_ptr == '0)
                        && (job_o.iv[CTX_W-1:0] != job_o.ctx) && (32'(job_o.ctx) < NUM_CTX);
  assign alg_ok = (((job_o.alg == ALG_GCM) || job_imp || (job_cm && CMAC_EN)) &&
                   (job_o.du_size == DU_WHOLE)) || (job_xts && XTS_EN);
`endif

  `JICE_ASSERT(a_ok_import, job_ok && job_imp |-> KWRAP_EN && imp_shape_ok)
  `JICE_ASSERT(a_ok_cmac, job_ok && job_cm |-> cm_shape_ok)
  `JICE_ASSERT(a_ok_alg, job_ok |-> alg_ok)
  // An XTS job passes only with XTS_EN; without it every XTS descriptor ends DESC_MALFORMED.
  if (XTS_EN) begin : g_xts_a
`ifndef SYNTHESIS
    logic xts_shape_ok;
    logic [LEN_W-1:0] xts_unit_tail;
    // An XTS job that passed: the 16-byte tweak inline, no tag or AAD, a data-unit size that
    // is not reserved, at least 16 bytes, and no last unit shorter than 16 bytes.
    always_comb begin
      case (job_o.du_size)
        DU_512:  xts_unit_tail = job_o.pld_len & LEN_W'(12'h1ff);
        DU_4K:   xts_unit_tail = job_o.pld_len & LEN_W'(12'hfff);
        default: xts_unit_tail = '0;
      endcase
    end
    assign xts_shape_ok = job_o.iv_inline && (32'(job_o.iv_len) == BLK_BYTES) &&
                        (job_o.tag_len == '0) && (job_o.aad_len == '0) && !job_o.aad_sg &&
                        (job_o.aad_cnt == '0) && (job_o.iv_ptr == '0) &&
                        (job_o.du_size != du_size_e'(2'd3)) && (32'(job_o.pld_len) >= 16) &&
                        ((xts_unit_tail == '0) || (32'(xts_unit_tail) >= 16));
`endif
    `JICE_ASSERT(a_ok_xts, job_ok && job_xts |-> xts_shape_ok)
    `JICE_COVER(c_xts_ok, job_valid_o && (job_o.status == ST_OK) && (job_o.alg == ALG_XTS))
    `JICE_COVER(c_xts_malformed, job_valid_o && (job_o.alg == ALG_XTS) && c_flags_q.xts)
  end else begin : g_no_xts_a
    `JICE_ASSERT(a_no_xts, job_valid_o && job_xts |-> (job_o.status == ST_DESC_MALFORMED))
  end
  `JICE_COVER(c_import_ok, job_valid_o && (job_o.status == ST_OK) && (job_o.alg != ALG_GCM))
  `JICE_COVER(c_cmac_ok, job_valid_o && (job_o.status == ST_OK) && (job_o.alg == ALG_CMAC))
  `JICE_COVER(c_malformed, job_valid_o && (job_o.status == ST_DESC_MALFORMED))
  `JICE_COVER(c_ctx_invalid, job_valid_o && (job_o.status == ST_CTX_INVALID))

endmodule : jice_sched_chk
