// jice_fmt_la_xts: XTS states of the look-aside token generator (the current XTS job).
// Function: pops T_0 of unit 0 from the job's tweak buffer (XT0), issues one XTS TEXT token
//           per full payload block (block = item XOR T_j, comp.data = T_j, tw_q <= T_j times
//           alpha; at a unit boundary the next unit's T_0 popped instead, XDATA); with a
//           last block of b bytes: the last full block as a return token (XC1), the
//           partial item kept (XC2), the stolen block from the returned block (XC3), the
//           tail of b bytes as a FILL (XC4); then the end marker (FILL, last, sres, the
//           status and phase) with the release of the XTS chain (XEND). A read error item
//           or an abort before XC3 gives the end marker with its status at once (in XC2
//           once the stealing return is in the buffer); tw_q, tw2_q and pm_q are zeroed
//           with every end marker.
// Latency:  one token per cycle; XT0 and unit boundaries wait for the tweak buffer's head;
//           XC3 waits for the return (the AES latency plus about 3 cycles after XC1).
// Handshakes: start_i loads the job (with jice_fmt_la's job registers); cand_valid_o/take_i
//           as in jice_fmt_la; fld_take_o only with fld_valid_i (the head item is the
//           job's); xtw_pop_o only of a valid head; xrel_valid_o pulses with the end
//           marker; end_o is high in the cycle the end marker is taken.
`include "jice_assert.svh"

module jice_fmt_la_xts
  import jice_pkg::*;
  import jice_fmt_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // job start and the current-job registers of jice_fmt_la
    input  logic                     start_i,                   // an XTS job becomes current
    input  logic      [   LEN_W-1:0] start_len_i,               // its PLDLEN, with start_i
    input  logic      [   KEY_W-1:0] key_i,                     // Key1 or its inverse-cipher key
    input  key_size_e                key_size_i,
    input  logic      [  SLOT_W-1:0] slot_i,
    input  dir_e                     dir_i,
    input  du_size_e                 du_size_i,
    input  logic      [   LEN_W-1:0] len_i,                     // PLDLEN (assertions only)
    input  logic      [ CHAIN_W-1:0] chain_i,                   // the job's XTS chain
    input  logic                     xbuf_i,                    // its tweak buffer
    // field item head, the current job's
    input  logic                     fld_valid_i,
    input  fld_item_t                fld_i,
    output logic                     fld_take_o,
    // abort of the job's slot (registered), output-buffer credit
    input  logic                     abort_i,
    input  logic                     credit_avail_i,
    // token candidate
    output logic                     cand_valid_o,
    output tok_t                     cand_o,
    output logic                     cand_credit_o,
    input  logic                     take_i,
    output logic                     end_o,                     // the end marker is taken
    // tweak buffers and release of the XTS chain (jice_fmt_chain)
    input  logic      [XTW_BUFS-1:0] xtw_valid_i,
    input  logic      [   BLK_W-1:0] xtw_i         [XTW_BUFS],
    output logic      [XTW_BUFS-1:0] xtw_pop_o,
    output logic                     xrel_valid_o,
    output logic                     xrel_buf_o
);

  typedef enum logic [2:0] {
    XS_IDLE = 3'd0,  // no XTS job
    XS_T0   = 3'd1,  // XT0: pop T_0 of unit 0
    XS_DATA = 3'd2,  // XDATA: one TEXT token per full block
    XS_C1   = 3'd3,  // XC1: the last full block as a return token
    XS_C2   = 3'd4,  // XC2: take the partial item
    XS_C3   = 3'd5,  // XC3: wait for the return; the stolen block
    XS_C4   = 3'd6,  // XC4: the tail FILL of b bytes
    XS_END  = 3'd7   // XEND: the end marker
  } xts_state_e;

  // What the current cycle does.
  typedef enum logic [2:0] {
    XA_NONE  = 3'd0,
    XA_POP0  = 3'd1,  // pop T_0 of unit 0 (no token)
    XA_TEXT  = 3'd2,  // XTS TEXT token of a full block
    XA_RET   = 3'd3,  // return token of the last full block
    XA_PART  = 3'd4,  // take the partial item (no token)
    XA_STEAL = 3'd5,  // the stolen block
    XA_TAIL  = 3'd6,  // the tail FILL
    XA_END   = 3'd7   // the end marker (normal, error item or abort)
  } xts_act_e;

  localparam int unsigned XREM_W = LEN_W - 4;
  localparam int unsigned UBLK_W = 9;
  localparam logic [UBLK_W-1:0] UBLK_512 = UBLK_W'(512 / BLK_BYTES);
  localparam logic [UBLK_W-1:0] UBLK_4K = UBLK_W'(4096 / BLK_BYTES);
  localparam logic [NBYTES_W-1:0] NBYTES_BLK = NBYTES_W'(BLK_BYTES);

  xts_state_e                state_q;
  xts_state_e                state_d;
  xts_act_e                  act;
  logic       [   BLK_W-1:0] tw_q;
  logic       [   BLK_W-1:0] tw2_q;
  logic       [   BLK_W-1:0] pm_q;
  logic       [   BLK_W-1:0] mask_q;  // bytes 0 .. b-1 of a block
  logic       [NBYTES_W-1:0] nb_q;  // b
  logic       [  XREM_W-1:0] xrem_q;  // full-block items still to take
  logic       [  UBLK_W-1:0] ublk_q;  // blocks left in the current unit
  logic                      cts_q;  // the last unit ends with a stolen block
  logic                      item_v;
  logic                      item_err;
  logic                      head_v;  // the job's tweak buffer holds a word
  logic       [   BLK_W-1:0] head_w;
  logic                      unit_mode;  // DU_SIZE is 512 B or 4 KiB, not the whole payload
  logic                      boundary;  // the head block is the last of a unit, not the last
  logic       [  UBLK_W-1:0] ublk_init;
  logic       [   BLK_W-1:0] alpha_tw;
  logic                      enc;
  logic                      fire;  // the candidate is taken
  logic                      end_err;  // the end marker carries the head error item
  logic                      end_abort;  // the end marker carries the abort
  status_e                   end_status;
  phase_e                    end_phase;
  logic       [   BLK_W-1:0] steal_in;  // stolen block input before the tweak
  logic       [   BLK_W-1:0] t1;  // tweak of the return token

  assign item_v    = fld_valid_i;
  assign item_err  = (fld_i.err != ST_OK);
  assign head_v    = xtw_valid_i[xbuf_i];
  assign head_w    = xtw_i[xbuf_i];
  assign enc       = (dir_i == DIR_ENC);
  assign alpha_tw  = xts_alpha(tw_q);
  assign unit_mode = (du_size_i != DU_WHOLE);
  assign ublk_init = (du_size_i == DU_4K) ? UBLK_4K : UBLK_512;
  assign boundary  = unit_mode && (ublk_q == UBLK_W'(1)) && (xrem_q != XREM_W'(1));

  // ---------------------------------------------------------------------------------------
  // Action of the cycle: an abort or an error item before XC3 ends the job at once, except
  // in XC2, where the end marker (and with it the release of the chain) waits for the
  // stealing return to be in the buffer: the chain unit does not count the XC1 token, so a
  // return after the release could reach a freed or reopened chain.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    act       = XA_NONE;
    end_err   = 1'b0;
    end_abort = 1'b0;
    case (state_q)
      XS_T0, XS_DATA, XS_C1, XS_C2: begin
        if (abort_i) begin
          act       = ((state_q != XS_C2) || head_v) ? XA_END : XA_NONE;
          end_abort = 1'b1;
        end else if (item_v && item_err) begin
          act     = ((state_q != XS_C2) || head_v) ? XA_END : XA_NONE;
          end_err = 1'b1;
        end else begin
          case (state_q)
            XS_T0:   act = head_v ? XA_POP0 : XA_NONE;
            XS_DATA: act = (item_v && (!boundary || head_v)) ? XA_TEXT : XA_NONE;
            XS_C1:   act = item_v ? XA_RET : XA_NONE;
            default: act = item_v ? XA_PART : XA_NONE;
          endcase
        end
      end
      XS_C3: begin
        act = head_v ? XA_STEAL : XA_NONE;
      end
      XS_C4: begin
        act = XA_TAIL;
      end
      XS_END: begin
        act = XA_END;
      end
      default: begin
        act = XA_NONE;
      end
    endcase
  end

  always_comb begin
    end_status = ST_OK;
    end_phase  = PH_NONE;
    if (end_abort) begin
      end_status = ST_ABORTED;
      end_phase  = PH_NONE;
    end else if (end_err) begin
      end_status = fld_i.err;
      end_phase  = fld_i.err_phase;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Candidate token
  // ---------------------------------------------------------------------------------------
  assign cand_credit_o = (act inside {XA_TEXT, XA_STEAL, XA_TAIL, XA_END});
  assign cand_valid_o  = (act inside {XA_TEXT, XA_RET, XA_STEAL, XA_TAIL, XA_END}) &&
                         (!cand_credit_o || credit_avail_i);
  assign fire = take_i && cand_valid_o;
  assign end_o = fire && (act == XA_END);

  // Stealing: encryption takes T_(m-1) for the return and T_m for the stolen block,
  // decryption the other way round.
  assign t1 = enc ? tw_q : alpha_tw;
  assign steal_in = (pm_q & mask_q) | (head_w & ~mask_q);

  always_comb begin
    cand_o             = '0;
    cand_o.key         = key_i;
    cand_o.key_size    = key_size_i;
    cand_o.aes_dir     = enc ? AES_FWD : AES_INV;
    cand_o.comp.chan   = CH_LA;
    cand_o.comp.slot   = slot_i;
    cand_o.comp.dir    = dir_i;
    cand_o.comp.kind   = TOK_TEXT;
    cand_o.comp.xts    = 1'b1;
    cand_o.comp.nbytes = NBYTES_BLK;
    case (act)
      XA_TEXT: begin
        cand_o.block     = fld_i.data ^ tw_q;
        cand_o.comp.data = tw_q;
      end
      XA_RET: begin
        cand_o.block      = fld_i.data ^ t1;
        cand_o.comp.ret   = 1'b1;
        cand_o.comp.chain = chain_i;
        cand_o.comp.data  = t1;
      end
      XA_STEAL: begin
        cand_o.block     = steal_in ^ tw2_q;
        cand_o.comp.data = tw2_q;
      end
      XA_TAIL: begin
        // No cipher: the route stage writes the b bytes of data.
        cand_o.key         = '0;
        cand_o.aes_dir     = AES_FWD;
        cand_o.comp.kind   = TOK_FILL;
        cand_o.comp.nbytes = nb_q;
        cand_o.comp.data   = pm_q;
      end
      default: begin
        // The end marker bypasses the cipher and carries no key.
        cand_o.key             = '0;
        cand_o.aes_dir         = AES_FWD;
        cand_o.comp.kind       = TOK_FILL;
        cand_o.comp.xts        = 1'b0;
        cand_o.comp.last       = 1'b1;
        cand_o.comp.sres       = 1'b1;
        cand_o.comp.nbytes     = '0;
        cand_o.comp.data[7:0]  = end_status;
        cand_o.comp.data[11:8] = end_phase;
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Item take, tweak pops, release
  // ---------------------------------------------------------------------------------------
  assign fld_take_o = (fire && ((act inside {XA_TEXT, XA_RET}) || end_err)) || (act == XA_PART);

  always_comb begin
    xtw_pop_o = '0;
    if ((act == XA_POP0) || (fire && (((act == XA_TEXT) && boundary) || (act == XA_STEAL)))) begin
      xtw_pop_o[xbuf_i] = 1'b1;
    end
  end

  assign xrel_valid_o = end_o;
  assign xrel_buf_o   = xbuf_i;

  // ---------------------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    case (act)
      XA_POP0: begin
        state_d = (cts_q && (xrem_q == XREM_W'(1))) ? XS_C1 : XS_DATA;
      end
      XA_TEXT: begin
        if (fire) begin
          if (cts_q && (xrem_q == XREM_W'(2))) begin
            state_d = XS_C1;
          end else if (xrem_q == XREM_W'(1)) begin
            state_d = XS_END;
          end
        end
      end
      XA_RET: begin
        state_d = fire ? XS_C2 : state_q;
      end
      XA_STEAL: begin
        state_d = fire ? XS_C4 : state_q;
      end
      XA_TAIL: begin
        state_d = fire ? XS_END : state_q;
      end
      XA_END: begin
        state_d = fire ? XS_IDLE : state_q;
      end
      XA_PART: begin
        state_d = XS_C3;
      end
      default: begin
        state_d = state_q;
      end
    endcase
    if (start_i) begin
      state_d = XS_T0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= XS_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job counters: full blocks to take (PLDLEN >> 4, no add), blocks left in the unit, the
  // stealing flag, b and its byte mask (bytes 0 .. b-1, byte 0 in bits [127:120])
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      xrem_q <= start_len_i[LEN_W-1:4];
      cts_q  <= (start_len_i[3:0] != 4'd0);
      nb_q   <= NBYTES_W'(start_len_i[3:0]);
      mask_q <= ~({BLK_W{1'b1}} >> {start_len_i[3:0], 3'b000});
    end else if (fire && (act inside {XA_TEXT, XA_RET})) begin
      xrem_q <= xrem_q - XREM_W'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (act == XA_POP0) begin
      ublk_q <= ublk_init;
    end else if (fire && (act == XA_TEXT)) begin
      ublk_q <= boundary ? ublk_init : (ublk_q - UBLK_W'(1));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tweak registers: T_j, the stolen block's tweak, the partial item and then the tail;
  // key material, zeroed with the end marker
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (end_o) begin
      tw_q <= '0;
    end else if (act == XA_POP0) begin
      tw_q <= head_w;
    end else if (fire && (act == XA_TEXT)) begin
      tw_q <= boundary ? head_w : alpha_tw;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_o) begin
      tw2_q <= '0;
    end else if (fire && (act == XA_RET)) begin
      tw2_q <= enc ? alpha_tw : tw_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_o) begin
      pm_q <= '0;
    end else if (act == XA_PART) begin
      pm_q <= fld_i.data;
    end else if (fire && (act == XA_STEAL)) begin
      pm_q <= head_w & mask_q;
    end
  end

  // Fields of the items that only the assertions read; job fields of other algorithms.
  logic unused_chk;
  assign unused_chk = ^{fld_i.slot, fld_i.fld, fld_i.fld_last, fld_i.job_last, fld_i.nbytes, len_i};

  // ---------------------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic                full_act;  // a TEXT or return token of a full block
  logic                pld_item;  // the head item is a payload item
  logic [   BLK_W-1:0] blk_in;  // the token's block without its item
  logic [   BLK_W-1:0] blk_steal;  // the stolen block's AES input without its input
  logic [XUNITS_W-1:0] pops_q;  // T_0 pops of the job

  assign full_act  = (act inside {XA_TEXT, XA_RET});
  assign pld_item  = (fld_i.fld == FLD_PLD);
  assign blk_in    = cand_o.block ^ fld_i.data;
  assign blk_steal = cand_o.block ^ steal_in;
  logic [XUNITS_W-1:0] nunits;  // units of the job, from PLDLEN and the unit size

  always_comb begin
    case (du_size_i)
      DU_512:  nunits = XUNITS_W'(len_i >> 9) + XUNITS_W'(len_i[8:0] != '0);
      DU_4K:   nunits = XUNITS_W'(len_i >> 12) + XUNITS_W'(len_i[11:0] != '0);
      default: nunits = XUNITS_W'(1);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pops_q <= '0;
    end else if (start_i) begin
      pops_q <= '0;
    end else if ((act == XA_POP0) || (fire && (act == XA_TEXT) && boundary)) begin
      pops_q <= pops_q + XUNITS_W'(1);
    end
  end
`endif

  `JICE_ASSERT_KNOWN(state_known_a, state_q)
  `JICE_ASSERT(take_valid_a, take_i && (state_q != XS_IDLE) |-> cand_valid_o)
  `JICE_ASSERT(credit_a, fire && cand_credit_o |-> credit_avail_i)
  `JICE_ASSERT(start_idle_a, start_i |-> (state_q == XS_IDLE) || end_o)
  // A pop only of a valid head; at most one pop per cycle.
  `JICE_ASSERT(pop_valid_a, (xtw_pop_o != '0) |-> head_v)
  `JICE_ASSERT_ONEHOT0(pop_one_a, xtw_pop_o)
  // Items: the current job's, full blocks before the partial one, the partial one of b bytes.
  `JICE_ASSERT(item_slot_a, fld_take_o |-> fld_valid_i && (fld_i.slot == slot_i))
  `JICE_ASSERT(item_full_a, fld_take_o && full_act |-> pld_item && (fld_i.nbytes == NBYTES_BLK))
  `JICE_ASSERT(item_part_a,
               (act == XA_PART) |-> pld_item && fld_i.job_last && (fld_i.nbytes == nb_q))
  `JICE_ASSERT(item_last_a,
               fire && (act == XA_TEXT) && (xrem_q == XREM_W'(1)) && !cts_q |-> fld_i.job_last)
  // One T_0 popped per unit: every unit's before its first block, all of them by a normal
  // end.
  `JICE_ASSERT(pop_units_a, end_o && (end_status == ST_OK) |-> (pops_q == nunits))
  `JICE_ASSERT(no_text_before_t0_a,
               (state_q == XS_T0) |-> !(cand_valid_o && !end_o && (cand_o.comp.kind == TOK_TEXT)))
  // The return token only when the last unit ends with a stolen block, at its last full
  // block; the stolen block only with the return at the head.
  `JICE_ASSERT(ret_cts_a, fire && (act == XA_RET) |-> cts_q && (xrem_q == XREM_W'(1)))
  `JICE_ASSERT(steal_ret_a, fire && (act == XA_STEAL) |-> head_v && (state_q == XS_C3))
  // XTS TEXT tokens: 16 bytes, comp.data the tweak XOR-ed into the block.
  `JICE_ASSERT(text_bytes_a, cand_valid_o && full_act |-> (cand_o.comp.nbytes == NBYTES_BLK))
  `JICE_ASSERT(text_tweak_a, cand_valid_o && full_act |-> (blk_in == cand_o.comp.data))
  `JICE_ASSERT(steal_tweak_a, cand_valid_o && (act == XA_STEAL) |-> (blk_steal == cand_o.comp.data))
  // Never GHASH-bound; sres only on a FILL with last; the return token without a credit.
  `JICE_ASSERT(no_first_a, cand_valid_o |-> !cand_o.comp.first)
  `JICE_ASSERT(sres_fill_a, cand_valid_o && cand_o.comp.sres |-> (cand_o.comp.kind == TOK_FILL))
  `JICE_ASSERT(sres_last_a, cand_valid_o && cand_o.comp.sres |-> cand_o.comp.last)
  `JICE_ASSERT(ret_no_credit_a, cand_valid_o && cand_o.comp.ret |-> !cand_credit_o)
  // The release comes with the end marker; the tweak registers are zero after it.
  `JICE_ASSERT(rel_end_a, xrel_valid_o |-> fire && cand_o.comp.sres)
  // No release while the stealing return is still due (XC2 without the return at the head).
  `JICE_ASSERT(rel_ret_a, xrel_valid_o && (state_q == XS_C2) |-> head_v)
  `JICE_ASSERT(end_clear_a, end_o |=> (tw_q == '0) && (tw2_q == '0) && (pm_q == '0))
  `JICE_ASSERT(idle_quiet_a,
               (state_q == XS_IDLE) |-> !cand_valid_o && !fld_take_o && (xtw_pop_o == '0))

  `JICE_COVER(c_st_t0, state_q == XS_T0)
  `JICE_COVER(c_st_data, state_q == XS_DATA)
  `JICE_COVER(c_st_c1, state_q == XS_C1)
  `JICE_COVER(c_st_c2, state_q == XS_C2)
  `JICE_COVER(c_st_c3, state_q == XS_C3)
  `JICE_COVER(c_st_c4, state_q == XS_C4)
  `JICE_COVER(c_st_end, state_q == XS_END)
  `JICE_COVER(c_t0_wait, (state_q == XS_T0) && !head_v && !abort_i)
  `JICE_COVER(c_unit_wait, (state_q == XS_DATA) && item_v && !item_err && boundary && !head_v)
  `JICE_COVER(c_unit_next, fire && (act == XA_TEXT) && boundary)
  `JICE_COVER(c_err_data, end_o && end_err && (state_q == XS_DATA))
  `JICE_COVER(c_err_c2, end_o && end_err && (state_q == XS_C2))
  `JICE_COVER(c_abort_t0, end_o && end_abort && (state_q == XS_T0))
  `JICE_COVER(c_abort_data, end_o && end_abort && (state_q == XS_DATA))
  `JICE_COVER(c_abort_c2, end_o && end_abort && (state_q == XS_C2))
  `JICE_COVER(c_abort_c3, abort_i && (state_q == XS_C3))

endmodule : jice_fmt_la_xts
