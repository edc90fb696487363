// jice_fmt_la: look-aside token generator of the formatter (the current job).
// Function: issues the current job's tokens in order: J0, AAD per AAD item, TEXT per payload
//           item (counter blocks from inc32(J0) by inc32), LEN, TAG on decryption; or one
//           NULL for an error item or an abort, after which the job's remaining field items
//           are dropped up to its job_last or error item; a NULL job (dispatch status or
//           policy denied) drops its field items first and then issues its NULL, so that its
//           completion follows its last read. Sets comp.first on the first GHASH-bound token
//           and comp.last on the last; a first token held by the spacing rule becomes a
//           FILL. A chain job (import, CMAC) waits
//           for a free chain, then issues its chain-end marker (FILL, last, cend, the
//           chain) with a credit and opens the chain in the same cycle (copen_*); an import
//           that ends as a NULL job pulses imp_nochain_o with its NULL. An XTS job (XTS_EN)
//           runs the XTS states of jice_fmt_la_xts (tweaks, stealing, end marker, release of
//           its XTS chain). The next prepared job becomes current in the cycle the job ends.
// Latency:  one token per cycle; the next job's J0 in the cycle after the last token.
// Handshakes: cand_valid_o/take_i: the candidate is issued in a cycle with take_i (the
//           arbiter may take it only while cand_valid_o is high); prep is valid/ready; the
//           field item head is taken with fld_take_o while items are due; copen_valid_o
//           and imp_nochain_o are pulses in the cycle of take_i (copen only with
//           copen_ready_i); xtw_pop_o only of a valid head, xrel_valid_o a pulse.
`include "jice_assert.svh"

module jice_fmt_la
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter bit XTS_EN = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    // prepared job from the J0 stage
    input logic prep_valid_i,
    output logic prep_ready_o,
    input fmt_prep_t prep_i,
    // field item head (shared with the J0 stage)
    input logic fld_valid_i,
    input fld_item_t fld_i,
    output logic fld_take_o,
    output logic items_due_o,  // the head item belongs to this stage
    // abort vector (registered)
    input logic [MAX_SLOTS-1:0] abort_i,
    // issue conditions
    input logic credit_avail_i,  // look-aside output buffer credit
    input logic gap_ok_i,  // spacing rule met for a first token
    // token candidate
    output logic cand_valid_o,
    output tok_t cand_o,
    output logic cand_credit_o,  // the candidate takes a credit
    input logic take_i,
    // chain open of a chain job (jice_fmt_chain)
    input logic copen_ready_i,  // a chain is free
    input logic [CHAIN_W-1:0] copen_chain_i,  // the lowest free chain
    output logic copen_valid_o,
    output fmt_copen_t copen_o,
    output logic imp_nochain_o,  // an import ended as a NULL job
    // XTS: tweak buffers and release of the job's XTS chain (jice_fmt_chain)
    input logic [XTW_BUFS-1:0] xtw_valid_i,
    input logic [BLK_W-1:0] xtw_i[XTW_BUFS],
    output logic [XTW_BUFS-1:0] xtw_pop_o,
    output logic xrel_valid_o,
    output logic xrel_buf_o
);

  typedef enum logic [3:0] {
    LA_IDLE  = 4'd0,  // no current job
    LA_J0    = 4'd1,  // J0 token
    LA_DATA  = 4'd2,  // AAD and TEXT tokens, one per item
    LA_LEN   = 4'd3,  // LEN token (decryption: once the tag item is at the head)
    LA_TAG   = 4'd4,  // TAG token
    LA_NULL  = 4'd5,  // NULL token of a NULL job
    LA_DROP  = 4'd6,  // drop the remaining field items of an ended job
    LA_NDROP = 4'd7,  // drop the field items of a NULL job before its NULL token
    LA_CHAIN = 4'd8,  // chain job: chain-end marker and chain open
    LA_XTS   = 4'd9   // XTS job: the states of jice_fmt_la_xts
  } la_state_e;

  // What the current cycle does.
  typedef enum logic [3:0] {
    ACT_NONE   = 4'd0,
    ACT_J0     = 4'd1,
    ACT_AAD    = 4'd2,
    ACT_TEXT   = 4'd3,
    ACT_LEN    = 4'd4,
    ACT_TAG    = 4'd5,
    ACT_NULL_A = 4'd6,  // NULL: abort
    ACT_NULL_E = 4'd7,  // NULL: error item
    ACT_NULL_J = 4'd8,  // NULL: NULL job
    ACT_DROP   = 4'd9,  // take and discard an item, no token
    ACT_CHAIN  = 4'd10  // chain-end marker with the chain open
  } la_act_e;

  localparam logic [NBYTES_W-1:0] NBYTES_BLK = NBYTES_W'(BLK_BYTES);

  la_state_e        state_q;
  la_state_e        state_d;
  logic             items_due_q;
  logic             items_due_d;
  logic             first_q;  // no GHASH-bound token of the job issued yet
  logic             first_d;
  fmt_prep_t        job_q;
  logic      [31:0] ctr_lo_q;
  la_act_e          act;
  logic             item_v;
  logic             item_err;
  logic             abort;
  logic             gh_bound;
  logic             is_first;
  logic             fill;
  logic             needs_credit;
  logic             is_token;
  logic             tok_fire;  // a token (not a FILL) is issued
  logic             drop_fire;
  logic             item_take;
  logic             job_end;
  logic             job_load;
  logic             text_fire;
  logic             job_clr;  // clear the key and J0 of a job that has ended
  logic             j0_fire_item;  // J0 issued with its IV item
  status_e          null_status;
  phase_e           null_phase;
  tok_kind_e        kind;
  logic             last;
  logic             g_cand_valid;  // candidate of the GCM, NULL and chain-job states
  tok_t             g_cand;
  logic             g_cand_credit;
  logic             in_xts;  // the current job is in the XTS states
  logic             x_start;  // an XTS job becomes current
  logic             x_cand_valid;
  tok_t             x_cand;
  logic             x_cand_credit;
  logic             x_take;  // the XTS states take the head item
  logic             x_end;  // the XTS end marker is taken
  logic             x_item_end;  // the XTS states take the job's last item

  assign item_v   = fld_valid_i && items_due_q;
  assign item_err = (fld_i.err != ST_OK);
  assign abort    = abort_i[job_q.slot];

  // ---------------------------------------------------------------------------------------
  // Action of the cycle
  // ---------------------------------------------------------------------------------------
  always_comb begin
    act = ACT_NONE;
    case (state_q)
      LA_J0: begin
        if (abort) begin
          act = ACT_NULL_A;
        end else if (!job_q.j0_item) begin
          act = ACT_J0;
        end else if (item_v) begin
          act = item_err ? ACT_NULL_E : ACT_J0;
        end
      end
      LA_DATA: begin
        if (abort) begin
          act = ACT_NULL_A;
        end else if (item_v) begin
          if (item_err) begin
            act = ACT_NULL_E;
          end else begin
            act = (fld_i.fld == FLD_AAD) ? ACT_AAD : ACT_TEXT;
          end
        end
      end
      LA_LEN: begin
        if (abort) begin
          act = ACT_NULL_A;
        end else if (job_q.dir == DIR_ENC) begin
          act = ACT_LEN;
        end else if (item_v) begin
          // Decryption: LEN waits for the tag item so that a job never has both LEN and NULL.
          act = item_err ? ACT_NULL_E : ACT_LEN;
        end
      end
      LA_TAG: begin
        if (item_v) begin
          act = ACT_TAG;
        end
      end
      LA_NULL: begin
        act = ACT_NULL_J;
      end
      LA_DROP, LA_NDROP: begin
        if (item_v) begin
          act = ACT_DROP;
        end
      end
      LA_CHAIN: begin
        // An abort while the job waits for a chain ends it as a NULL job; once its chain
        // is open the chain unit sees the abort.
        if (abort) begin
          act = ACT_NULL_A;
        end else if (copen_ready_i) begin
          act = ACT_CHAIN;
        end
      end
      default: begin
        act = ACT_NONE;
      end
    endcase
  end

  always_comb begin
    null_status = job_q.null_status;
    null_phase  = job_q.null_phase;
    if (act == ACT_NULL_A) begin
      null_status = ST_ABORTED;
      null_phase  = PH_NONE;
    end else if (act == ACT_NULL_E) begin
      null_status = fld_i.err;
      null_phase  = fld_i.err_phase;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Candidate token
  // ---------------------------------------------------------------------------------------
  assign gh_bound = (act inside {ACT_AAD, ACT_TEXT, ACT_LEN, ACT_NULL_A, ACT_NULL_E, ACT_NULL_J});
  assign is_first = gh_bound && first_q;
  assign fill = is_first && !gap_ok_i;
  assign is_token = (act != ACT_NONE) && (act != ACT_DROP);
  assign last     = (act inside {ACT_TAG, ACT_NULL_A, ACT_NULL_E, ACT_NULL_J, ACT_CHAIN}) ||
                    ((act == ACT_LEN) && (job_q.dir == DIR_ENC));
  assign needs_credit = !fill && (last || (act == ACT_TEXT));

  assign g_cand_valid = is_token && (fill || !needs_credit || credit_avail_i);
  assign g_cand_credit = needs_credit;

  always_comb begin
    case (act)
      ACT_J0:                             kind = TOK_J0;
      ACT_AAD:                            kind = TOK_AAD;
      ACT_TEXT:                           kind = TOK_TEXT;
      ACT_LEN:                            kind = TOK_LEN;
      ACT_TAG:                            kind = TOK_TAG;
      ACT_NULL_A, ACT_NULL_E, ACT_NULL_J: kind = TOK_NULL;
      default:                            kind = TOK_FILL;
    endcase
    if (fill) begin
      kind = TOK_FILL;
    end
  end

  // AES input block: J0 (from the IV item when it carries J0), else the counter block.
  always_comb begin
    g_cand.block = {job_q.j0_hi, ctr_lo_q};
    if (act == ACT_J0) begin
      g_cand.block = job_q.j0_item ? {fld_i.data[BLK_W-1:32], 32'd1} : {job_q.j0_hi, job_q.j0_lo};
    end
  end

  // The chain-end marker bypasses the cipher: it carries no key.
  assign g_cand.key      = (act == ACT_CHAIN) ? '0 : job_q.key;
  assign g_cand.key_size = job_q.key_size;
  assign g_cand.aes_dir  = AES_FWD;

  always_comb begin
    g_cand.comp       = '0;
    g_cand.comp.kind  = kind;
    g_cand.comp.chan  = CH_LA;
    g_cand.comp.slot  = job_q.slot;
    g_cand.comp.dir   = job_q.dir;
    g_cand.comp.first = is_first && !fill;
    g_cand.comp.last  = last && !fill;
    if (!fill) begin
      case (act)
        ACT_J0: begin
          g_cand.comp.nbytes = job_q.tag_len;
        end
        ACT_AAD, ACT_TEXT: begin
          g_cand.comp.nbytes = fld_i.nbytes;
          g_cand.comp.data   = fld_i.data;
        end
        ACT_LEN: begin
          g_cand.comp.nbytes = NBYTES_BLK;
          g_cand.comp.data   = len_block(job_q.aad_len, job_q.pld_len);
        end
        ACT_TAG: begin
          g_cand.comp.nbytes = job_q.tag_len;
          g_cand.comp.data   = fld_i.data;
        end
        ACT_NULL_A, ACT_NULL_E, ACT_NULL_J: begin
          g_cand.comp.data[7:0]  = null_status;
          g_cand.comp.data[11:8] = null_phase;
        end
        ACT_CHAIN: begin
          g_cand.comp.cend  = 1'b1;
          g_cand.comp.chain = copen_chain_i;
        end
        default: begin
          g_cand.comp.nbytes = '0;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Progress: item take, job end, next state
  // ---------------------------------------------------------------------------------------
  assign tok_fire = take_i && !fill;
  assign drop_fire = (act == ACT_DROP);
  assign text_fire = tok_fire && (act == ACT_TEXT);
  assign j0_fire_item = tok_fire && (act == ACT_J0) && job_q.j0_item;
  assign item_take    = drop_fire ||
                        (tok_fire && ((act inside {ACT_AAD, ACT_TEXT, ACT_TAG, ACT_NULL_E}) ||
                                      j0_fire_item));
  assign fld_take_o = item_take || x_take;
  assign items_due_o = items_due_q;

  always_comb begin
    state_d     = state_q;
    items_due_d = items_due_q;
    first_d     = first_q;
    job_end     = 1'b0;
    if (in_xts) begin
      // XTS: the items end with the job's last item or an error item; the end marker ends
      // the job, or (after an abort) starts the drop of the remaining items.
      if (x_item_end) begin
        items_due_d = 1'b0;
      end
      if (x_end) begin
        if (items_due_d) begin
          state_d = LA_DROP;
        end else begin
          job_end = 1'b1;
        end
      end
    end else if (tok_fire) begin
      if (gh_bound) begin
        first_d = 1'b0;
      end
      case (act)
        ACT_J0: begin
          state_d = job_q.has_data ? LA_DATA : LA_LEN;
          if (job_q.j0_item) begin
            items_due_d = !fld_i.job_last;
          end
        end
        ACT_AAD, ACT_TEXT: begin
          items_due_d = !fld_i.job_last;
          if (fld_i.fld_last && ((act == ACT_TEXT) || job_q.pld_zero)) begin
            state_d = LA_LEN;
          end
        end
        ACT_LEN: begin
          if (job_q.dir == DIR_ENC) begin
            job_end = 1'b1;
          end else begin
            state_d = LA_TAG;
          end
        end
        ACT_TAG, ACT_NULL_E: begin
          items_due_d = 1'b0;
          job_end     = 1'b1;
        end
        ACT_NULL_A, ACT_NULL_J: begin
          if (items_due_q) begin
            state_d = LA_DROP;
          end else begin
            job_end = 1'b1;
          end
        end
        ACT_CHAIN: begin
          job_end = 1'b1;
        end
        default: begin
          state_d = state_q;
        end
      endcase
    end else if (drop_fire && (item_err || fld_i.job_last)) begin
      items_due_d = 1'b0;
      if (state_q == LA_NDROP) begin
        state_d = LA_NULL;
      end else begin
        job_end = 1'b1;
      end
    end
    // The next prepared job becomes current in the cycle this one ends. A NULL job with
    // field items due (policy denied: the read DMA delivers its items) takes them all
    // before its NULL: its completion then follows the last R beat of its reads, and its
    // slot is not released to the next job while its reads are still in flight.
    if (job_end || (state_q == LA_IDLE)) begin
      if (prep_valid_i) begin
        if (prep_i.null_job) begin
          state_d = prep_i.items_due ? LA_NDROP : LA_NULL;
        end else if (prep_i.chain_job) begin
          state_d = LA_CHAIN;
        end else if (XTS_EN && (prep_i.alg == ALG_XTS)) begin
          state_d = LA_XTS;
        end else begin
          state_d = LA_J0;
        end
        items_due_d = prep_i.items_due;
        first_d     = 1'b1;
      end else begin
        state_d     = LA_IDLE;
        items_due_d = 1'b0;
      end
    end
  end

  assign job_load     = (job_end || (state_q == LA_IDLE)) && prep_valid_i;
  assign prep_ready_o = job_end || (state_q == LA_IDLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= LA_IDLE;
      items_due_q <= 1'b0;
      first_q     <= 1'b0;
    end else begin
      state_q     <= state_d;
      items_due_q <= items_due_d;
      first_q     <= first_d;
    end
  end

  // The job's last token is issued and no next job loads, or its NULL is issued and only
  // its remaining items are dropped: the key and J0 (GHASH of the IV when it is not 96
  // bits, a function of H) are cleared, so none stays here. A job dropping after an abort
  // or an error item may complete, and its context drain end, before the drop does.
  assign job_clr = job_end || (tok_fire && (state_d == LA_DROP));

  // ---------------------------------------------------------------------------------------
  // XTS states (jice_fmt_la_xts) and the candidate of the cycle
  // ---------------------------------------------------------------------------------------
  assign in_xts  = XTS_EN && (state_q == LA_XTS);
  assign x_start = XTS_EN && job_load && !prep_i.null_job && (prep_i.alg == ALG_XTS);

  if (XTS_EN) begin : g_xts
    jice_fmt_la_xts u_xts (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .start_i       (x_start),
        .start_len_i   (prep_i.pld_len),
        .key_i         (job_q.key),
        .key_size_i    (job_q.key_size),
        .slot_i        (job_q.slot),
        .dir_i         (job_q.dir),
        .du_size_i     (job_q.du_size),
        .len_i         (job_q.pld_len),
        .chain_i       (job_q.xchain),
        .xbuf_i        (job_q.xbuf),
        .fld_valid_i   (item_v && in_xts),
        .fld_i         (fld_i),
        .fld_take_o    (x_take),
        .abort_i       (abort && in_xts),
        .credit_avail_i(credit_avail_i),
        .cand_valid_o  (x_cand_valid),
        .cand_o        (x_cand),
        .cand_credit_o (x_cand_credit),
        .take_i        (take_i && in_xts),
        .end_o         (x_end),
        .xtw_valid_i   (xtw_valid_i),
        .xtw_i         (xtw_i),
        .xtw_pop_o     (xtw_pop_o),
        .xrel_valid_o  (xrel_valid_o),
        .xrel_buf_o    (xrel_buf_o)
    );
  end else begin : g_no_xts
    assign x_take        = 1'b0;
    assign x_cand_valid  = 1'b0;
    assign x_cand        = '0;
    assign x_cand_credit = 1'b0;
    assign x_end         = 1'b0;
    assign xtw_pop_o     = '0;
    assign xrel_valid_o  = 1'b0;
    assign xrel_buf_o    = 1'b0;

    logic unused_xtw;
    assign unused_xtw = ^{xtw_valid_i, xtw_i[0], xtw_i[XTW_BUFS-1], x_start, job_q.du_size,
                          job_q.xchain, job_q.xbuf};
  end

  assign x_item_end    = x_take && (fld_i.job_last || item_err);
  assign cand_valid_o  = in_xts ? x_cand_valid : g_cand_valid;
  assign cand_o        = in_xts ? x_cand : g_cand;
  assign cand_credit_o = in_xts ? x_cand_credit : g_cand_credit;

  // Job registers: loaded with the job (a NULL job's without key and J0, which its NULL
  // does not use); J0 from the IV item when it carries J0.
  always_ff @(posedge clk_i) begin
    if (job_load) begin
      job_q <= prep_i;
      if (prep_i.null_job) begin
        job_q.key   <= '0;
        job_q.j0_hi <= '0;
        job_q.j0_lo <= '0;
        job_q.aux   <= '0;
      end
    end else if (j0_fire_item) begin
      job_q.j0_hi <= fld_i.data[BLK_W-1:32];
    end else if (job_clr) begin
      job_q.key    <= '0;
      job_q.j0_hi  <= '0;
      job_q.j0_lo  <= '0;
      job_q.ctr_lo <= '0;
      job_q.attr   <= '0;
      job_q.aux    <= '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Chain open and the import that opens no chain
  // ---------------------------------------------------------------------------------------
  assign copen_valid_o = tok_fire && (act == ACT_CHAIN);
  assign imp_nochain_o = tok_fire && (act inside {ACT_NULL_A, ACT_NULL_J}) && alg_import(job_q.alg);

  always_comb begin
    copen_o          = '0;
    copen_o.alg      = job_q.alg;
    copen_o.slot     = job_q.slot;
    copen_o.ctx      = job_q.ctx;
    copen_o.dir      = job_q.dir;
    copen_o.key      = job_q.key;
    copen_o.key_size = job_q.key_size;
    copen_o.aes_dir  = alg_import(job_q.alg) ? AES_INV : AES_FWD;
    copen_o.ptr      = job_q.ptr;
    copen_o.len      = job_q.pld_len;
    copen_o.aux      = job_q.aux;
    copen_o.tag_len  = (job_q.alg == ALG_CMAC) ? job_q.tag_len : '0;
    copen_o.sg       = job_q.sg;
    copen_o.sg_cnt   = job_q.sg_cnt;
    copen_o.axprot   = job_q.axprot;
    copen_o.axcache  = job_q.axcache;
    copen_o.attr     = imp_attr_t'(job_q.attr);
  end

  // Counter block low word: inc32 per TEXT token.
  always_ff @(posedge clk_i) begin
    if (job_load) begin
      ctr_lo_q <= prep_i.ctr_lo;
    end else if (text_fire) begin
      ctr_lo_q <= ctr_lo_q + 32'd1;
    end else if (job_clr) begin
      ctr_lo_q <= '0;
    end
  end

  // Prepared-job fields held elsewhere: the counter word (ctr_lo_q) and the control flags
  // (state_q, items_due_q; a chain job's state).
  logic unused_job;
  assign unused_job = ^{job_q.ctr_lo, job_q.null_job, job_q.items_due, job_q.chain_job};

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = ^{fld_i.slot};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic j0_item_ok;  // the IV item that carries J0: one item of 12 bytes
  logic tag_item_ok;  // the expected-tag item: the job's last, of the tag length
  logic data_end;  // the job's last AAD or payload item is taken

  assign j0_item_ok  = (fld_i.fld == FLD_IV) && fld_i.fld_last && (fld_i.nbytes == 5'd12);
  assign tag_item_ok = (fld_i.fld == FLD_TAG) && fld_i.job_last &&
                       (fld_i.nbytes == job_q.tag_len);
  assign data_end    = tok_fire && (act inside {ACT_AAD, ACT_TEXT}) && (state_d == LA_LEN);
`endif

  `JICE_ASSERT_KNOWN(state_known_a, state_q)
  `JICE_ASSERT_KNOWN(take_known_a, take_i)
  `JICE_ASSERT_HS(prep_hs, prep_valid_i, prep_ready_o, prep_i)
  // The arbiter takes only a valid candidate.
  `JICE_ASSERT(take_valid_a, take_i |-> cand_valid_o)
  // No credit-consuming token without a credit.
  `JICE_ASSERT(credit_a, take_i && cand_credit_o |-> credit_avail_i)
  // A first token is issued only with the spacing rule met.
  `JICE_ASSERT(gap_a, take_i && cand_o.comp.first |-> gap_ok_i)
  // Taken items belong to the current job and have the field the state expects.
  `JICE_ASSERT(item_slot_a, item_take |-> (fld_i.slot == job_q.slot))
  `JICE_ASSERT(item_j0_a, j0_fire_item |-> j0_item_ok)
  // No key is held while a job only drops its items.
  `JICE_ASSERT(drop_no_key_a,
               (state_q inside {LA_DROP, LA_NDROP}) |-> (job_q.key == '0) && (job_q.j0_hi == '0))
  `JICE_ASSERT(item_pld_a, tok_fire && (act == ACT_TEXT) |-> (fld_i.fld == FLD_PLD))
  `JICE_ASSERT(item_tag_a, tok_fire && (act == ACT_TAG) |-> tag_item_ok)
  `JICE_ASSERT(item_dec_len_a,
               tok_fire && (act == ACT_LEN) && (job_q.dir == DIR_DEC) |-> (fld_i.fld == FLD_TAG))
  // An encryption's last data item ends its field stream; a decryption's does not.
  `JICE_ASSERT(item_enc_end_a, data_end |-> (fld_i.job_last == (job_q.dir == DIR_ENC)))
  `JICE_ASSERT(idle_items_a, (state_q == LA_IDLE) |-> !items_due_q)
  // A chain-end marker only in state CHAIN with the open; a chain job has no field items;
  // an import either opens its chain or ends as a NULL job, once.
  `JICE_ASSERT(chain_marker_a,
               take_i && cand_o.comp.cend |-> (state_q == LA_CHAIN) && copen_valid_o)
  `JICE_ASSERT(chain_open_ready_a, copen_valid_o |-> copen_ready_i)
  `JICE_ASSERT(chain_items_a, (state_q == LA_CHAIN) |-> !items_due_q)
  `JICE_ASSERT(chain_one_end_a, !(copen_valid_o && imp_nochain_o))
  // The CMAC subkey and fields only in a CMAC open.
  `JICE_ASSERT(chain_cmac_a,
               copen_valid_o && (copen_o.alg != ALG_CMAC) |-> (copen_o.aux == '0) && !copen_o.sg)
  // XTS: the states run only for an XTS job of the configuration; the release only with
  // the end marker; no GCM token of an XTS job and no XTS token of another job.
  `JICE_ASSERT(xts_en_a, (state_q != LA_XTS) || XTS_EN)
  `JICE_ASSERT(xts_alg_a, (state_q == LA_XTS) |-> (job_q.alg == ALG_XTS))
  `JICE_ASSERT(xts_rel_a, xrel_valid_o |-> (state_q == LA_XTS) && take_i && cand_o.comp.sres)
  `JICE_ASSERT(xts_tok_a,
               cand_valid_o && (state_q == LA_XTS) |-> cand_o.comp.xts || cand_o.comp.sres)
  `JICE_ASSERT(xts_only_a,
               cand_valid_o && (cand_o.comp.xts || cand_o.comp.sres) |-> (state_q == LA_XTS))
  `JICE_ASSERT(xts_pop_a, (xtw_pop_o != '0) |-> (state_q == LA_XTS))
  `JICE_COVER(c_chain_wait, (state_q == LA_CHAIN) && !copen_ready_i)
  `JICE_COVER(c_imp_nochain, imp_nochain_o)

endmodule : jice_fmt_la
