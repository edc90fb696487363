// jice_fmt_ctxq: job intake of the formatter: one context read per ST_OK job, policy
//           check, H powers into the GHASH job-slot RAM.
// Function: an accepted ST_OK job enters the job FIFO and the request-tag FIFO and loads
//           the context request register; answers pair with these jobs by order. An answer
//           pops the request tag, writes the H powers of a GCM job into the job-slot RAM
//           (hp_*, pass-through of the registered answer) and pushes the key (an import
//           and an XTS decryption: the inverse-cipher key; a CMAC job also L = H, an XTS
//           job also Key2 from the H-power word), key size and the policy result (usage,
//           direction, path, queue, key size) into the response FIFO. A job whose dispatch
//           status is not ST_OK reads no context: it is accepted only with no context read outstanding
//           and pushes a zero answer itself, so it never sees key bits. The head job leaves
//           with its answer. The response FIFO writes zeros into each word as it is popped,
//           so no key stays in its storage after its job has left.
// Latency:  job to context request 1 cycle; answer to head 1 cycle (FIFO write).
// Handshakes: job_i, ctx_req and head are valid/ready; ctx_rsp and hp_* have no ready.
//           job_ready_o depends on ctx_req_ready_i and job_i.status. The response FIFO is as
//           deep as the job FIFO and holds only answers of jobs in it, so it never overflows.
`include "jice_assert.svh"

module jice_fmt_ctxq
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter int unsigned       NUM_CTX    = 256,
    parameter int unsigned       NUM_QUEUES = 8,
    parameter int unsigned       JOB_SLOTS  = 16,
    parameter logic        [2:0] KS_MASK    = 3'b111,
    parameter int unsigned       DEPTH      = 2,
    parameter bit                XTS_EN     = 1'b0
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // look-aside jobs from the scheduler
    input  logic                  job_valid_i,
    output logic                  job_ready_o,
    input  job_t                  job_i,
    // context read
    output logic                  ctx_req_valid_o,
    input  logic                  ctx_req_ready_i,
    output logic     [ CTX_W-1:0] ctx_req_idx_o,
    input  logic                  ctx_rsp_valid_i,
    input  ctx_rsp_t              ctx_rsp_i,
    // H powers into the GHASH job-slot RAM
    output logic                  hp_we_o,
    output logic     [SLOT_W-1:0] hp_slot_o,
    output logic     [HPOW_W-1:0] hp_data_o,
    // head job with its context answer, to the J0 stage
    output logic                  head_valid_o,
    input  logic                  head_ready_i,
    output fmt_job_t              head_job_o,
    output fmt_ctx_t              head_ctx_o
);

  `JICE_STATIC_ASSERT(g_ctx_chk, (NUM_CTX >= 1) && (NUM_CTX <= MAX_CTX),
                      "jice_fmt_ctxq: NUM_CTX must be 1..MAX_CTX")
  `JICE_STATIC_ASSERT(g_queue_chk, (NUM_QUEUES >= 1) && (NUM_QUEUES <= MAX_QUEUES),
                      "jice_fmt_ctxq: NUM_QUEUES must be 1..MAX_QUEUES")
  `JICE_STATIC_ASSERT(g_slot_chk, (JOB_SLOTS >= 1) && (JOB_SLOTS <= MAX_SLOTS),
                      "jice_fmt_ctxq: JOB_SLOTS must be 1..MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_ks_chk,
                      KS_MASK[KS_MASK_128] || KS_MASK[KS_MASK_256] || KS_MASK[KS_MASK_192],
                      "jice_fmt_ctxq: KS_MASK selects no key size")
  `JICE_STATIC_ASSERT(g_depth_chk, DEPTH >= 1, "jice_fmt_ctxq: DEPTH must be at least 1")

  localparam int unsigned JOB_W = $bits(fmt_job_t);
  localparam int unsigned RTAG_W = $bits(fmt_rtag_t);
  localparam int unsigned CTXK_W = $bits(fmt_ctx_t);

  logic                   jobq_in_ready;
  logic                   jobq_out_valid;
  logic      [ JOB_W-1:0] jobq_out_data;
  logic                   rtag_in_ready;
  logic                   rtag_out_valid;
  logic      [RTAG_W-1:0] rtag_out_data;
  logic                   rspq_in_ready;
  logic                   rspq_out_valid;
  logic      [CTXK_W-1:0] rspq_out_data;
  logic                   req_free;
  logic                   job_accept;
  logic                   head_pop;
  logic                   req_valid_q;
  logic      [ CTX_W-1:0] req_idx_q;
  fmt_job_t               job_keep;
  fmt_rtag_t              rtag_in;
  fmt_rtag_t              rtag_head;
  fmt_ctx_t               rsp_keep;
  logic                   job_ok;
  logic                   pol_ok;
  logic                   usage_ok;
  logic                   no_read_out;  // no context read requested and unanswered
  logic                   local_push;  // zero answer of a job that reads no context
  fmt_ctx_t               rsp_in;
  logic                   rspq_pop;
  logic                   rtag_xts;  // the answer belongs to an XTS job (XTS_EN)
  logic                   rtag_xts_dec;  // an XTS decryption's answer

  // ---------------------------------------------------------------------------------------
  // Job accept and context request register
  // ---------------------------------------------------------------------------------------
  // A job that failed at dispatch (malformed, context invalid) may name a context out of
  // range, and its context may be under install or zeroize: it reads nothing. Its zero
  // answer enters the response FIFO at acceptance, which keeps the answers in job order
  // only when every earlier answer is in already; such jobs are rare, so they wait.
  assign job_ok = (job_i.status == ST_OK);
  assign req_free = !req_valid_q || ctx_req_ready_i;
  assign no_read_out = !rtag_out_valid && !req_valid_q;
  assign job_ready_o = jobq_in_ready && (job_ok ? (rtag_in_ready && req_free)
                                                : (no_read_out && rspq_in_ready));
  assign job_accept = job_valid_i && job_ready_o;
  assign local_push = job_accept && !job_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (job_accept && job_ok) begin
      req_valid_q <= 1'b1;
    end else if (ctx_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_accept && job_ok) begin
      req_idx_q <= job_i.ctx;
    end
  end

  assign ctx_req_valid_o = req_valid_q;
  assign ctx_req_idx_o   = req_idx_q;

  // ---------------------------------------------------------------------------------------
  // Job FIFO and request-tag FIFO
  // ---------------------------------------------------------------------------------------
  always_comb begin
    job_keep.alg       = job_i.alg;
    job_keep.slot      = job_i.slot;
    job_keep.qid       = job_i.qid;
    job_keep.ctx       = job_i.ctx;
    job_keep.dir       = job_i.dir;
    job_keep.iv_inline = job_i.iv_inline;
    job_keep.tag_len   = job_i.tag_len;
    job_keep.iv_len    = job_i.iv_len;
    job_keep.aad_len   = job_i.aad_len;
    job_keep.pld_len   = job_i.pld_len;
    job_keep.iv        = job_i.iv;
    job_keep.src_ptr   = job_i.src_ptr;
    job_keep.src_sg    = job_i.src_sg;
    job_keep.src_cnt   = job_i.src_cnt;
    job_keep.axprot    = job_i.axprot;
    job_keep.axcache   = job_i.axcache;
    job_keep.du_size   = XTS_EN ? job_i.du_size : DU_WHOLE;
    job_keep.status    = job_i.status;
  end

  always_comb begin
    rtag_in.alg  = job_i.alg;
    rtag_in.slot = job_i.slot;
    rtag_in.qid  = job_i.qid;
    rtag_in.dir  = job_i.dir;
    rtag_in.ok   = job_ok;
    rtag_in.idx  = job_i.ctx;
  end

  jice_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(DEPTH),
      .RAM  (1'b0)
  ) u_jobq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_accept),
      .in_ready_o (jobq_in_ready),
      .in_data_i  (job_keep),
      .out_valid_o(jobq_out_valid),
      .out_ready_i(head_pop),
      .out_data_o (jobq_out_data),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH(RTAG_W),
      .DEPTH(DEPTH),
      .RAM  (1'b0)
  ) u_rtagq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_accept && job_ok),
      .in_ready_o (rtag_in_ready),
      .in_data_i  (rtag_in),
      .out_valid_o(rtag_out_valid),
      .out_ready_i(ctx_rsp_valid_i),
      .out_data_o (rtag_out_data),
      .count_o    ()
  );

  assign rtag_head = fmt_rtag_t'(rtag_out_data);

  // ---------------------------------------------------------------------------------------
  // Context answer: policy check, H powers, response FIFO
  // ---------------------------------------------------------------------------------------
  // Usage rule: a job's algorithm needs its context's usage (a KEK serves imports only, an
  // import takes only a KEK); a reserved algorithm never passes (the scheduler ends it as
  // malformed already). An import has DIR_DEC, so the direction bit checked is allow_dec.
  always_comb begin
    case (rtag_head.alg)
      ALG_GCM:                       usage_ok = (ctx_rsp_i.state.usage == USE_GCM);
      ALG_CMAC:                      usage_ok = (ctx_rsp_i.state.usage == USE_CMAC);
      ALG_XTS:                       usage_ok = (ctx_rsp_i.state.usage == USE_XTS);
      ALG_KW_IMPORT, ALG_KWP_IMPORT: usage_ok = (ctx_rsp_i.state.usage == USE_KEK);
      default:                       usage_ok = 1'b0;
    endcase
  end

  always_comb begin
    pol_ok = usage_ok && ctx_rsp_i.state.policy.allow_la &&
             ((rtag_head.dir == DIR_DEC) ? ctx_rsp_i.state.policy.allow_dec
                                         : ctx_rsp_i.state.policy.allow_enc) &&
             ctx_rsp_i.state.policy.allow_queue[rtag_head.qid] &&
             jice_aes_pkg::ks_supported(ctx_rsp_i.state.key_size, KS_MASK);
  end

  // The tokens of an import and of an XTS decryption run the inverse cipher: their key word
  // is the inverse-cipher key (the KEK's, Key1's); the other key word of the answer is not
  // kept. A CMAC job keeps L = E(K, 0^128), the context's H, for its subkey; an XTS job
  // keeps Key2, which an XTS context holds in its H-power word (bits [255:0], the layout of
  // a key), for its tweaks; no other job keeps a word of that array.
  assign rtag_xts = XTS_EN && (rtag_head.alg == ALG_XTS);
  assign rtag_xts_dec = rtag_xts && (rtag_head.dir == DIR_DEC);

  always_comb begin
    rsp_keep.aux = '0;
    if (rtag_head.alg == ALG_CMAC) begin
      rsp_keep.aux = {ctx_rsp_i.hpow[BLK_W-1:0], {BLK_W{1'b0}}};
    end else if (rtag_xts) begin
      rsp_keep.aux = ctx_rsp_i.hpow[KEY_W-1:0];
    end
    rsp_keep.key = (alg_import(rtag_head.alg) || rtag_xts_dec) ? ctx_rsp_i.ikey : ctx_rsp_i.key;
    rsp_keep.key_size = ctx_rsp_i.state.key_size;
    rsp_keep.pol_ok = pol_ok;
  end

  // The zero answer of a job that reads no context: the J0 stage makes it a NULL job from
  // its dispatch status and never uses key or policy.
  always_comb begin
    rsp_in = rsp_keep;
    if (local_push) begin
      rsp_in = '0;
    end
  end

  // Only a GCM job writes its H powers: a chain job has no GHASH token (no LEN or NULL
  // would clear the entry), and a KEK's H must not stay in the job-slot RAM.
  assign hp_we_o   = ctx_rsp_valid_i && (rtag_head.alg == ALG_GCM);
  assign hp_slot_o = rtag_head.slot;
  assign hp_data_o = ctx_rsp_i.hpow;

  jice_fifo #(
      .WIDTH(CTXK_W),
      .DEPTH(DEPTH),
      .RAM(1'b0),
      .CLEAR_ON_POP(1'b1)
  ) u_rspq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ctx_rsp_valid_i || local_push),
      .in_ready_o (rspq_in_ready),
      .in_data_i  (rsp_in),
      .out_valid_o(rspq_out_valid),
      .out_ready_i(rspq_pop),
      .out_data_o (rspq_out_data),
      .count_o    ()
  );

  // Fields of the answer that the look-aside channel does not use (MACsec state, XPN SSCI
  // and salt, has_key: the scheduler's context-valid check covers an empty context).
  logic unused_rsp;
  assign unused_rsp = ^{ctx_rsp_i.state.rsvd, ctx_rsp_i.state.replay_en, ctx_rsp_i.state.has_key,
                        ctx_rsp_i.state.policy.rsvd, ctx_rsp_i.state.policy.allow_il,
                        ctx_rsp_i.state.replay_win, ctx_rsp_i.state.rx_next_pn,
                        ctx_rsp_i.state.pn_thresh, ctx_rsp_i.state.tx_pn, ctx_rsp_i.state.sci,
                        ctx_rsp_i.state.xpn, ctx_rsp_i.salt};

  // Job fields of the read and write DMA, not of the formatter.
  logic unused_job;
  assign unused_job = ^{job_i.aad_sg, job_i.dst_sg, job_i.irq, job_i.aad_cnt,
                        job_i.dst_cnt, job_i.iv_ptr, job_i.aad_ptr,
                        job_i.dst_ptr, XTS_EN ? 2'b00 : job_i.du_size};

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = ^{ctx_rsp_i.ctx, rtag_head.idx, rtag_head.ok, jobq_out_valid};

  // ---------------------------------------------------------------------------------------
  // Head: the oldest job once its answer is there
  // ---------------------------------------------------------------------------------------
  assign head_valid_o = rspq_out_valid;
  assign head_pop = head_valid_o && head_ready_i;
  assign rspq_pop = head_pop;

  assign head_job_o = fmt_job_t'(jobq_out_data);
  assign head_ctx_o = fmt_ctx_t'(rspq_out_data);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(job_valid_known_a, job_valid_i)
  `JICE_ASSERT_KNOWN(rsp_valid_known_a, ctx_rsp_valid_i)
  `JICE_ASSERT_HS(job_hs, job_valid_i, job_ready_o, job_i)
  `JICE_ASSERT_HS(ctx_req_hs, ctx_req_valid_o, ctx_req_ready_i, ctx_req_idx_o)
  `JICE_ASSERT_HS(head_hs, head_valid_o, head_ready_i, {head_job_o, head_ctx_o})
  // A look-aside job uses a look-aside slot; an ST_OK job names a context in range and a
  // queue of the configuration.
  `JICE_ASSERT(job_slot_a, job_valid_i |-> (32'(job_i.slot) < JOB_SLOTS))
  `JICE_ASSERT(job_ctx_a, job_valid_i && job_ok |-> (32'(job_i.ctx) < NUM_CTX))
  `JICE_ASSERT(job_qid_a, job_valid_i && job_ok |-> (32'(job_i.qid) < NUM_QUEUES))
  // Every answer belongs to an outstanding request and is the context requested.
  `JICE_ASSERT(rsp_req_a, ctx_rsp_valid_i |-> rtag_out_valid)
  `JICE_ASSERT(rsp_idx_a, ctx_rsp_valid_i |-> (ctx_rsp_i.ctx == rtag_head.idx))
  `JICE_ASSERT(rsp_room_a, ctx_rsp_valid_i |-> rspq_in_ready)
  // Only ST_OK jobs read a context; a zero answer never meets a context answer.
  `JICE_ASSERT(rsp_ok_a, ctx_rsp_valid_i |-> rtag_head.ok)
  `JICE_ASSERT(local_alone_a, local_push |-> !ctx_rsp_valid_i && !rtag_out_valid)
  // An answer never waits without its job.
  `JICE_ASSERT(rsp_job_a, rspq_out_valid |-> jobq_out_valid)
  // The usage rule on every policy check; no H-power write for a job other than GCM.
  `JICE_ASSERT(usage_rule_a, ctx_rsp_valid_i && pol_ok |-> usage_ok)
  `JICE_ASSERT(hp_gcm_a, hp_we_o |-> (rtag_head.alg == ALG_GCM))
  `JICE_ASSERT(imp_usage_a, ctx_rsp_valid_i && alg_import(rtag_head.alg
                            ) && (ctx_rsp_i.state.usage != USE_KEK) |-> !pol_ok)
  // L is kept only for a CMAC job, Key2 only for an XTS job.
  `JICE_ASSERT(aux_cmac_a,
               ctx_rsp_valid_i && (rtag_head.alg != ALG_CMAC) && !rtag_xts |-> (rsp_keep.aux == '0))
  // An XTS job keeps Key2 and, on decryption, Key1's inverse-cipher key.
  `JICE_ASSERT(xts_key2_a,
               ctx_rsp_valid_i && rtag_xts |-> (rsp_keep.aux == ctx_rsp_i.hpow[KEY_W-1:0]))
  `JICE_ASSERT(xts_ikey_a, ctx_rsp_valid_i && rtag_xts_dec |-> (rsp_keep.key == ctx_rsp_i.ikey))
  `JICE_ASSERT(kek_usage_a, ctx_rsp_valid_i && !alg_import(rtag_head.alg
                            ) && (ctx_rsp_i.state.usage == USE_KEK) |-> !pol_ok)

endmodule : jice_fmt_ctxq
