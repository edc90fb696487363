// jice_fmt_chain: chain unit of the formatter: chain table, ready FIFO, return path, reads
//           tagged by chain, chain ends and results.
// Function: a chain job opened by the token generator (copen) takes the lowest free chain:
//           a key import (jice_fmt_chain_kw, KWRAP_EN) reads its blob and runs its unwrap
//           steps; a CMAC job (jice_fmt_chain_cmac, CMAC_EN) reads and folds its message. An
//           XTS job's tweak chain (jice_fmt_chain_xts, XTS_EN) is opened by the J0 stage
//           (xopen), issues its tweak tokens and returns them into a tweak buffer (xtw).
//           The table holds each chain's state, key, value and subkey, counts its tokens
//           and reads in flight, and pushes each ready chain into the ready FIFO
//           (jice_fmt_chain_rdy), whose head is the candidate. A CMAC chain is free the cycle
//           after its MAC token, an XTS chain once drained after its release (xrel). An
//           early end (read error, SG mismatch, abort, kill) waits for the chain's token and
//           reads, then gives its result (jice_fmt_chain_res; an import first its imp_res).
// Latency:  round trip AES latency + 4 cycles (return register, FIFO, arbiter); open to the
//           blob request 1 cycle, to a CMAC chain's first request 3 cycles.
// Handshakes: cand_*, crd_req_*, imp_res_*, cres_* valid/ready (outputs from flops;
//           cand_o, crd_req_o and cres_o are selects of flops by registers); copen_valid_i
//           only with copen_ready_o, xopen_valid_i only with xopen_ready_o; ret_*, crd
//           items, imp_done_i, kill_*, det_seen_i, cmac_set_*, xtw_pop_i and xrel_* without
//           ready.
`include "jice_assert.svh"

module jice_fmt_chain
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter int unsigned CHAINS   = 16,
    parameter bit          KWRAP_EN = 1'b1,
    parameter bit          CMAC_EN  = 1'b1,
    parameter bit          XTS_EN   = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    // chain open from the look-aside token generator (jice_fmt_la)
    output logic copen_ready_o,  // a chain and the blob request
                                 // register are free
    output logic [CHAIN_W-1:0] copen_chain_o,  // lowest free chain (flops)
    input logic copen_valid_i,
    input fmt_copen_t copen_i,
    input logic imp_nochain_i,  // pulse: an import ended as a NULL
                                // job, opened no chain
    input logic [MAX_SLOTS-1:0] abort_slot_i,  // registered copy of jice_fmt's
    // candidate to the token arbiter (third input)
    output logic cand_valid_o,
    input logic cand_ready_i,
    output tok_t cand_o,
    // return path from the route stage (no backpressure)
    input logic ret_valid_i,
    input chain_ret_t ret_i,
    // reads tagged by chain (jice_rdma)
    output logic crd_req_valid_o,
    input logic crd_req_ready_i,
    output crd_req_t crd_req_o,
    input logic crd_valid_i,  // no backpressure
    input crd_item_t crd_i,
    // import install (jice_ctx key-load sequencer)
    output logic imp_res_valid_o,
    input logic imp_res_ready_i,
    output imp_res_t imp_res_o,
    input logic imp_done_i,  // pulse
    input logic imp_refused_i,  // with imp_done_i: install refused
    // zeroize kill (jice_ctx)
    input logic kill_valid_i,  // pulse
    input logic kill_all_i,
    input logic [CTX_W-1:0] kill_ctx_i,
    // results of chain jobs to the write DMA's detached intake, any chain in DONE
    input logic [MAX_SLOTS-1:0] det_seen_i,  // slot's in-order part passed
    output logic cres_valid_o,
    input logic cres_ready_i,  // taken: the chain is freed
    output chain_res_t cres_o,
    // CMAC: the tag unit's slot registers (direction, tag length, expected MAC)
    output logic cmac_set_valid_o,  // no backpressure
    output tag_cmac_t cmac_set_o,
    // XTS: open from the J0 stage (jice_fmt_iv)
    output logic xopen_ready_o,  // a chain and a buffer free
    output logic [CHAIN_W-1:0] xopen_chain_o,  // flops
    output logic xopen_buf_o,  // tweak buffer (flops)
    input logic xopen_valid_i,
    input xopen_t xopen_i,
    // XTS: tweak buffers to the token generator (jice_fmt_la)
    output logic [XTW_BUFS-1:0] xtw_valid_o,  // head word held
    output logic [BLK_W-1:0] xtw_o[XTW_BUFS],
    input logic [XTW_BUFS-1:0] xtw_pop_i,
    input logic xrel_valid_i,  // pulse: the job ends
    input logic xrel_buf_i  // its buffer (its chain)
);

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain: CHAINS must be 2..MAX_CHAINS")
  `JICE_STATIC_ASSERT(g_alg_chk, KWRAP_EN || CMAC_EN || XTS_EN,
                      "jice_fmt_chain: built only with KWRAP_EN, CMAC_EN or XTS_EN")

  localparam int unsigned CI_W = $clog2(CHAINS);  // index of the per-chain arrays
  localparam int unsigned CNT_W = 3;  // rd_out and tok_out counters
  localparam logic [NBYTES_W-1:0] NBYTES_BLK = NBYTES_W'(BLK_BYTES);
  localparam logic [BLK_W-1:0] PAD_EMPTY = {8'h80, {(BLK_W - 8) {1'b0}}};

  // ---------------------------------------------------------------------------------------
  // Chain table and arrays (flops, indexed by chain)
  // ---------------------------------------------------------------------------------------
  chain_st_e  [ CHAINS-1:0]             st_q;
  chain_st_e  [ CHAINS-1:0]             st_d;
  alg_e       [ CHAINS-1:0]             alg_q;
  logic       [ CHAINS-1:0][SLOT_W-1:0] slot_q;
  logic       [ CHAINS-1:0][ CTX_W-1:0] ctx_q;
  key_size_e  [ CHAINS-1:0]             ks_q;
  aes_dir_e   [ CHAINS-1:0]             adir_q;
  dir_e       [ CHAINS-1:0]             dir_q;
  logic       [ CHAINS-1:0][ CNT_W-1:0] rd_out_q;
  logic       [ CHAINS-1:0][ CNT_W-1:0] rd_out_d;
  logic       [ CHAINS-1:0][ CNT_W-1:0] tok_out_q;
  logic       [ CHAINS-1:0][ CNT_W-1:0] tok_out_d;
  logic       [ CHAINS-1:0]             inq_q;  // index in the ready FIFO
  logic       [ CHAINS-1:0]             inq_d;
  status_e    [ CHAINS-1:0]             res_st_q;
  status_e    [ CHAINS-1:0]             res_st_d;
  phase_e     [ CHAINS-1:0]             res_ph_q;
  phase_e     [ CHAINS-1:0]             res_ph_d;
  logic       [ CHAINS-1:0][ KEY_W-1:0] ckey_q;
  logic       [ CHAINS-1:0][ BLK_W-1:0] cval_q;
  logic       [ CHAINS-1:0][ BLK_W-1:0] ctwk_q;  // CMAC: the subkey K1 or K2
  logic       [ CHAINS-1:0]             cval_we;
  logic       [ CHAINS-1:0]             ckey_we;
  logic       [ CHAINS-1:0]             clr;  // the chain's key, value and subkey are zeroed

  // Events of the cycle, per chain.
  logic       [ CHAINS-1:0]             open_c;
  logic       [ CHAINS-1:0]             take_c;
  logic       [ CHAINS-1:0]             ret_c;
  logic       [ CHAINS-1:0]             item_c;
  logic       [ CHAINS-1:0]             live_c;  // LOAD or RUN: not ended
  logic       [ CHAINS-1:0]             err_c;  // read error item
  logic       [ CHAINS-1:0]             sgm_c;  // CMAC: SG list total mismatch
  logic       [ CHAINS-1:0]             abort_c;
  logic       [ CHAINS-1:0]             kill_c;
  logic       [ CHAINS-1:0]             end_c;  // early end of a live chain
  logic       [ CHAINS-1:0]             mac_c;  // a CMAC chain's MAC token is issued
  logic       [ CHAINS-1:0]             drained_c;  // no token, read, FIFO entry or clear left
  logic       [ CHAINS-1:0]             cres_take_c;
  logic       [ CHAINS-1:0]             is_cm;  // CMAC chain
  logic       [ CHAINS-1:0]             is_kw;  // import chain
  logic       [ CHAINS-1:0]             is_xt;  // XTS chain
  logic       [ CHAINS-1:0]             xo_c;  // XTS: opened by the J0 stage
  logic       [ CHAINS-1:0]             xt_rdy_c;  // XTS: ready, not in the FIFO
  logic       [ CHAINS-1:0]             xt_rel_c;  // XTS: released by the token generator
  logic       [ CHAINS-1:0]             xt_freed_c;  // XTS: leaves ENDW for FREE
  logic       [  BLK_W-1:0]             xt_hd_twk;  // XTS: tweak value of the FIFO head

  // Import engine (jice_fmt_chain_kw) and CMAC part (jice_fmt_chain_cmac).
  logic                                 kw_open;
  logic       [CHAIN_W-1:0]             kw_c;
  logic       [   CI_W-1:0]             kc_i;
  logic                                 kw_open_q;
  logic                                 kw_first;
  logic                                 kw_first_ok;
  logic                                 kw_verdict;
  logic                                 kw_pass;
  logic                                 kw_cval_we;
  logic       [  BLK_W-1:0]             kw_cval_d;
  logic                                 kw_push;
  logic                                 kw_rpush;
  logic                                 imp_hs;
  logic                                 imp_chain;
  logic                                 imp_wait;
  logic                                 cm_open;
  logic                                 cm_req_valid;
  logic                                 cm_req_ready;
  crd_req_t                             cm_req;
  logic                                 cm_fold_valid;
  logic       [CHAIN_W-1:0]             cm_fold_chain;
  logic       [  BLK_W-1:0]             cm_fold_data;
  logic                                 cm_fold_last;
  logic       [ CHAINS-1:0]             cm_mfold;
  logic       [ CHAINS-1:0]             cm_last;
  logic       [ CHAINS-1:0]             cm_ok;
  logic       [ CHAINS-1:0]             cm_sgm;
  logic       [ CHAINS-1:0]             cm_clr;
  logic       [ CHAINS-1:0]             fold_c;
  logic       [ CHAINS-1:0]             cm_req_c;  // a CMAC read request of the chain is made
  logic                                 cm_req_take;  // a CMAC request is made
  logic       [CHAIN_W-1:0]             cm_req_chain;  // ... by this chain

  // Return register: loaded with each return, zeroed in the cycle after.
  logic                                 rret_v_q;
  chain_ret_t                           rret_q;

  logic                                 copen_ready_q;
  logic       [CHAIN_W-1:0]             copen_chain_q;

  assign kw_open = KWRAP_EN && copen_valid_i && alg_import(copen_i.alg);
  assign cm_open = CMAC_EN && copen_valid_i && (copen_i.alg == ALG_CMAC);

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      open_c[c] = copen_valid_i && (copen_chain_q == CHAIN_W'(c));
      is_cm[c]  = CMAC_EN && (alg_q[c] == ALG_CMAC);
      is_kw[c]  = KWRAP_EN && alg_import(alg_q[c]);
      is_xt[c]  = XTS_EN && (alg_q[c] == ALG_XTS);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Open: the lowest free chain, from a registered priority encoder
  // ---------------------------------------------------------------------------------------
  logic                   crd_v_q;
  logic                   crd_v_d;
  crd_req_t               crd_q;
  logic     [CHAIN_W-1:0] free_idx;
  logic                   free_any;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (st_d[c] == CS_FREE) begin
        free_any = 1'b1;
        free_idx = CHAIN_W'(c);
      end
    end
  end

  // The blob request register must be free for the next open's request.
  logic kw_req_ready;

  assign crd_v_d = kw_open || (crd_v_q && !kw_req_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copen_ready_q <= 1'b0;
      copen_chain_q <= '0;
      crd_v_q       <= 1'b0;
    end else begin
      copen_ready_q <= free_any && !crd_v_d;
      copen_chain_q <= free_idx;
      crd_v_q       <= crd_v_d;
    end
  end

  assign copen_ready_o = copen_ready_q;
  assign copen_chain_o = copen_chain_q;

  // The import's blob: one request of the blob length, its own field.
  always_ff @(posedge clk_i) begin
    if (kw_open) begin
      crd_q         <= '0;
      crd_q.chain   <= copen_chain_q;
      crd_q.slot    <= copen_i.slot;
      crd_q.addr    <= copen_i.ptr;
      crd_q.len     <= CRD_LEN_W'(copen_i.len);
      crd_q.fld     <= FLD_PLD;
      crd_q.cont    <= 1'b0;
      crd_q.fend    <= 1'b1;
      crd_q.sgl     <= 1'b0;
      crd_q.axprot  <= copen_i.axprot;
      crd_q.axcache <= copen_i.axcache;
    end
  end

  // One request port for the blob register and the CMAC request register: the one offered
  // stays offered until taken (registered select), else the blob goes first.
  logic sel_kw;
  logic sel_hold_q;
  logic sel_kw_q;

  assign sel_kw          = sel_hold_q ? sel_kw_q : crd_v_q;
  assign crd_req_valid_o = sel_kw ? crd_v_q : cm_req_valid;
  assign crd_req_o       = sel_kw ? crd_q : cm_req;
  assign kw_req_ready    = crd_req_ready_i && sel_kw;
  assign cm_req_ready    = crd_req_ready_i && !sel_kw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_hold_q <= 1'b0;
      sel_kw_q   <= 1'b0;
    end else begin
      sel_hold_q <= crd_req_valid_o && !crd_req_ready_i;
      sel_kw_q   <= sel_kw;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Ready FIFO and candidate (jice_fmt_chain_rdy): the push requests by class; the FIFO
  // head selects the candidate's fields.
  // ---------------------------------------------------------------------------------------
  logic               rdy_out_valid;
  logic [CHAIN_W-1:0] rdy_head;
  logic               rdy_pop;
  logic               head_run;
  logic [ CHAINS-1:0] push_c;
  logic [ CHAINS-1:0] cm_rpush_c;  // a return makes the CMAC chain ready
  logic [ CHAINS-1:0] cm_fpush_c;  // a fold makes it ready
  logic [ CHAINS-1:0] cm_lvl_c;  // ready, not in the FIFO, no event
  logic [ CHAINS-1:0] lvl_c;  // ... or an XTS chain ready
  logic [   CI_W-1:0] hd_i;
  logic               mac_hd;  // the head's token is a MAC token

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      cm_rpush_c[c] = is_cm[c] && ret_c[c] && live_c[c] && !end_c[c] &&
                      (cm_mfold[c] || fold_c[c]) && cm_ok[c];
      cm_fpush_c[c] = is_cm[c] && fold_c[c] && live_c[c] && !end_c[c] && !ret_c[c] &&
                      (tok_out_q[c] == '0) && cm_ok[c];
      cm_lvl_c[c]   = is_cm[c] && (st_q[c] == CS_RUN) && !end_c[c] && cm_mfold[c] &&
                      (tok_out_q[c] == '0) && !inq_q[c] && cm_ok[c];
      lvl_c[c] = cm_lvl_c[c] || (is_xt[c] && xt_rdy_c[c]);
    end
  end

  jice_fmt_chain_rdy #(
      .CHAINS(CHAINS)
  ) u_rdy (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .kw_rpush_i  (kw_rpush),
      .kw_c_i      (kw_c),
      .rpush_i     (cm_rpush_c),
      .fpush_i     (cm_fpush_c),
      .kw_push_i   (kw_push),
      .lvl_i       (lvl_c),
      .first_ok_o  (kw_first_ok),
      .push_c_o    (push_c),
      .head_valid_o(rdy_out_valid),
      .head_o      (rdy_head),
      .head_run_i  (head_run),
      .cand_ready_i(cand_ready_i),
      .pop_o       (rdy_pop)
  );

  assign hd_i         = CI_W'(rdy_head);
  assign head_run     = (st_q[hd_i] == CS_RUN);
  assign cand_valid_o = rdy_out_valid && head_run;
  assign mac_hd       = is_cm[hd_i] && cm_last[hd_i];

  always_comb begin
    cand_o             = '0;
    cand_o.block       = is_xt[hd_i] ? xt_hd_twk : cval_q[hd_i];
    cand_o.key         = ckey_q[hd_i];
    cand_o.key_size    = ks_q[hd_i];
    cand_o.aes_dir     = adir_q[hd_i];
    cand_o.comp.ret    = !mac_hd;
    cand_o.comp.mac    = mac_hd;
    cand_o.comp.chain  = rdy_head;
    cand_o.comp.kind   = TOK_TEXT;
    cand_o.comp.chan   = CH_LA;
    cand_o.comp.slot   = slot_q[hd_i];
    cand_o.comp.dir    = dir_q[hd_i];
    cand_o.comp.nbytes = NBYTES_BLK;
  end

  // ---------------------------------------------------------------------------------------
  // Return register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rret_v_q <= 1'b0;
    end else begin
      rret_v_q <= ret_valid_i;
    end
  end

  // Zero in the cycle after each return: no step value stays here.
  always_ff @(posedge clk_i) begin
    if (ret_valid_i || rret_v_q) begin
      rret_q <= ret_valid_i ? ret_i : '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Events per chain and the ends of a chain
  // ---------------------------------------------------------------------------------------
  // Events from the table's flops and the inputs; the CMAC part's events (its folds, its
  // requests, its SG checks, which depend on live_c) in blocks of their own.
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      take_c[c]  = cand_valid_o && cand_ready_i && (rdy_head == CHAIN_W'(c));
      mac_c[c]   = take_c[c] && is_cm[c] && cm_last[c];
      ret_c[c]   = rret_v_q && (rret_q.chain == CHAIN_W'(c));
      item_c[c]  = crd_valid_i && (crd_i.chain == CHAIN_W'(c));
      live_c[c]  = (st_q[c] == CS_LOAD) || (st_q[c] == CS_RUN);
      err_c[c]   = item_c[c] && (crd_i.err != ST_OK);
      abort_c[c] = abort_slot_i[slot_q[c]];
      kill_c[c]  = kill_valid_i && (kill_all_i || (kill_ctx_i == ctx_q[c]));
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      sgm_c[c] = is_cm[c] && cm_sgm[c];
      // The MAC token's issue is the normal end: an end cause of the same cycle is too
      // late (the job is past the point of abort). An XTS chain ends only at its release.
      end_c[c]     = live_c[c] && !mac_c[c] &&
                     (is_xt[c] ? xt_rel_c[c] : (err_c[c] || sgm_c[c] || abort_c[c] || kill_c[c]));
      drained_c[c] = (tok_out_q[c] == '0) && (rd_out_q[c] == '0) && !inq_q[c] && !cm_clr[c];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      fold_c[c]   = cm_fold_valid && (cm_fold_chain == CHAIN_W'(c));
      cm_req_c[c] = cm_req_take && (cm_req_chain == CHAIN_W'(c));
    end
  end

  // Counters: tokens between the arbiter and their return (the MAC token does not return;
  // the XTS stealing return, with no token of the chain in flight, was issued by the token
  // generator), reads not yet ended by their last item (a CMAC request from its taking into
  // the CMAC request register), the index in the ready FIFO.
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      tok_out_d[c] = tok_out_q[c] + CNT_W'(take_c[c] && !mac_c[c]) -
                     CNT_W'(ret_c[c] && (tok_out_q[c] != '0));
      rd_out_d[c] = rd_out_q[c] + CNT_W'(cm_req_c[c]) - CNT_W'(item_c[c] && crd_i.last);
      if (open_c[c]) begin
        rd_out_d[c] = kw_open ? CNT_W'(1) : '0;
      end
      inq_d[c] = inq_q[c];
      if (push_c[c]) begin
        inq_d[c] = 1'b1;
      end else if (rdy_pop && (rdy_head == CHAIN_W'(c))) begin
        inq_d[c] = 1'b0;
      end
    end
  end

  // Phase of a read error: the blob of an import; the SG list, the expected MAC or the
  // message of a CMAC chain.
  function automatic phase_e err_phase(logic cmac, logic sgl, fld_e fld);
    if (!cmac) begin
      return PH_BLOB;
    end else if (sgl) begin
      return PH_SG;
    end else if (fld == FLD_TAG) begin
      return PH_ETAG;
    end
    return PH_PLD;
  endfunction

  // Chain state and result. The first cause of an end wins: a read error, then an SG
  // mismatch, then an abort, then a zeroize kill; an import past its verdict and a CMAC
  // chain past its MAC token are no longer live, so neither an abort nor a kill reaches
  // them.
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      st_d[c]     = st_q[c];
      res_st_d[c] = res_st_q[c];
      res_ph_d[c] = res_ph_q[c];
      case (st_q[c])
        CS_FREE: begin
          if (open_c[c]) begin
            // A CMAC chain of the empty message is ready at the open.
            st_d[c]     = (cm_open && (copen_i.len == '0)) ? CS_RUN : CS_LOAD;
            res_st_d[c] = ST_OK;
            res_ph_d[c] = PH_NONE;
          end else if (xo_c[c]) begin
            st_d[c]     = CS_RUN;
            res_st_d[c] = ST_OK;
            res_ph_d[c] = PH_NONE;
          end
        end
        CS_LOAD, CS_RUN: begin
          if (end_c[c]) begin
            st_d[c] = CS_ENDW;
            if (err_c[c]) begin
              res_st_d[c] = crd_i.err;
              res_ph_d[c] = err_phase(is_cm[c], crd_i.sgl, crd_i.fld);
            end else if (sgm_c[c]) begin
              res_st_d[c] = ST_SG_MISMATCH;
              res_ph_d[c] = PH_SG;
            end else if (abort_c[c]) begin
              res_st_d[c] = ST_ABORTED;
              res_ph_d[c] = PH_NONE;
            end else begin
              res_st_d[c] = ST_CTX_INVALID;
              res_ph_d[c] = PH_NONE;
            end
          end else if (mac_c[c]) begin
            // The result comes from the tag unit; nothing of the chain is outstanding.
            st_d[c] = CS_FREE;
          end else if (fold_c[c] && is_cm[c]) begin
            st_d[c] = CS_RUN;
          end else if (kw_first && (kw_c == CHAIN_W'(c))) begin
            st_d[c] = CS_RUN;
          end else if (kw_verdict && (kw_c == CHAIN_W'(c))) begin
            st_d[c]     = CS_ENDW;
            res_st_d[c] = kw_pass ? ST_OK : ST_UNWRAP_FAIL;
            res_ph_d[c] = PH_NONE;
          end
        end
        CS_ENDW: begin
          // An import gives its imp_res once drained (loaded at the verdict already when
          // it passed or failed its checks) and waits for imp_done_i in INST; any other
          // chain job offers its result once drained; an XTS chain gives none.
          if (is_kw[c]) begin
            if (imp_hs && imp_chain && (kw_c == CHAIN_W'(c))) begin
              st_d[c] = CS_INST;
            end
          end else if (drained_c[c]) begin
            st_d[c] = is_xt[c] ? CS_FREE : CS_DONE;
          end
        end
        CS_INST: begin
          if (imp_done_i && imp_wait && imp_chain && (kw_c == CHAIN_W'(c))) begin
            st_d[c] = CS_DONE;
            if (imp_refused_i) begin
              res_st_d[c] = ST_KEY_REFUSED;
              res_ph_d[c] = PH_NONE;
            end
          end
        end
        CS_DONE: begin
          if (cres_take_c[c]) begin
            st_d[c] = CS_FREE;
          end
        end
        default: begin
          st_d[c] = CS_FREE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CHAINS; c++) begin
        st_q[c] <= CS_FREE;
      end
      tok_out_q <= '0;
      rd_out_q  <= '0;
      inq_q     <= '0;
    end else begin
      st_q      <= st_d;
      tok_out_q <= tok_out_d;
      rd_out_q  <= rd_out_d;
      inq_q     <= inq_d;
    end
  end

  // Fields loaded at the open; the result with the state.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (open_c[c]) begin
        alg_q[c]  <= copen_i.alg;
        slot_q[c] <= copen_i.slot;
        ctx_q[c]  <= copen_i.ctx;
        ks_q[c]   <= copen_i.key_size;
        adir_q[c] <= copen_i.aes_dir;
        dir_q[c]  <= copen_i.dir;
      end else if (xo_c[c]) begin
        // An XTS chain: forward cipher under Key2; xopen_t has no direction.
        alg_q[c]  <= ALG_XTS;
        slot_q[c] <= xopen_i.slot;
        ctx_q[c]  <= '0;
        ks_q[c]   <= xopen_i.key_size;
        adir_q[c] <= AES_FWD;
        dir_q[c]  <= DIR_ENC;
      end
      if (st_d[c] != st_q[c]) begin
        res_st_q[c] <= res_st_d[c];
        res_ph_q[c] <= res_ph_d[c];
      end
    end
  end

  // Key, value and subkey arrays. A chain's key and subkey are written at its open and
  // zeroed at its end (an early end, an import's verdict, a CMAC chain's MAC token). Its
  // value is zeroed at the open (a CMAC chain of the empty message: the padded block with
  // the subkey), when its token is issued and at its end; otherwise the import's steps
  // write it, and a CMAC chain XORs each folded block (M_n with the subkey) and each
  // returned block into it.
  logic [ BLK_W-1:0] fold_x;  // the fold's block, with the subkey for M_n
  logic [CHAINS-1:0] cm_xor;

  assign fold_x = cm_fold_data ^ (cm_fold_last ? ctwk_q[CI_W'(cm_fold_chain)] : '0);

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      clr[c] = end_c[c] || (kw_verdict && (kw_c == CHAIN_W'(c))) || mac_c[c];
      ckey_we[c] = open_c[c] || xo_c[c] || clr[c];
      cm_xor[c] = is_cm[c] && live_c[c] && (fold_c[c] || ret_c[c]);
      cval_we[c] = open_c[c] || xo_c[c] || clr[c] || take_c[c] || cm_xor[c] ||
                   (kw_cval_we && (kw_c == CHAIN_W'(c)));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (ckey_we[c]) begin
        ckey_q[c] <= clr[c] ? '0 : (xo_c[c] ? xopen_i.key : copen_i.key);
      end
      if (cval_we[c]) begin
        if (open_c[c]) begin
          cval_q[c] <= (cm_open && (copen_i.len == '0)) ? (PAD_EMPTY ^ copen_i.aux) : '0;
        end else if (clr[c] || take_c[c] || xo_c[c]) begin
          cval_q[c] <= '0;
        end else if (cm_xor[c]) begin
          cval_q[c] <= cval_q[c] ^ (fold_c[c] ? fold_x : '0) ^ (ret_c[c] ? rret_q.block : '0);
        end else begin
          cval_q[c] <= kw_cval_d;
        end
      end
    end
  end

  if (CMAC_EN) begin : g_ctwk
    always_ff @(posedge clk_i) begin
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (open_c[c] || xo_c[c] || clr[c]) begin
          ctwk_q[c] <= (open_c[c] && cm_open) ? copen_i.aux : '0;
        end
      end
    end
  end else begin : g_no_ctwk
    assign ctwk_q = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Key import (KWRAP_EN)
  // ---------------------------------------------------------------------------------------
  assign kc_i = CI_W'(kw_c);

  if (KWRAP_EN) begin : g_kw
    jice_fmt_chain_kw #(
        .CHAINS(CHAINS)
    ) u_kw (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .open_valid_i   (kw_open),
        .open_chain_i   (copen_chain_q),
        .open_i         (copen_i),
        .imp_nochain_i  (imp_nochain_i),
        .kw_c_o         (kw_c),
        .kw_open_o      (kw_open_q),
        .c_live_i       (live_c[kc_i]),
        .c_end_i        (end_c[kc_i]),
        .c_item_i       (item_c[kc_i]),
        .c_err_i        (err_c[kc_i]),
        .c_ret_i        (ret_c[kc_i]),
        .c_take_i       (take_c[kc_i]),
        .c_free_i       (cres_take_c[kc_i]),
        .c_drained_i    (drained_c[kc_i]),
        .c_endw_i       (st_q[kc_i] == CS_ENDW),
        .c_kill_i       (kill_c[kc_i]),
        .c_cval_hi_i    (cval_q[kc_i][BLK_W-1:64]),
        .crd_data_i     (crd_i.data),
        .crd_last_i     (crd_i.last),
        .ret_block_i    (rret_q.block),
        .first_ok_i     (kw_first_ok),
        .first_o        (kw_first),
        .verdict_o      (kw_verdict),
        .pass_o         (kw_pass),
        .cval_we_o      (kw_cval_we),
        .cval_o         (kw_cval_d),
        .push_o         (kw_push),
        .rpush_o        (kw_rpush),
        .imp_hs_o       (imp_hs),
        .imp_chain_o    (imp_chain),
        .imp_wait_o     (imp_wait),
        .imp_res_valid_o(imp_res_valid_o),
        .imp_res_ready_i(imp_res_ready_i),
        .imp_res_o      (imp_res_o),
        .imp_done_i     (imp_done_i),
        .imp_refused_i  (imp_refused_i)
    );
  end else begin : g_no_kw
    assign kw_c            = '0;
    assign kw_open_q       = 1'b0;
    assign kw_first        = 1'b0;
    assign kw_verdict      = 1'b0;
    assign kw_pass         = 1'b0;
    assign kw_cval_we      = 1'b0;
    assign kw_cval_d       = '0;
    assign kw_push         = 1'b0;
    assign kw_rpush        = 1'b0;
    assign imp_hs          = 1'b0;
    assign imp_chain       = 1'b0;
    assign imp_wait        = 1'b0;
    assign imp_res_valid_o = 1'b0;
    assign imp_res_o       = '0;

    logic unused_kw;
    assign unused_kw = ^{imp_nochain_i, imp_res_ready_i, imp_done_i, imp_refused_i, kw_first_ok,
                         copen_i.attr, crd_i.data, kc_i};
  end

  // ---------------------------------------------------------------------------------------
  // AES-CMAC (CMAC_EN)
  // ---------------------------------------------------------------------------------------
  if (CMAC_EN) begin : g_cmac
    jice_fmt_chain_cmac #(
        .CHAINS(CHAINS)
    ) u_cmac (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .open_valid_i    (cm_open),
        .open_chain_i    (copen_chain_q),
        .open_i          (copen_i),
        .cmac_i          (is_cm),
        .live_i          (live_c),
        .end_i           (end_c),
        .slot_i          (slot_q),
        .tok_out_i       (tok_out_q),
        .rd_out_i        (rd_out_q),
        .take_valid_i    (cand_valid_o && cand_ready_i),
        .take_chain_i    (rdy_head),
        .crd_valid_i     (crd_valid_i),
        .crd_i           (crd_i),
        .req_valid_o     (cm_req_valid),
        .req_ready_i     (cm_req_ready),
        .req_o           (cm_req),
        .req_take_o      (cm_req_take),
        .req_chain_o     (cm_req_chain),
        .fold_valid_o    (cm_fold_valid),
        .fold_chain_o    (cm_fold_chain),
        .fold_data_o     (cm_fold_data),
        .fold_last_o     (cm_fold_last),
        .mfold_o         (cm_mfold),
        .last_o          (cm_last),
        .ok_o            (cm_ok),
        .sgm_o           (cm_sgm),
        .clr_pend_o      (cm_clr),
        .cmac_set_valid_o(cmac_set_valid_o),
        .cmac_set_o      (cmac_set_o)
    );
  end else begin : g_no_cmac
    assign cm_req_valid     = 1'b0;
    assign cm_req           = '0;
    assign cm_req_take      = 1'b0;
    assign cm_req_chain     = '0;
    assign cm_fold_valid    = 1'b0;
    assign cm_fold_chain    = '0;
    assign cm_fold_data     = '0;
    assign cm_fold_last     = 1'b0;
    assign cm_mfold         = '0;
    assign cm_last          = '0;
    assign cm_ok            = '0;
    assign cm_sgm           = '0;
    assign cm_clr           = '0;
    assign cmac_set_valid_o = 1'b0;
    assign cmac_set_o       = '0;

    logic unused_cm;
    assign unused_cm = ^{cm_req_ready, copen_i.aux, copen_i.tag_len, copen_i.sg, copen_i.sg_cnt,
                         crd_i.fld, crd_i.sgl};
  end

  // ---------------------------------------------------------------------------------------
  // AES-XTS tweak chains (XTS_EN)
  // ---------------------------------------------------------------------------------------
  if (XTS_EN) begin : g_xts
    logic [CHAINS-1:0] xt_free_nxt;

    always_comb begin
      for (int unsigned c = 0; c < CHAINS; c++) begin
        xt_free_nxt[c] = (st_d[c] == CS_FREE);
        xt_freed_c[c]  = is_xt[c] && (st_q[c] == CS_ENDW) && (st_d[c] == CS_FREE);
      end
    end

    jice_fmt_chain_xts #(
        .CHAINS(CHAINS)
    ) u_xts (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .free_i       (xt_free_nxt),
        .xopen_ready_o(xopen_ready_o),
        .xopen_chain_o(xopen_chain_o),
        .xopen_buf_o  (xopen_buf_o),
        .xopen_valid_i(xopen_valid_i),
        .xopen_i      (xopen_i),
        .open_o       (xo_c),
        .inq_i        (inq_q),
        .freed_i      (xt_freed_c),
        .take_valid_i (cand_valid_o && cand_ready_i),
        .take_chain_i (rdy_head),
        .ret_valid_i  (rret_v_q),
        .ret_i        (rret_q),
        .hd_i         (rdy_head),
        .rdy_o        (xt_rdy_c),
        .rel_o        (xt_rel_c),
        .hd_twk_o     (xt_hd_twk),
        .xtw_valid_o  (xtw_valid_o),
        .xtw_o        (xtw_o),
        .xtw_pop_i    (xtw_pop_i),
        .xrel_valid_i (xrel_valid_i),
        .xrel_buf_i   (xrel_buf_i)
    );
  end else begin : g_no_xts
    assign xopen_ready_o = 1'b0;
    assign xopen_chain_o = '0;
    assign xopen_buf_o   = 1'b0;
    assign xo_c          = '0;
    assign xt_rdy_c      = '0;
    assign xt_rel_c      = '0;
    assign xt_freed_c    = '0;
    assign xt_hd_twk     = '0;
    assign xtw_valid_o   = '0;
    for (genvar x = 0; x < XTW_BUFS; x++) begin : g_tw
      assign xtw_o[x] = '0;
    end

    logic unused_xt;
    assign unused_xt = ^{xopen_valid_i, xopen_i, xtw_pop_i, xrel_valid_i, xrel_buf_i, xt_freed_c};
  end

  // ---------------------------------------------------------------------------------------
  // Results to the write DMA (jice_fmt_chain_res)
  // ---------------------------------------------------------------------------------------
  logic [ CHAINS-1:0] done_c;
  logic [CHAIN_W-1:0] cres_idx;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      done_c[c] = (st_q[c] == CS_DONE);
    end
  end

  jice_fmt_chain_res #(
      .CHAINS(CHAINS)
  ) u_res (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .done_i      (done_c),
      .slot_i      (slot_q),
      .res_st_i    (res_st_q),
      .res_ph_i    (res_ph_q),
      .det_seen_i  (det_seen_i),
      .cres_valid_o(cres_valid_o),
      .cres_ready_i(cres_ready_i),
      .cres_o      (cres_o),
      .take_o      (cres_take_c),
      .idx_o       (cres_idx)
  );

  // The offered chain's index is read by the assertions and cover points only.
  logic unused_res;
  assign unused_res = ^cres_idx;

`ifndef SYNTHESIS
  logic            cres_hs;
  logic [CI_W-1:0] cr_i;

  assign cr_i    = CI_W'(cres_idx);
  assign cres_hs = cres_valid_o && cres_ready_i;
`endif

  // The item's byte count is checked by the assertions only; the FIFO's room likewise.
  logic unused_in;
  assign unused_in = ^{crd_i.nbytes, kw_open_q};

  // ---------------------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(in_valid_known_a, {copen_valid_i, imp_nochain_i, ret_valid_i, crd_valid_i,
                                        imp_done_i, kill_valid_i, cand_ready_i})
  `JICE_ASSERT_KNOWN(out_valid_known_a, {copen_ready_o, cand_valid_o, crd_req_valid_o,
                                         imp_res_valid_o, cres_valid_o, cmac_set_valid_o})
  `JICE_ASSERT(cand_known_a, cand_valid_o |-> !$isunknown(cand_o))
  `JICE_ASSERT_HS(crd_req_hs, crd_req_valid_o, crd_req_ready_i, crd_req_o)
  // The candidate stays, unchanged, until taken, unless its chain ends meanwhile.
  `JICE_ASSERT(cand_hold_a, cand_valid_o && !cand_ready_i && !end_c[hd_i] |=> cand_valid_o)
  `JICE_ASSERT(cand_stable_a, cand_valid_o && !cand_ready_i && !end_c[hd_i] |=> $stable(cand_o))
  // Opens: only with copen_ready_o, only of a free chain; the named chain is free; only the
  // algorithms built, an import under an inverse-cipher key, CMAC under a forward key.
  `JICE_ASSERT(copen_ready_a, copen_valid_i |-> copen_ready_o)
  `JICE_ASSERT(copen_free_a, copen_ready_o |-> (st_q[CI_W'(copen_chain_o)] == CS_FREE))
  `JICE_ASSERT(copen_range_a, copen_ready_o |-> (32'(copen_chain_o) < CHAINS))
  `JICE_ASSERT(copen_alg_a, copen_valid_i |-> kw_open || cm_open)
  `JICE_ASSERT(copen_dir_a, cm_open |-> (copen_i.aes_dir == AES_FWD))
  // XTS opens: the named chain is free and differs from the token generator's in a cycle
  // with both opens.
  `JICE_ASSERT(xopen_free_a, xopen_ready_o |-> (st_q[CI_W'(xopen_chain_o)] == CS_FREE))
  `JICE_ASSERT(xopen_two_a, copen_valid_i && xopen_valid_i |-> (copen_chain_o != xopen_chain_o))
  // At most XTW_BUFS XTS chains open; no read of an XTS chain.
`ifndef SYNTHESIS
  logic [CHAINS-1:0] xt_open_c;  // an XTS chain not FREE

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      xt_open_c[c] = is_xt[c] && (st_q[c] != CS_FREE);
    end
  end
`endif

  `JICE_ASSERT(xts_open_a, $countones(xt_open_c) <= XTW_BUFS)
  `JICE_ASSERT(xts_req_a, crd_req_valid_o |-> !is_xt[CI_W'(crd_req_o.chain)])
  `JICE_ASSERT(xts_item_a, crd_valid_i |-> !is_xt[CI_W'(crd_i.chain)])
  // Returns and read items only for a chain that has a token or a read outstanding (or, for
  // a running XTS chain, the stealing return of the token generator's XC1 token).
`ifndef SYNTHESIS
  logic [CI_W-1:0] rr_i;  // chain of the return register

  assign rr_i = CI_W'(rret_q.chain);
`endif

  `JICE_ASSERT(ret_out_a,
               rret_v_q |-> (tok_out_q[rr_i] != '0) || (is_xt[rr_i] && (st_q[rr_i] == CS_RUN)))
  `JICE_ASSERT(item_out_a, crd_valid_i |-> (rd_out_q[CI_W'(crd_i.chain)] != '0))
  `JICE_ASSERT(ret_range_a, ret_valid_i |-> (32'(ret_i.chain) < CHAINS))
  `JICE_ASSERT(item_range_a, crd_valid_i |-> (32'(crd_i.chain) < CHAINS))
  `JICE_ASSERT(item_dense_a, crd_valid_i && !crd_i.last |-> (crd_i.nbytes == NBYTES_BLK))
  `JICE_ASSERT(item_err_a,
               crd_valid_i && (crd_i.err != ST_OK) |-> crd_i.last && (crd_i.nbytes == '0))
  // The ready FIFO never overflows and holds no chain twice.
  `JICE_ASSERT(push_once_a, (push_c & inq_q) == '0)
  // Results: only of a drained chain in DONE whose slot passed the write DMA.
  `JICE_ASSERT(
      cres_done_a,
      cres_valid_o |-> (st_q[cr_i] == CS_DONE) && drained_c[cr_i] && det_seen_i[slot_q[cr_i]])
  `JICE_ASSERT(cres_slot_a, cres_valid_o |-> (cres_o.slot == slot_q[cr_i]))
  // A CMAC chain that issued its MAC token is free in the next cycle (no result of it).
  `JICE_ASSERT(mac_free_a, (mac_c != '0) |-> (st_d[hd_i] == CS_FREE))

  for (genvar g = 0; g < CHAINS; g++) begin : g_chk
    // One token in flight per chain (none after a MAC token; up to XTW_DEPTH tweak tokens of
    // an XTS chain); at most four CMAC reads, one read of an import.
    `JICE_ASSERT(tok_out_a, tok_out_q[g] <= (is_xt[g] ? CNT_W'(XTW_DEPTH) : CNT_W'(1)))
    `JICE_ASSERT(rd_out_a, rd_out_q[g] <= (is_kw[g] ? CNT_W'(1) : CNT_W'(4)))
    `JICE_ASSERT(endw_a, (st_q[g] == CS_ENDW) && (st_d[g] != CS_ENDW) |-> drained_c[g])
    `JICE_ASSERT(imp_done_st_a,
                 (st_d[g] == CS_DONE) && (st_q[g] != CS_DONE) && is_kw[g]
                 |-> (st_q[g] == CS_INST) && imp_done_i)
    // A CMAC chain: the MAC token only with its conditions; it is freed with nothing
    // outstanding.
    `JICE_ASSERT(mac_ok_a, mac_c[g] |-> cm_ok[g] && (rd_out_q[g] == '0) && (tok_out_q[g] == '0))
    `JICE_ASSERT(cm_take_a, take_c[g] && is_cm[g] |-> cm_mfold[g] && (tok_out_q[g] == '0))
  end

`ifndef SYNTHESIS
  // Key material: the arrays of a chain opened since reset are zero in FREE, ENDW, INST and
  // DONE (the data arrays are not reset); a CMAC chain's value is zero while its token is
  // in flight and no fold has come since the issue; the return register is zero in every
  // cycle without a return.
  logic [CHAINS-1:0] used_q;
  logic              ret_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q     <= '0;
      ret_used_q <= 1'b0;
    end else begin
      used_q     <= used_q | open_c | xo_c;
      ret_used_q <= ret_used_q || ret_valid_i;
    end
  end

  for (genvar g = 0; g < CHAINS; g++) begin : g_key_chk
    `JICE_ASSERT(key_zero_a,
                 used_q[g] && (st_q[g] inside {CS_FREE, CS_ENDW, CS_INST, CS_DONE})
                 |-> (ckey_q[g] == '0) && (cval_q[g] == '0) && (ctwk_q[g] == '0))
    `JICE_ASSERT(
        cval_zero_a,
        is_cm[g] && live_c[g] && (tok_out_q[g] != '0) && !cm_mfold[g] |-> (cval_q[g] == '0))
  end

  `JICE_ASSERT(rret_zero_a, ret_used_q && !rret_v_q |-> (rret_q == '0))
`endif

`ifndef SYNTHESIS
  logic [CHAINS-1:0] run_c;  // in RUN
  logic [CHAINS-1:0] tok_c;  // a token in flight

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      run_c[c] = (st_q[c] == CS_RUN);
      tok_c[c] = (tok_out_q[c] != '0);
    end
  end
`endif

  `JICE_COVER(c_blob_slverr, kw_open_q && err_c[kc_i] && (crd_i.err == ST_RD_SLVERR))
  `JICE_COVER(c_blob_decerr, kw_open_q && err_c[kc_i] && (crd_i.err == ST_RD_DECERR))
  `JICE_COVER(c_abort_load, kw_open_q && (st_q[kc_i] == CS_LOAD) && abort_c[kc_i])
  `JICE_COVER(c_abort_run, kw_open_q && (st_q[kc_i] == CS_RUN) && abort_c[kc_i])
  `JICE_COVER(c_abort_inst, kw_open_q && (st_q[kc_i] == CS_INST) && abort_c[kc_i])
  `JICE_COVER(c_endw_tok, kw_open_q && (st_q[kc_i] == CS_ENDW) && (tok_out_q[kc_i] != '0))
  `JICE_COVER(c_res_wait_det, kw_open_q && (st_q[kc_i] == CS_DONE) && !det_seen_i[slot_q[kc_i]])
  // CMAC
  `JICE_COVER(c_cm_gen, (mac_c != '0) && (dir_q[hd_i] == DIR_ENC))
  `JICE_COVER(c_cm_ver, (mac_c != '0) && (dir_q[hd_i] == DIR_DEC))
  `JICE_COVER(c_cm_two_ready, (cm_rpush_c != '0) && ((cm_fpush_c != '0) || (cm_lvl_c != '0)))

`ifndef SYNTHESIS
  logic cm_err;  // a read error item of a CMAC chain

  assign cm_err = crd_valid_i && (crd_i.err != ST_OK) && is_cm[CI_W'(crd_i.chain)];
`endif

  `JICE_COVER(c_cm_err_pld, cm_err && !crd_i.sgl && (crd_i.fld == FLD_PLD))
  `JICE_COVER(c_cm_err_sg, cm_err && crd_i.sgl)
  `JICE_COVER(c_cm_err_tag, cm_err && (crd_i.fld == FLD_TAG))
  `JICE_COVER(c_cm_abort_load, (end_c & is_cm & abort_c & ~run_c) != '0)
  `JICE_COVER(c_cm_abort_run, (end_c & is_cm & abort_c & run_c) != '0)
  `JICE_COVER(c_cm_kill_tok, (end_c & is_cm & kill_c & tok_c) != '0)
  `JICE_COVER(c_cm_sgm, (end_c & sgm_c) != '0)
  `JICE_COVER(c_cm_endw_tok, (end_c & is_cm & tok_c) != '0)
  `JICE_COVER(c_cm_res_two, cres_hs && cres_valid_o && $past(cres_hs))

endmodule : jice_fmt_chain
