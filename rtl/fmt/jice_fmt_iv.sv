// jice_fmt_iv: J0 stage of the formatter: prepares one job ahead of the token generator.
// Function: takes the head job with its context answer and makes it a prepared job: a NULL
//           job (dispatch status or policy), J0 = IV || 0^31 || 1 for an inline 96-bit IV,
//           J0 left to the token generator for a 96-bit IV item, or J0 = GHASH(IV) through
//           the IV-hash port for any other IV: the IV blocks (the inline block, or each IV
//           item), then the length block 0^64 || [len(IV)]_64 with ivh_last_o; J0 from
//           ivh_j0_i on ivh_done_i. IV items are taken only while fld_allow_i (the current
//           job has no field item left). An error item makes the job a NULL job; a started
//           hash is still closed with its length block and its answer dropped. A chain
//           job (an import, CMAC) needs no J0 and has no field items: it is ready at once,
//           with its pointer, attributes, AXI attributes and (CMAC) the subkey K1 or K2
//           from L in the prepared record. An XTS job (XTS_EN) opens its XTS chain over
//           xopen_* (Key2, key size, i_0, unit count) and keeps the chain and buffer.
// Latency:  head to prepared 1 cycle without a hash (XTS: plus the wait for xopen_ready_i);
//           with a hash, the blocks at one per cycle, the IV-hash latency, then 1 cycle.
// Handshakes: head, ivh_* and prep are valid/ready (ivh_* from flops); ivh_done_i is a pulse.
//           At most one hash is in flight; ivh_slot_o is held for the whole hash. xopen_o
//           is a record of flops; xopen_valid_o is the open itself, a pulse in a cycle with
//           xopen_ready_i and no chain open of the token generator (copen_valid_i: that
//           open goes first, the J0 stage waits a cycle).
`include "jice_assert.svh"

module jice_fmt_iv
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter bit XTS_EN = 1'b0
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // head job from the intake
    input  logic                    head_valid_i,
    output logic                    head_ready_o,
    input  fmt_job_t                head_job_i,
    input  fmt_ctx_t                head_ctx_i,
    // field item head (shared with the token generator)
    input  logic                    fld_valid_i,
    input  fld_item_t               fld_i,
    input  logic                    fld_allow_i,    // the current job has no field item left
    output logic                    fld_take_o,
    // IV-hash port of GHASH
    output logic                    ivh_valid_o,
    input  logic                    ivh_ready_i,
    output logic      [ SLOT_W-1:0] ivh_slot_o,
    output logic      [  BLK_W-1:0] ivh_data_o,
    output logic                    ivh_last_o,
    input  logic                    ivh_done_i,
    input  logic      [  BLK_W-1:0] ivh_j0_i,
    // prepared job to the token generator
    output logic                    prep_valid_o,
    input  logic                    prep_ready_i,
    output fmt_prep_t               prep_o,
    // XTS chain open (jice_fmt_chain); the token generator's chain open goes first
    input  logic                    xopen_ready_i,  // a chain and a tweak buffer are free
    input  logic      [CHAIN_W-1:0] xopen_chain_i,
    input  logic                    xopen_buf_i,
    output logic                    xopen_valid_o,
    output xopen_t                  xopen_o,
    input  logic                    copen_valid_i   // the token generator opens a chain
);

  typedef enum logic [2:0] {
    S_EMPTY    = 3'd0,  // no job
    S_READY    = 3'd1,  // prepared; waits for the token generator
    S_HASH_IV  = 3'd2,  // send the inline IV block
    S_ITEMS    = 3'd3,  // send each IV item as an IV block
    S_HASH_LEN = 3'd4,  // send the length block
    S_WAIT     = 3'd5,  // wait for J0 from the IV-hash port
    S_XOPEN    = 3'd6   // XTS: open the job's XTS chain
  } iv_state_e;

  iv_state_e               state_q;
  iv_state_e               state_d;
  fmt_prep_t               prep_q;
  fmt_prep_t               prep_load;
  iv_state_e               state_load;
  logic      [IVLEN_W-1:0] iv_len_q;
  logic                    sent_q;  // an IV block of the current hash was sent
  logic                    sent_d;
  logic                    ivh_valid_q;
  logic      [  BLK_W-1:0] ivh_data_q;
  logic                    ivh_last_q;
  logic                    ivh_free;  // the IV-hash output register can take a block
  logic                    ivh_load;
  logic      [  BLK_W-1:0] ivh_data_d;
  logic                    ivh_last_d;
  logic                    load;  // a head job enters the stage
  logic                    item_take;
  logic                    item_err;
  logic                    items_after_iv;
  logic                    is_96;
  logic                    is_xts;  // an XTS job (XTS_EN)
  logic                    xopen_fire;  // the XTS chain is opened
  xopen_t                  xopen_q;
  xopen_t                  xopen_load;

  assign ivh_free = !ivh_valid_q || ivh_ready_i;
  assign head_ready_o = (state_q == S_EMPTY) || ((state_q == S_READY) && prep_ready_i);
  assign load = head_valid_i && head_ready_o;
  assign item_take = (state_q == S_ITEMS) && fld_valid_i && fld_allow_i && ivh_free;
  assign item_err = (fld_i.err != ST_OK);
  assign fld_take_o = item_take;

  // ---------------------------------------------------------------------------------------
  // Preparation of an entering job
  // ---------------------------------------------------------------------------------------
  assign is_96 = (head_job_i.iv_len == IV_LEN_96);
  assign is_xts = XTS_EN && (head_job_i.alg == ALG_XTS);
  assign items_after_iv = (head_job_i.aad_len != '0) || (head_job_i.pld_len != '0) ||
                          (head_job_i.dir == DIR_DEC);

  always_comb begin
    prep_load             = '0;
    prep_load.alg         = head_job_i.alg;
    prep_load.chain_job   = alg_chain(head_job_i.alg);
    prep_load.slot        = head_job_i.slot;
    prep_load.ctx         = head_job_i.ctx;
    prep_load.ptr         = head_job_i.src_ptr;
    prep_load.attr        = head_job_i.iv;
    prep_load.axprot      = head_job_i.axprot;
    prep_load.axcache     = head_job_i.axcache;
    prep_load.dir         = head_job_i.dir;
    prep_load.tag_len     = head_job_i.tag_len;
    prep_load.aad_len     = head_job_i.aad_len;
    prep_load.pld_len     = head_job_i.pld_len;
    prep_load.key         = head_ctx_i.key;
    prep_load.key_size    = head_ctx_i.key_size;
    prep_load.has_data    = (head_job_i.aad_len != '0) || (head_job_i.pld_len != '0);
    prep_load.pld_zero    = (head_job_i.pld_len == '0);
    prep_load.null_status = ST_OK;
    prep_load.null_phase  = PH_NONE;
    // The inline IV block; J0 = IV || 0^31 || 1 when it is 96 bits long.
    prep_load.j0_hi       = head_job_i.iv[BLK_W-1:32];
    prep_load.j0_lo       = is_96 ? 32'd1 : head_job_i.iv[31:0];
    prep_load.ctr_lo      = 32'd2;
    prep_load.items_due   = items_after_iv || !head_job_i.iv_inline;
    state_load            = S_READY;
    if (head_job_i.status != ST_OK) begin
      prep_load.null_job    = 1'b1;
      prep_load.null_status = head_job_i.status;
      prep_load.null_phase  = PH_DISPATCH;
      prep_load.items_due   = 1'b0;
    end else if (!head_ctx_i.pol_ok) begin
      prep_load.null_job    = 1'b1;
      prep_load.null_status = ST_POLICY_DENIED;
      prep_load.null_phase  = PH_DISPATCH;
      // The read DMA plans no field item for a chain job.
      prep_load.items_due   = !prep_load.chain_job && prep_load.items_due;
    end else if (prep_load.chain_job) begin
      // No J0, no IV and no field item: the token generator opens its chain. A CMAC job's
      // subkey (K1 or K2 from L, by PLDLEN) is registered here; L is not kept.
      prep_load.j0_hi     = '0;
      prep_load.j0_lo     = '0;
      prep_load.ctr_lo    = '0;
      prep_load.items_due = 1'b0;
      if (head_job_i.alg == ALG_CMAC) begin
        prep_load.aux    = cmac_subkey(head_ctx_i.aux[KEY_W-1:BLK_W], head_job_i.pld_len);
        prep_load.sg     = head_job_i.src_sg;
        prep_load.sg_cnt = head_job_i.src_cnt;
      end
    end else if (is_xts) begin
      // No J0 and no IV item (the tweak is inline): the job opens its XTS chain here, so
      // that its first tweak is computed while the job ahead streams.
      prep_load.j0_hi   = '0;
      prep_load.j0_lo   = '0;
      prep_load.ctr_lo  = '0;
      prep_load.du_size = head_job_i.du_size;
      state_load        = S_XOPEN;
    end else if (is_96) begin
      prep_load.j0_item = !head_job_i.iv_inline;
    end else if (head_job_i.iv_inline) begin
      state_load = S_HASH_IV;
    end else begin
      state_load = S_ITEMS;
    end
  end

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    sent_d  = sent_q;
    case (state_q)
      S_EMPTY, S_READY: begin
        if (load) begin
          state_d = state_load;
          sent_d  = 1'b0;
        end else if (state_q == S_READY && prep_ready_i) begin
          state_d = S_EMPTY;
        end
      end
      S_HASH_IV: begin
        if (ivh_free) begin
          state_d = S_HASH_LEN;
        end
      end
      S_ITEMS: begin
        if (item_take) begin
          if (item_err) begin
            state_d = sent_q ? S_HASH_LEN : S_READY;
          end else begin
            sent_d = 1'b1;
            if (fld_i.fld_last) begin
              state_d = S_HASH_LEN;
            end
          end
        end
      end
      S_HASH_LEN: begin
        if (ivh_free) begin
          state_d = S_WAIT;
        end
      end
      S_WAIT: begin
        if (ivh_done_i) begin
          state_d = S_READY;
        end
      end
      S_XOPEN: begin
        if (xopen_fire) begin
          state_d = S_READY;
        end
      end
      default: begin
        state_d = S_EMPTY;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_EMPTY;
      sent_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      sent_q  <= sent_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Prepared job registers: loaded on entry, updated by an IV item or the hash answer
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (load) begin
      prep_q   <= prep_load;
      iv_len_q <= head_job_i.iv_len;
    end else if (item_take) begin
      if (item_err) begin
        prep_q.null_job    <= 1'b1;
        prep_q.null_status <= fld_i.err;
        prep_q.null_phase  <= fld_i.err_phase;
        prep_q.items_due   <= 1'b0;
      end else if (fld_i.fld_last) begin
        prep_q.items_due <= !fld_i.job_last;
      end
    end else if (xopen_fire) begin
      prep_q.xchain <= xopen_chain_i;
      prep_q.xbuf   <= xopen_buf_i;
    end else if ((state_q == S_WAIT) && ivh_done_i && !prep_q.null_job) begin
      prep_q.j0_hi  <= ivh_j0_i[BLK_W-1:32];
      prep_q.j0_lo  <= ivh_j0_i[31:0];
      prep_q.ctr_lo <= ivh_j0_i[31:0] + 32'd1;
    end else if ((state_q == S_READY) && prep_ready_i) begin
      // Handed over with no next job: no key bit and no J0 (GHASH of the IV when it is not
      // 96 bits, a function of H) stays here.
      prep_q.key    <= '0;
      prep_q.j0_hi  <= '0;
      prep_q.j0_lo  <= '0;
      prep_q.ctr_lo <= '0;
      prep_q.attr   <= '0;
      prep_q.aux    <= '0;
    end
  end

  assign prep_valid_o = (state_q == S_READY);
  assign prep_o       = prep_q;

  // ---------------------------------------------------------------------------------------
  // XTS chain open record: Key2, the key size, the tweak value i_0 (the inline IV field,
  // internal block order) and the number of data units, from PLDLEN by the unit size
  // (shifts and a carry-in, no divide), registered at the entry; Key2 is cleared at the
  // open.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    xopen_load          = '0;
    xopen_load.slot     = head_job_i.slot;
    xopen_load.key      = head_ctx_i.aux;
    xopen_load.key_size = head_ctx_i.key_size;
    xopen_load.tweak    = head_job_i.iv;
    case (head_job_i.du_size)
      DU_512: begin
        xopen_load.nunits = XUNITS_W'(head_job_i.pld_len[LEN_W-1:9]) +
                            XUNITS_W'(head_job_i.pld_len[8:0] != '0);
      end
      DU_4K: begin
        xopen_load.nunits = XUNITS_W'(head_job_i.pld_len[LEN_W-1:12]) +
                            XUNITS_W'(head_job_i.pld_len[11:0] != '0);
      end
      default: begin
        xopen_load.nunits = XUNITS_W'(1);
      end
    endcase
  end

  if (XTS_EN) begin : g_xopen
    always_ff @(posedge clk_i) begin
      if (load && (state_load == S_XOPEN)) begin
        xopen_q <= xopen_load;
      end else if (xopen_fire) begin
        xopen_q.key <= '0;
      end
    end
  end else begin : g_no_xopen
    assign xopen_q = '0;

    logic unused_xopen;
    assign unused_xopen = ^{xopen_load, xopen_ready_i, xopen_chain_i, xopen_buf_i, copen_valid_i};
  end

  assign xopen_fire    = (state_q == S_XOPEN) && xopen_ready_i && !copen_valid_i;
  assign xopen_valid_o = xopen_fire;
  assign xopen_o       = xopen_q;

  // ---------------------------------------------------------------------------------------
  // IV-hash output register
  // ---------------------------------------------------------------------------------------
  always_comb begin
    ivh_load   = 1'b0;
    ivh_data_d = iv_len_block(iv_len_q);
    ivh_last_d = 1'b0;
    case (state_q)
      S_HASH_IV: begin
        ivh_load   = ivh_free;
        ivh_data_d = {prep_q.j0_hi, prep_q.j0_lo};
      end
      S_ITEMS: begin
        ivh_load   = item_take && !item_err;
        ivh_data_d = fld_i.data;
      end
      S_HASH_LEN: begin
        ivh_load   = ivh_free;
        ivh_last_d = 1'b1;
      end
      default: begin
        ivh_load = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ivh_valid_q <= 1'b0;
    end else if (ivh_load) begin
      ivh_valid_q <= 1'b1;
    end else if (ivh_ready_i) begin
      ivh_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ivh_load) begin
      ivh_data_q <= ivh_data_d;
      ivh_last_q <= ivh_last_d;
    end
  end

  assign ivh_valid_o = ivh_valid_q;
  assign ivh_data_o  = ivh_data_q;
  assign ivh_last_o  = ivh_last_q;
  assign ivh_slot_o  = prep_q.slot;

  // The queue was checked at the context answer; an IV item's byte count is implied by the
  // IV length (the length block carries it).
  logic unused_fields;
  assign unused_fields = ^{head_job_i.qid, fld_i.nbytes, head_ctx_i.aux[BLK_W-1:0]};

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = ^{fld_i.slot, fld_i.fld};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(state_known_a, state_q)
  `JICE_ASSERT_KNOWN(ivh_done_known_a, ivh_done_i)
  `JICE_ASSERT_HS(ivh_hs, ivh_valid_o, ivh_ready_i, {ivh_slot_o, ivh_data_o, ivh_last_o})
  `JICE_ASSERT_HS(prep_hs, prep_valid_o, prep_ready_i, prep_o)
  // The answer comes only for a hash that was closed; the slot stays during the hash.
  `JICE_ASSERT(ivh_done_wait_a, ivh_done_i |-> (state_q == S_WAIT) && !ivh_valid_q)
  `JICE_ASSERT(ivh_slot_stable_a, (state_q inside {S_HASH_LEN, S_WAIT}) |=> $stable(ivh_slot_o))
  // A taken IV item belongs to this job and is an IV block.
  `JICE_ASSERT(item_slot_a, item_take |-> (fld_i.slot == prep_q.slot))
  `JICE_ASSERT(item_fld_a, item_take && !item_err |-> (fld_i.fld == FLD_IV))
  `JICE_ASSERT(item_last_a, item_take && !item_err && fld_i.job_last |-> fld_i.fld_last)
  // A chain job is prepared without field items and without an IV hash.
  `JICE_ASSERT(chain_no_items_a, prep_valid_o && prep_o.chain_job |-> !prep_o.items_due)
  // The CMAC subkey only for a CMAC job.
  `JICE_ASSERT(aux_cmac_a, prep_valid_o && (prep_o.alg != ALG_CMAC) |-> (prep_o.aux == '0))
  `JICE_ASSERT(chain_no_hash_a,
               (state_q inside {S_HASH_IV, S_ITEMS, S_HASH_LEN, S_WAIT}) |-> !prep_q.chain_job)
  // XTS: only an XTS job of the configuration opens an XTS chain, with a unit count of at
  // least one; the record stays until it is taken; the token generator's open goes first.
  `JICE_ASSERT(xopen_en_a, (state_q != S_XOPEN) || XTS_EN)
  `JICE_ASSERT(xopen_xts_a, (state_q == S_XOPEN) |-> (prep_q.alg == ALG_XTS) && !prep_q.null_job)
  `JICE_ASSERT(xopen_units_a, (state_q == S_XOPEN) |-> (xopen_o.nunits != '0))
  `JICE_ASSERT(xopen_stable_a, (state_q == S_XOPEN) && !xopen_fire |=> $stable(xopen_o))
  `JICE_ASSERT(xopen_copen_a, xopen_valid_o |-> xopen_ready_i && !copen_valid_i)
  // An XTS job is handed on with its chain open; no prepared XTS job without one.
  `JICE_ASSERT(xts_prep_a, (state_q == S_XOPEN) |-> !prep_valid_o)
  `JICE_ASSERT(xts_no_items_a, (state_q == S_XOPEN) |-> !fld_take_o && !ivh_valid_o)
  `JICE_COVER(c_xopen_wait, (state_q == S_XOPEN) && !xopen_ready_i)
  `JICE_COVER(c_xopen_copen, (state_q == S_XOPEN) && xopen_ready_i && copen_valid_i)

endmodule : jice_fmt_iv
