// jice_fmt: job formatter and token arbiter.
// Function: look-aside jobs and their field items become the token stream (jice_fmt_ctxq:
//           context read, usage and policy, H powers; jice_fmt_iv: J0; jice_fmt_la: tokens
//           of the current job, chain opens, XTS jobs; jice_fmt_chain: chain jobs, key
//           import, AES-CMAC and the XTS tweak chains, which the J0 stage opens). The
//           arbiter loads the output register, per cycle, with the inline token, else an
//           HKEY request, else the chain unit's candidate, else the look-aside candidate.
//           A token that writes an output-buffer entry (look-aside TEXT and last; inline
//           AAD, TEXT and last) takes a credit of its channel; a channel's first GHASH-bound
//           token held by the spacing rule (jice_fmt_gap) is replaced by a FILL.
// Latency:  one token per cycle; output register 1 cycle; field items through a skid (1).
// Handshakes: tok_o valid/ready from flops; job_i, fld_i, ctx_req, ivh, hkey, il_tok,
//           crd_req, imp_res and cres valid/ready; ctx_rsp, hp_*, credits, ret, crd items,
//           imp_done, kill, det_seen, cmac_set and abort_slot_i without ready. il_tok_ready_o and
//           hkey_ready_o depend on tok_ready_i; job_ready_o on ctx_req_ready_i and
//           job_i.status; abort_slot_i is registered before use.
`include "jice_assert.svh"

module jice_fmt
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter int unsigned       NUM_CTX       = 256,
    parameter int unsigned       NUM_QUEUES    = 8,
    parameter int unsigned       LANES         = 4,
    parameter int unsigned       JOB_SLOTS     = 16,
    parameter logic        [2:0] KS_MASK       = 3'b111,
    parameter int unsigned       LA_OBUF_DEPTH = 64,
    parameter int unsigned       IL_OBUF_DEPTH = 64,
    parameter int unsigned       CHAINS        = 16,
    parameter bit                KWRAP_EN      = 1'b1,
    parameter bit                CMAC_EN       = 1'b0,
    parameter bit                XTS_EN        = 1'b0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // look-aside jobs (sched) and their field items (rdma)
    input  logic                       job_valid_i,
    output logic                       job_ready_o,
    input  job_t                       job_i,
    input  logic                       fld_valid_i,
    output logic                       fld_ready_o,
    input  fld_item_t                  fld_i,
    input  logic       [MAX_SLOTS-1:0] abort_slot_i,
    // context read (one per job); response two or more cycles later, in request order
    output logic                       ctx_req_valid_o,
    input  logic                       ctx_req_ready_i,
    output logic       [    CTX_W-1:0] ctx_req_idx_o,
    input  logic                       ctx_rsp_valid_i,
    input  ctx_rsp_t                   ctx_rsp_i,
    // H powers of the job into the GHASH job-slot RAM
    output logic                       hp_we_o,
    output logic       [   SLOT_W-1:0] hp_slot_o,
    output logic       [   HPOW_W-1:0] hp_data_o,
    // IV hash (GHASH port)
    output logic                       ivh_valid_o,
    input  logic                       ivh_ready_i,
    output logic       [   SLOT_W-1:0] ivh_slot_o,
    output logic       [        127:0] ivh_data_o,
    output logic                       ivh_last_o,
    input  logic                       ivh_done_i,
    input  logic       [        127:0] ivh_j0_i,
    // HKEY requests of the H-power unit: E(K, 0^128), or a zero-key flush token
    input  logic                       hkey_valid_i,
    output logic                       hkey_ready_o,
    input  logic       [        255:0] hkey_key_i,
    input  key_size_e                  hkey_key_size_i,
    input  logic                       hkey_flush_i,
    // inline channel tokens (stream unit); strict priority
    input  logic                       il_tok_valid_i,
    output logic                       il_tok_ready_o,
    input  tok_t                       il_tok_i,
    // output buffer credits returned by the sequencers (pulse per freed entry)
    input  logic                       la_credit_i,
    input  logic                       il_credit_i,
    // token stream to the AES
    output logic                       tok_valid_o,
    input  logic                       tok_ready_i,
    output tok_t                       tok_o,
    // return path from the route stage (no backpressure)
    input  logic                       ret_valid_i,
    input  chain_ret_t                 ret_i,
    // reads tagged by chain (rdma)
    output logic                       crd_req_valid_o,
    input  logic                       crd_req_ready_i,
    output crd_req_t                   crd_req_o,
    input  logic                       crd_valid_i,
    input  crd_item_t                  crd_i,
    // import install (ctx key-load sequencer)
    output logic                       imp_res_valid_o,
    input  logic                       imp_res_ready_i,
    output imp_res_t                   imp_res_o,
    input  logic                       imp_done_i,
    input  logic                       imp_refused_i,
    // zeroize kill (ctx)
    input  logic                       kill_valid_i,
    input  logic                       kill_all_i,
    input  logic       [    CTX_W-1:0] kill_ctx_i,
    // results of chain jobs to the write DMA's detached intake
    input  logic       [MAX_SLOTS-1:0] det_seen_i,
    output logic                       cres_valid_o,
    input  logic                       cres_ready_i,
    output chain_res_t                 cres_o,
    // CMAC: direction, tag length and expected MAC to the tag unit (no backpressure)
    output logic                       cmac_set_valid_o,
    output tag_cmac_t                  cmac_set_o
);

  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 1) && (LANES <= MAX_LANES),
                      "jice_fmt: LANES must be 1..MAX_LANES")
  `JICE_STATIC_ASSERT(g_slots_chk, (JOB_SLOTS >= 1) && (JOB_SLOTS <= MAX_SLOTS),
                      "jice_fmt: JOB_SLOTS must be 1..MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_obuf_chk, (LA_OBUF_DEPTH >= 2) && (IL_OBUF_DEPTH >= 2),
                      "jice_fmt: output buffers need at least 2 entries")

  localparam int unsigned FLD_W = $bits(fld_item_t);

  // ---------------------------------------------------------------------------------------
  // Abort vector register: cuts the path from the scheduler into the current job's 32:1
  // slot select. One cycle later than the scheduler's bit is harmless: an abort only has to
  // end the job before its LEN token.
  // ---------------------------------------------------------------------------------------
  logic [MAX_SLOTS-1:0] abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q <= '0;
    end else begin
      abort_q <= abort_slot_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Field items: skid, then one owner per cycle (current job first, else the J0 stage)
  // ---------------------------------------------------------------------------------------
  logic                  head_valid;
  logic      [FLD_W-1:0] head_data;
  fld_item_t             head_item;
  logic                  head_take;
  logic                  la_fld_take;
  logic                  iv_fld_take;
  logic                  la_items_due;
  logic                  iv_fld_allow;  // the current job has no field item left

  jice_skid #(
      .WIDTH(FLD_W)
  ) u_fld_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fld_valid_i),
      .in_ready_o (fld_ready_o),
      .in_data_i  (fld_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_take),
      .out_data_o (head_data)
  );

  assign head_item = fld_item_t'(head_data);
  assign head_take    = la_fld_take || iv_fld_take;
  assign iv_fld_allow = !la_items_due;

  // ---------------------------------------------------------------------------------------
  // Job intake, J0 stage, look-aside token generator
  // ---------------------------------------------------------------------------------------
  logic      cq_valid;
  logic      cq_ready;
  fmt_job_t  cq_job;
  fmt_ctx_t  cq_ctx;
  logic      prep_valid;
  logic      prep_ready;
  fmt_prep_t prep;
  logic      la_credit_avail;
  logic      la_gap_ok;
  logic      la_cand_valid;
  tok_t      la_cand;
  logic      la_cand_credit;
  logic      la_take;

  jice_fmt_ctxq #(
      .NUM_CTX   (NUM_CTX),
      .NUM_QUEUES(NUM_QUEUES),
      .JOB_SLOTS (JOB_SLOTS),
      .KS_MASK   (KS_MASK),
      .DEPTH     (2),
      .XTS_EN    (XTS_EN)
  ) u_ctxq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_valid_i    (job_valid_i),
      .job_ready_o    (job_ready_o),
      .job_i          (job_i),
      .ctx_req_valid_o(ctx_req_valid_o),
      .ctx_req_ready_i(ctx_req_ready_i),
      .ctx_req_idx_o  (ctx_req_idx_o),
      .ctx_rsp_valid_i(ctx_rsp_valid_i),
      .ctx_rsp_i      (ctx_rsp_i),
      .hp_we_o        (hp_we_o),
      .hp_slot_o      (hp_slot_o),
      .hp_data_o      (hp_data_o),
      .head_valid_o   (cq_valid),
      .head_ready_i   (cq_ready),
      .head_job_o     (cq_job),
      .head_ctx_o     (cq_ctx)
  );

  logic                      copen_ready;
  logic       [ CHAIN_W-1:0] copen_chain;
  logic                      copen_valid;
  fmt_copen_t                copen;
  logic                      imp_nochain;
  logic                      ch_cand_valid;
  logic                      ch_cand_ready;
  tok_t                      ch_cand;
  // XTS: the J0 stage's chain open, the tweak buffers and the release of a job's chain
  logic                      xopen_ready;
  logic       [ CHAIN_W-1:0] xopen_chain;
  logic                      xopen_buf;
  logic                      xopen_valid;
  xopen_t                    xopen;
  logic       [XTW_BUFS-1:0] xtw_valid;
  logic       [   BLK_W-1:0] xtw           [XTW_BUFS];
  logic       [XTW_BUFS-1:0] xtw_pop;
  logic                      xrel_valid;
  logic                      xrel_buf;

  jice_fmt_iv #(
      .XTS_EN(XTS_EN)
  ) u_iv (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .head_valid_i (cq_valid),
      .head_ready_o (cq_ready),
      .head_job_i   (cq_job),
      .head_ctx_i   (cq_ctx),
      .fld_valid_i  (head_valid),
      .fld_i        (head_item),
      .fld_allow_i  (iv_fld_allow),
      .fld_take_o   (iv_fld_take),
      .ivh_valid_o  (ivh_valid_o),
      .ivh_ready_i  (ivh_ready_i),
      .ivh_slot_o   (ivh_slot_o),
      .ivh_data_o   (ivh_data_o),
      .ivh_last_o   (ivh_last_o),
      .ivh_done_i   (ivh_done_i),
      .ivh_j0_i     (ivh_j0_i),
      .prep_valid_o (prep_valid),
      .prep_ready_i (prep_ready),
      .prep_o       (prep),
      .xopen_ready_i(xopen_ready),
      .xopen_chain_i(xopen_chain),
      .xopen_buf_i  (xopen_buf),
      .xopen_valid_o(xopen_valid),
      .xopen_o      (xopen),
      .copen_valid_i(copen_valid)
  );


  jice_fmt_la #(
      .XTS_EN(XTS_EN)
  ) u_la (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .prep_valid_i  (prep_valid),
      .prep_ready_o  (prep_ready),
      .prep_i        (prep),
      .fld_valid_i   (head_valid),
      .fld_i         (head_item),
      .fld_take_o    (la_fld_take),
      .items_due_o   (la_items_due),
      .abort_i       (abort_q),
      .credit_avail_i(la_credit_avail),
      .gap_ok_i      (la_gap_ok),
      .cand_valid_o  (la_cand_valid),
      .cand_o        (la_cand),
      .cand_credit_o (la_cand_credit),
      .take_i        (la_take),
      .copen_ready_i (copen_ready),
      .copen_chain_i (copen_chain),
      .copen_valid_o (copen_valid),
      .copen_o       (copen),
      .imp_nochain_o (imp_nochain),
      .xtw_valid_i   (xtw_valid),
      .xtw_i         (xtw),
      .xtw_pop_o     (xtw_pop),
      .xrel_valid_o  (xrel_valid),
      .xrel_buf_o    (xrel_buf)
  );

  // ---------------------------------------------------------------------------------------
  // Chain unit: key import (with KWRAP_EN), AES-CMAC (with CMAC_EN) and the XTS tweak
  // chains (with XTS_EN); without all three no chain job or XTS job reaches the formatter
  // (the scheduler ends them as malformed) and the ports are tied off.
  // ---------------------------------------------------------------------------------------
  if (KWRAP_EN || CMAC_EN || XTS_EN) begin : g_chain
    jice_fmt_chain #(
        .CHAINS  (CHAINS),
        .KWRAP_EN(KWRAP_EN),
        .CMAC_EN (CMAC_EN),
        .XTS_EN  (XTS_EN)
    ) u_chain (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .copen_ready_o   (copen_ready),
        .copen_chain_o   (copen_chain),
        .copen_valid_i   (copen_valid),
        .copen_i         (copen),
        .imp_nochain_i   (imp_nochain),
        .abort_slot_i    (abort_q),
        .cand_valid_o    (ch_cand_valid),
        .cand_ready_i    (ch_cand_ready),
        .cand_o          (ch_cand),
        .ret_valid_i     (ret_valid_i),
        .ret_i           (ret_i),
        .crd_req_valid_o (crd_req_valid_o),
        .crd_req_ready_i (crd_req_ready_i),
        .crd_req_o       (crd_req_o),
        .crd_valid_i     (crd_valid_i),
        .crd_i           (crd_i),
        .imp_res_valid_o (imp_res_valid_o),
        .imp_res_ready_i (imp_res_ready_i),
        .imp_res_o       (imp_res_o),
        .imp_done_i      (imp_done_i),
        .imp_refused_i   (imp_refused_i),
        .kill_valid_i    (kill_valid_i),
        .kill_all_i      (kill_all_i),
        .kill_ctx_i      (kill_ctx_i),
        .det_seen_i      (det_seen_i),
        .cres_valid_o    (cres_valid_o),
        .cres_ready_i    (cres_ready_i),
        .cres_o          (cres_o),
        .cmac_set_valid_o(cmac_set_valid_o),
        .cmac_set_o      (cmac_set_o),
        .xopen_ready_o   (xopen_ready),
        .xopen_chain_o   (xopen_chain),
        .xopen_buf_o     (xopen_buf),
        .xopen_valid_i   (xopen_valid),
        .xopen_i         (xopen),
        .xtw_valid_o     (xtw_valid),
        .xtw_o           (xtw),
        .xtw_pop_i       (xtw_pop),
        .xrel_valid_i    (xrel_valid),
        .xrel_buf_i      (xrel_buf)
    );
  end else begin : g_no_chain
    assign copen_ready      = 1'b0;
    assign copen_chain      = '0;
    assign ch_cand_valid    = 1'b0;
    assign ch_cand          = '0;
    assign crd_req_valid_o  = 1'b0;
    assign crd_req_o        = '0;
    assign imp_res_valid_o  = 1'b0;
    assign imp_res_o        = '0;
    assign cres_valid_o     = 1'b0;
    assign cres_o           = '0;
    assign cmac_set_valid_o = 1'b0;
    assign cmac_set_o       = '0;
    assign xopen_ready      = 1'b0;
    assign xopen_chain      = '0;
    assign xopen_buf        = 1'b0;
    assign xtw_valid        = '0;
    for (genvar b = 0; b < XTW_BUFS; b++) begin : g_xtw_tie
      assign xtw[b] = '0;
    end

    logic unused_chain;
    assign unused_chain = ^{copen_valid, copen, imp_nochain, ch_cand_ready, ret_valid_i, ret_i,
                            crd_req_ready_i, crd_valid_i, crd_i, imp_res_ready_i, imp_done_i,
                            imp_refused_i, kill_valid_i, kill_all_i, kill_ctx_i, det_seen_i,
                            cres_ready_i, xopen_valid, xopen, xtw_pop, xrel_valid, xrel_buf};
  end

  // ---------------------------------------------------------------------------------------
  // Inline token: credit and spacing
  // ---------------------------------------------------------------------------------------
  logic il_gap_ok;
  logic il_credit_avail;
  logic il_hold;  // first token held by the spacing rule: a FILL goes instead
  logic il_needs_credit;
  logic il_ok;
  tok_t il_fill;

  assign il_hold         = il_tok_i.comp.first && !il_gap_ok;
  assign il_needs_credit = (il_tok_i.comp.kind inside {TOK_AAD, TOK_TEXT}) || il_tok_i.comp.last;
  assign il_ok           = il_tok_valid_i && (il_hold || !il_needs_credit || il_credit_avail);

  always_comb begin
    il_fill           = '0;
    il_fill.comp.kind = TOK_FILL;
    il_fill.comp.chan = CH_IL;
    il_fill.comp.slot = il_tok_i.comp.slot;
  end

  // ---------------------------------------------------------------------------------------
  // HKEY token
  // ---------------------------------------------------------------------------------------
  tok_t hkey_tok;

  always_comb begin
    hkey_tok              = '0;
    hkey_tok.key          = hkey_key_i;
    hkey_tok.key_size     = hkey_key_size_i;
    hkey_tok.comp.kind    = TOK_HKEY;
    hkey_tok.comp.chan    = CH_LA;
    hkey_tok.comp.data[0] = hkey_flush_i;
  end

  // ---------------------------------------------------------------------------------------
  // Token arbiter and output register
  // ---------------------------------------------------------------------------------------
  logic tok_valid_q;
  tok_t tok_q;
  tok_t tok_d;
  logic out_free;
  logic il_sel;
  logic hk_sel;
  logic ch_sel;
  logic la_sel;
  logic issue;
  logic la_last_issue;
  logic il_last_issue;
  logic la_first_issue;
  logic il_first_issue;

  assign out_free       = !tok_valid_q || tok_ready_i;
  assign il_sel         = out_free && il_ok;
  assign hk_sel         = out_free && !il_ok && hkey_valid_i;
  assign ch_sel         = out_free && !il_ok && !hkey_valid_i && ch_cand_valid;
  assign la_sel         = out_free && !il_ok && !hkey_valid_i && !ch_cand_valid && la_cand_valid;
  assign issue          = il_sel || hk_sel || ch_sel || la_sel;

  assign il_tok_ready_o = il_sel && !il_hold;
  assign hkey_ready_o   = hk_sel;
  assign ch_cand_ready  = ch_sel;
  assign la_take        = la_sel;

  // Only chain tokens and the look-aside XTS tokens (which set it themselves) run the
  // inverse cipher: the inline and HKEY tokens are forced forward.
  always_comb begin
    tok_d = la_cand;
    if (il_sel) begin
      tok_d = il_hold ? il_fill : il_tok_i;
    end else if (hk_sel) begin
      tok_d = hkey_tok;
    end else if (ch_sel) begin
      tok_d = ch_cand;
    end
    if (il_sel || hk_sel) begin
      tok_d.aes_dir = AES_FWD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tok_valid_q <= 1'b0;
    end else if (out_free) begin
      tok_valid_q <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      tok_q <= tok_d;
    end
  end

  assign tok_valid_o    = tok_valid_q;
  assign tok_o          = tok_q;

  // ---------------------------------------------------------------------------------------
  // Credits and spacing trackers
  // ---------------------------------------------------------------------------------------
  // The chain-end marker and the XTS end marker carry comp.last only to write the job-end
  // marker: their jobs open no GHASH slot, so they are no job end of the spacing rule (XTS
  // tokens are never GHASH-bound and carry no comp.first either).
  assign la_last_issue  = la_sel && la_cand.comp.last && !la_cand.comp.cend && !la_cand.comp.sres;
  assign il_last_issue  = il_sel && !il_hold && il_tok_i.comp.last;
  assign la_first_issue = la_sel && la_cand.comp.first;
  assign il_first_issue = il_sel && !il_hold && il_tok_i.comp.first;


  jice_credit #(
      .MAX(LA_OBUF_DEPTH)
  ) u_la_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (la_sel && la_cand_credit),
      .give_i (la_credit_i),
      .avail_o(la_credit_avail),
      .count_o()
  );

  jice_credit #(
      .MAX(IL_OBUF_DEPTH)
  ) u_il_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .take_i (il_sel && !il_hold && il_needs_credit),
      .give_i (il_credit_i),
      .avail_o(il_credit_avail),
      .count_o()
  );

  jice_fmt_gap #(
      .GAP(GH_JOB_GAP)
  ) u_la_gap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .issue_i (issue),
      .last_i  (la_last_issue),
      .first_i (la_first_issue),
      .gap_ok_o(la_gap_ok)
  );

  jice_fmt_gap #(
      .GAP(GH_JOB_GAP)
  ) u_il_gap (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .issue_i (issue),
      .last_i  (il_last_issue),
      .first_i (il_first_issue),
      .gap_ok_o(il_gap_ok)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(tok_valid_known_a, tok_valid_o)
  `JICE_ASSERT_KNOWN(tok_ready_known_a, tok_ready_i)
  `JICE_ASSERT_KNOWN(il_valid_known_a, il_tok_valid_i)
  `JICE_ASSERT_KNOWN(hkey_valid_known_a, hkey_valid_i)
  `JICE_ASSERT_KNOWN(credit_known_a, {la_credit_i, il_credit_i})
  `JICE_ASSERT_HS(tok_hs, tok_valid_o, tok_ready_i, tok_o)
  `JICE_ASSERT_HS(il_tok_hs, il_tok_valid_i, il_tok_ready_o, il_tok_i)
  `JICE_ASSERT_HS(hkey_hs, hkey_valid_i, hkey_ready_o, {hkey_key_i, hkey_key_size_i, hkey_flush_i})
  // One token per cycle, one field item per cycle.
  `JICE_ASSERT_ONEHOT0(one_sel_a, {il_sel, hk_sel, ch_sel, la_sel})
  // Only a chain token or an XTS token runs the inverse cipher; chain tokens take no credit.
  `JICE_ASSERT(aes_dir_a,
               tok_valid_o && !tok_o.comp.ret && !tok_o.comp.xts |-> (tok_o.aes_dir == AES_FWD))
  // XTS tokens: only with XTS_EN, never GHASH-bound, from the look-aside candidate; sres
  // only on a look-aside FILL with last.
  `JICE_ASSERT(xts_en_a, tok_valid_o |-> XTS_EN || (!tok_o.comp.xts && !tok_o.comp.sres))
  `JICE_ASSERT(xts_gh_a, issue && tok_d.comp.xts |-> la_sel && !tok_d.comp.first)
  `JICE_ASSERT(sres_a, issue && tok_d.comp.sres |-> la_sel && tok_d.comp.last)
  `JICE_ASSERT(sres_fill_a,
               issue && tok_d.comp.sres |-> (tok_d.comp.kind == TOK_FILL) && !tok_d.comp.cend)
  `JICE_ASSERT(ch_chan_a, ch_sel |-> (ch_cand.comp.chan == CH_LA) && !ch_cand.comp.last)
  `JICE_COVER(c_ch_wait_il, ch_cand_valid && il_sel)
  `JICE_ASSERT(one_item_a, !(la_fld_take && iv_fld_take))
  `JICE_ASSERT(item_valid_a, head_take |-> head_valid)
  // Inline tokens belong to the inline channel.
  `JICE_ASSERT(il_chan_a, il_tok_valid_i |-> (il_tok_i.comp.chan == CH_IL))
  `JICE_ASSERT(il_credit_a, il_sel && !il_hold && il_needs_credit |-> il_credit_avail)

`ifndef SYNTHESIS
  // Token order of look-aside jobs on the issued stream: a job starts with J0 or NULL;
  // then AAD, TEXT, LEN, TAG in that order; NULL ends a job at any point before LEN; the
  // slot stays the same; nothing follows the last token.
  function automatic logic [2:0] kind_rank(tok_kind_e k);
    case (k)
      TOK_J0:   return 3'd1;
      TOK_AAD:  return 3'd2;
      TOK_TEXT: return 3'd3;
      TOK_LEN:  return 3'd4;
      TOK_TAG:  return 3'd5;
      default:  return 3'd6;
    endcase
  endfunction

  logic                   la_job_tok;

  logic                   la_last_kind;  // a kind that may end a job
  logic                   la_in_job_q;
  tok_kind_e              la_prev_kind_q;
  logic      [SLOT_W-1:0] la_slot_q;

  assign la_last_kind = la_cand.comp.kind inside {TOK_LEN, TOK_TAG, TOK_NULL};
  // XTS tokens and the XTS end marker follow their own order (jice_fmt_la_xts).
  assign la_job_tok   = la_sel && !(la_cand.comp.kind inside {TOK_FILL, TOK_HKEY}) &&
                        !la_cand.comp.xts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      la_in_job_q    <= 1'b0;
      la_prev_kind_q <= TOK_NULL;
      la_slot_q      <= '0;
    end else if (la_job_tok) begin
      la_in_job_q    <= !la_cand.comp.last;
      la_prev_kind_q <= la_cand.comp.kind;
      la_slot_q      <= la_cand.comp.slot;
    end
  end

  logic la_new_job;  // the token starts a job
  logic la_in_order;  // the token's kind may follow the previous token of the job
  logic la_tag_ok;  // a TAG follows the LEN of a decryption

  assign la_new_job = la_job_tok && !la_in_job_q;
  assign la_in_order = (la_cand.comp.kind != TOK_J0) && (kind_rank(
      la_cand.comp.kind
  ) >= kind_rank(
      la_prev_kind_q
  )) && !((la_cand.comp.kind == TOK_NULL) && (la_prev_kind_q == TOK_LEN));
  assign la_tag_ok = la_in_job_q && (la_prev_kind_q == TOK_LEN) && (la_cand.comp.dir == DIR_DEC);

  `JICE_ASSERT(la_start_a, la_new_job |-> (la_cand.comp.kind inside {TOK_J0, TOK_NULL}))
  `JICE_ASSERT(la_order_a, la_job_tok && la_in_job_q |-> la_in_order)
  `JICE_ASSERT(la_tag_a, la_job_tok && (la_cand.comp.kind == TOK_TAG) |-> la_tag_ok)
  `JICE_ASSERT(la_slot_a, la_job_tok && la_in_job_q |-> (la_cand.comp.slot == la_slot_q))
  `JICE_ASSERT(la_slot_range_a, la_job_tok |-> (32'(la_cand.comp.slot) < JOB_SLOTS))
  `JICE_ASSERT(la_last_a, la_job_tok && la_cand.comp.last |-> la_last_kind)
`endif

endmodule : jice_fmt
