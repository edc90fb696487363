// jice_fmt_chain_cmac: AES-CMAC part of the chain unit (NIST SP 800-38B): message reads,
//           per-chain message buffer, folds, and the tag unit's CMAC port.
// Function: per CMAC chain, requests the message (then on verify the expected MAC) through
//           the chain read port, from the descriptor's pointer or its source SG list (one
//           entry of look-ahead), each request only with buffer room for the words it
//           completes; one request per cycle from a round-robin arbiter with a registered
//           grant. Message items enter the chain's ring in cmsg (a jice_ram_1r1w, CMSG_WORDS
//           words per chain) or, when the chain waits for that very block, are folded from
//           the item register (bypass). The fold path (round-robin, registered grant, RAM
//           output registered) gives the chain table one block per cycle to XOR into the
//           chain value, M_n with its 10* padding (the table adds the subkey). The expected
//           MAC item, the generate record of each MAC token and the clear of an early end go
//           to the tag unit on cmac_set_o. The SG field totals are checked here.
// Latency:  open to the first request 3 cycles; grant to fold 2 cycles; item to bypass fold
//           1 cycle; a chain's next request at least 4 cycles after its last.
// Handshakes: req_* valid/ready (from flops); crd items, folds and cmac_set_* have no ready.
`include "jice_assert.svh"

module jice_fmt_chain_cmac
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter  int unsigned CHAINS = 16,
    localparam int unsigned CNT_W  = 3,              // rd_out and tok_out counters
    localparam int unsigned CI_W   = $clog2(CHAINS)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // open of a CMAC chain (the token generator's open, ALG_CMAC)
    input  logic                                 open_valid_i,
    input  logic       [CHAIN_W-1:0]             open_chain_i,
    input  fmt_copen_t                           open_i,
    // chain table state (flops) and events of the cycle
    input  logic       [ CHAINS-1:0]             cmac_i,            // the chain is a CMAC chain
    input  logic       [ CHAINS-1:0]             live_i,            // LOAD or RUN
    input  logic       [ CHAINS-1:0]             end_i,             // ends early this cycle
    input  logic       [ CHAINS-1:0][SLOT_W-1:0] slot_i,
    input  logic       [ CHAINS-1:0][ CNT_W-1:0] tok_out_i,
    input  logic       [ CHAINS-1:0][ CNT_W-1:0] rd_out_i,
    input  logic                                 take_valid_i,      // a chain token is issued
    input  logic       [CHAIN_W-1:0]             take_chain_i,
    // read items of the chain port (no backpressure)
    input  logic                                 crd_valid_i,
    input  crd_item_t                            crd_i,
    // read requests
    output logic                                 req_valid_o,
    input  logic                                 req_ready_i,
    output crd_req_t                             req_o,
    output logic                                 req_take_o,        // a request enters req_o
    output logic       [CHAIN_W-1:0]             req_chain_o,       // ... of this chain
    // fold into the chain value (no backpressure)
    output logic                                 fold_valid_o,
    output logic       [CHAIN_W-1:0]             fold_chain_o,
    output logic       [  BLK_W-1:0]             fold_data_o,       // M_i; M_n padded
    output logic                                 fold_last_o,       // M_n: add the subkey
    // per chain, from flops
    output logic       [ CHAINS-1:0]             mfold_o,           // next block folded
    output logic       [ CHAINS-1:0]             last_o,            // next token is the MAC token
    output logic       [ CHAINS-1:0]             ok_o,              // the next token may issue
    output logic       [ CHAINS-1:0]             sgm_o,             // SG list total mismatch
    output logic       [ CHAINS-1:0]             clr_pend_o,        // a tag-unit clear is due
    // tag unit: direction, tag length, expected MAC; clear of an early end
    output logic                                 cmac_set_valid_o,
    output tag_cmac_t                            cmac_set_o
);

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain_cmac: CHAINS must be 2..MAX_CHAINS")

  // Field being requested ("Chain table: CMAC fields", rfld).
  typedef enum logic [1:0] {
    RF_MSG  = 2'd0,  // the message
    RF_TAG  = 2'd1,  // verify: the expected MAC
    RF_NONE = 2'd2   // every byte of the source total requested
  } rfld_e;

  localparam int unsigned BLEFT_W = 21;  // blocks of a message, 1 .. 2^20
  localparam int unsigned RLEFT_W = 25;  // bytes of a field
  localparam int unsigned K_W = 7;  // bytes of one request, 0 .. 64
  localparam int unsigned BQ_W = 3;  // buffer words, 0 .. CMSG_WORDS
  localparam int unsigned BP_W = 2;  // buffer ring pointer
  localparam int unsigned HOLD_W = 2;  // request hold counter
  localparam int unsigned ADDR_LO_W = 32;  // low address part (one add per cycle)
  localparam int unsigned MSG_DEPTH = CHAINS * CMSG_WORDS;
  localparam int unsigned MSG_AW = $clog2(MSG_DEPTH);
  localparam int unsigned RD_MAX = 4;  // requests of a chain outstanding at most
  localparam logic [K_W-1:0] ROOM_TAG = K_W'(CMSG_WORDS * BLK_BYTES);
  localparam logic [HOLD_W-1:0] HOLD_SET = HOLD_W'(2);
  localparam logic [CRD_LEN_W-1:0] SG_LEN = CRD_LEN_W'(SG_BYTES);

  `JICE_STATIC_ASSERT(g_words_chk, CMSG_WORDS == (1 << BP_W),
                      "jice_fmt_chain_cmac: CMSG_WORDS must be 4")

  // ---------------------------------------------------------------------------------------
  // Per-chain CMAC fields (flops)
  // ---------------------------------------------------------------------------------------
  logic  [CHAINS-1:0][ BLEFT_W-1:0] bleft_q;
  logic  [CHAINS-1:0]               last_q;  // bleft = 1
  logic  [CHAINS-1:0][NBYTES_W-1:0] lastnb_q;
  logic  [CHAINS-1:0]               mfold_q;
  logic  [CHAINS-1:0]               fip_q;  // a fold of the chain is in the fold path
  dir_e  [CHAINS-1:0]               dir_q;
  logic  [CHAINS-1:0][TAGLEN_W-1:0] tlen_q;
  logic  [CHAINS-1:0]               exp_in_q;
  logic  [CHAINS-1:0][         2:0] prot_q;
  logic  [CHAINS-1:0][         3:0] cache_q;
  rfld_e [CHAINS-1:0]               rfld_q;
  logic  [CHAINS-1:0][ RLEFT_W-1:0] rleft_q;
  logic  [CHAINS-1:0][         3:0] racc_q;
  logic  [CHAINS-1:0]               fstart_q;  // the field's first request is due
  logic  [CHAINS-1:0][    BQ_W-1:0] bq_q;  // words reserved or held
  logic  [CHAINS-1:0][    BQ_W-1:0] bh_q;  // words held in cmsg
  logic  [CHAINS-1:0][    BP_W-1:0] bwp_q;
  logic  [CHAINS-1:0][    BP_W-1:0] brp_q;
  logic  [CHAINS-1:0][   PTR_W-1:0] raddr_q;  // next byte of the current extent
  logic  [CHAINS-1:0]               acry_q;  // raddr's high part still to increment
  logic  [CHAINS-1:0][ SGLEN_W-1:0] sleft_q;  // bytes left in the current extent
  logic  [CHAINS-1:0]               sg_on_q;
  logic  [CHAINS-1:0][   PTR_W-1:0] lptr_q;  // next SG entry
  logic  [CHAINS-1:0]               lcry_q;  // lptr's high part still to increment
  logic  [CHAINS-1:0][ SGCNT_W-1:0] lcnt_q;  // entries not yet requested
  logic  [CHAINS-1:0]               lreq_q;  // an entry request is outstanding
  logic  [CHAINS-1:0]               nseg_v_q;
  logic  [CHAINS-1:0][   PTR_W-1:0] nseg_addr_q;
  logic  [CHAINS-1:0][ SGLEN_W-1:0] nseg_len_q;
  logic  [CHAINS-1:0][  HOLD_W-1:0] hold_q;  // request state changed this many cycles ago
  logic  [CHAINS-1:0][     K_W-1:0] k_q;  // size of the next data request
  logic  [CHAINS-1:0]               fend_q;  // it covers the rest of the field
  logic  [CHAINS-1:0]               xend_q;  // it covers the rest of the extent
  logic  [CHAINS-1:0]               want_m_q;  // a data request is wanted
  logic  [CHAINS-1:0]               want_e_q;  // an SG entry request is wanted
  logic  [CHAINS-1:0]               clr_q;  // a tag-unit clear is due

  logic  [CHAINS-1:0]               open_c;
  logic  [CHAINS-1:0]               take_c;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      open_c[c] = open_valid_i && (open_chain_i == CHAIN_W'(c));
      take_c[c] = take_valid_i && (take_chain_i == CHAIN_W'(c));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Item register: every chain item is handled in the cycle after its arrival
  // ---------------------------------------------------------------------------------------
  logic                 ir_v_q;
  crd_item_t            ir_q;
  logic      [CI_W-1:0] ir_i;
  logic                 ir_ok;
  logic                 ir_msg;  // a message word
  logic                 ir_tag;  // the expected MAC
  logic                 ir_sge;  // an SG entry

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ir_v_q <= 1'b0;
    end else begin
      ir_v_q <= crd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (crd_valid_i) begin
      ir_q <= crd_i;
    end
  end

  assign ir_i = CI_W'(ir_q.chain);
  assign ir_ok  = ir_v_q && cmac_i[ir_i] && live_i[ir_i] && (ir_q.err == ST_OK) &&
                  (ir_q.nbytes != '0);
  assign ir_msg = ir_ok && !ir_q.sgl && (ir_q.fld == FLD_PLD);
  assign ir_tag = ir_ok && !ir_q.sgl && (ir_q.fld == FLD_TAG);
  assign ir_sge = ir_ok && ir_q.sgl;

  // SG entry fields of the item (little-endian record, byte 0 in bits [127:120]).
  logic [  PTR_W-1:0] ir_sg_addr;
  logic [SGLEN_W-1:0] ir_sg_len;

  always_comb begin
    for (int unsigned b = 0; b < PTR_W / 8; b++) begin
      ir_sg_addr[8*b+:8] = ir_q.data[BLK_W-1-8*b-:8];
    end
    for (int unsigned b = 0; b < SGLEN_W / 8; b++) begin
      ir_sg_len[8*b+:8] = ir_q.data[BLK_W-1-8*(b+8)-:8];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Message buffer and fold path
  // ---------------------------------------------------------------------------------------
  // 10* padding of M_n: 8'h80 in byte lastnb when M_n is partial.
  function automatic logic [BLK_W-1:0] pad_block(logic last, logic [NBYTES_W-1:0] nb);
    logic [BLK_W-1:0] p;
    p = '0;
    for (int unsigned b = 0; b < BLK_BYTES; b++) begin
      if (last && (nb == NBYTES_W'(b))) begin
        p[BLK_W-1-8*b] = 1'b1;
      end
    end
    return p;
  endfunction

  logic [CHAINS-1:0] fold_req;
  logic [  CI_W-1:0] fa_idx;
  logic              fa_v;
  logic              fa_take;
  logic              rd1_v_q;  // cmsg read issued last cycle
  logic [  CI_W-1:0] rd1_c_q;
  logic              fr_v_q;  // fold register holds a block
  logic [  CI_W-1:0] fr_c_q;
  logic [ BLK_W-1:0] fr_q;
  logic [ BLK_W-1:0] fr_pad_q;
  logic              fr_last_q;
  logic [ BLK_W-1:0] msg_rdata;
  logic              byp;  // the item is folded from the item register
  logic              msg_we;
  logic [MSG_AW-1:0] msg_waddr;
  logic [MSG_AW-1:0] msg_raddr;
  logic [CHAINS-1:0] fold_c;  // a fold of the chain this cycle
  logic [CHAINS-1:0] wr_c;  // a word of the chain written into cmsg
  logic [CHAINS-1:0] rd_c;  // a word of the chain read from cmsg
  logic [CHAINS-1:0] byp_c;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      fold_req[c] = cmac_i[c] && live_i[c] && !mfold_q[c] && !fip_q[c] && (bh_q[c] != '0);
    end
  end

  jice_rr_arb #(
      .N(CHAINS)
  ) u_fold_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (fold_req),
      .take_i     (fa_take),
      .gnt_o      (),
      .gnt_idx_o  (fa_idx),
      .gnt_valid_o(fa_v)
  );

  assign fa_take = fa_v && fold_req[fa_idx];

  // Bypass: the chain waits for this very block (nothing held or in the fold path) and the
  // fold register does not take the fold port this cycle.
  assign byp = ir_msg && !mfold_q[ir_i] && (bh_q[ir_i] == '0) && !fip_q[ir_i] &&
               (tok_out_i[ir_i] == '0) && !fr_v_q;
  assign msg_we = ir_msg && !byp;
  assign msg_waddr = MSG_AW'({ir_i, bwp_q[ir_i]});
  assign msg_raddr = MSG_AW'({fa_idx, brp_q[fa_idx]});

  jice_ram_1r1w #(
      .DEPTH(MSG_DEPTH),
      .WIDTH(BLK_W)
  ) u_cmsg (
      .clk_i         (clk_i),
      .we_i          (msg_we),
      .waddr_i       (msg_waddr),
      .wdata_i       (ir_q.data),
      .re_i          (fa_take),
      .raddr_i       (msg_raddr),
      .rdata_o       (msg_rdata),
      .ecc_ce_o      (),           // ECC = 0: no code word stored
      .ecc_ue_o      (),
      .ecc_syndrome_o()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd1_v_q <= 1'b0;
      fr_v_q  <= 1'b0;
    end else begin
      rd1_v_q <= fa_take;
      fr_v_q  <= rd1_v_q;
    end
  end

  // The RAM output is registered before the fold; the padding is formed a cycle ahead.
  always_ff @(posedge clk_i) begin
    if (fa_take) begin
      rd1_c_q <= fa_idx;
    end
    if (rd1_v_q) begin
      fr_c_q    <= rd1_c_q;
      fr_q      <= msg_rdata;
      fr_last_q <= last_q[rd1_c_q];
      fr_pad_q  <= pad_block(last_q[rd1_c_q], lastnb_q[rd1_c_q]);
    end
  end

  assign fold_valid_o = fr_v_q || byp;
  assign fold_chain_o = fr_v_q ? CHAIN_W'(fr_c_q) : ir_q.chain;
  assign fold_data_o = fr_v_q ? (fr_q | fr_pad_q) : (ir_q.data | pad_block(
      last_q[ir_i], lastnb_q[ir_i]
  ));
  assign fold_last_o = fr_v_q ? fr_last_q : last_q[ir_i];

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      fold_c[c] = fold_valid_o && (fold_chain_o == CHAIN_W'(c));
      wr_c[c]   = msg_we && (ir_i == CI_W'(c));
      rd_c[c]   = fa_take && (fa_idx == CI_W'(c));
      byp_c[c]  = byp && (ir_i == CI_W'(c));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request sizes, a cycle ahead: k = min(sleft, rleft, room) from three parallel compares
  // of registers (stage 1), then the word count and the request rule (stage 2)
  // ---------------------------------------------------------------------------------------
  logic [CHAINS-1:0][K_W-1:0] room;
  logic [CHAINS-1:0][K_W-1:0] k_d;
  logic [CHAINS-1:0]          fend_d;
  logic [CHAINS-1:0]          xend_d;
  logic [CHAINS-1:0][  K_W:0] racc_k;  // racc + k
  logic [CHAINS-1:0]          want_m_d;
  logic [CHAINS-1:0]          want_e_d;
  logic [CHAINS-1:0]          rd_room;  // below RD_MAX requests outstanding

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      logic sel_r;
      logic sel_s;
      room[c] = (rfld_q[c] == RF_TAG) ? ROOM_TAG
              : K_W'((K_W'(CMSG_WORDS) - K_W'(bq_q[c])) << 4) - K_W'(racc_q[c]);
      sel_r = (SGLEN_W'(rleft_q[c]) <= sleft_q[c]) && (rleft_q[c] <= RLEFT_W'(room[c]));
      sel_s = (sleft_q[c] <= SGLEN_W'(rleft_q[c])) && (sleft_q[c] <= SGLEN_W'(room[c]));
      k_d[c] = sel_r ? K_W'(rleft_q[c]) : (sel_s ? K_W'(sleft_q[c]) : room[c]);
      fend_d[c] = sel_r;
      xend_d[c] = sel_s;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      racc_k[c] = (K_W + 1)'(racc_q[c]) + (K_W + 1)'(k_q[c]);
      rd_room[c] = (rd_out_i[c] < CNT_W'(RD_MAX));
      want_m_d[c] = cmac_i[c] && live_i[c] && (hold_q[c] != HOLD_SET) && rd_room[c] &&
                    (rfld_q[c] != RF_NONE) && (k_q[c] != '0) &&
                    ((rfld_q[c] == RF_TAG) || fend_q[c] || xend_q[c] ||
                     (racc_k[c] >= (K_W + 1)'(2 * BLK_BYTES)));
      want_e_d[c] = cmac_i[c] && live_i[c] && (hold_q[c] != HOLD_SET) && rd_room[c] &&
                    sg_on_q[c] && (lcnt_q[c] != '0) && !lreq_q[c] && !nseg_v_q[c];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Request arbiter and request register
  // ---------------------------------------------------------------------------------------
  logic     [CHAINS-1:0] rq;
  logic     [  CI_W-1:0] ra_idx;
  logic                  ra_v;
  logic                  ra_take;
  logic                  ra_ent;  // the take is an SG entry request
  logic                  req_v_q;
  crd_req_t              req_q;
  crd_req_t              req_d;
  logic     [CHAINS-1:0] rtake_c;  // a request of the chain is taken into the register
  logic     [  BQ_W-1:0] rq_words;  // words the data request completes

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      rq[c] = (want_m_q[c] || want_e_q[c]) && (hold_q[c] == '0) && live_i[c] && !end_i[c];
    end
  end

  jice_rr_arb #(
      .N(CHAINS)
  ) u_req_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rq),
      .take_i     (ra_take),
      .gnt_o      (),
      .gnt_idx_o  (ra_idx),
      .gnt_valid_o(ra_v)
  );

  assign ra_take = ra_v && rq[ra_idx] && (!req_v_q || req_ready_i);
  assign ra_ent  = want_e_q[ra_idx];

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      rtake_c[c] = ra_take && (ra_idx == CI_W'(c));
    end
  end

  // Words a data request completes: (racc + k) div 16, one more for a field's partial end.
  assign rq_words = BQ_W'(racc_k[ra_idx] >> 4) +
                    BQ_W'(fend_q[ra_idx] && (racc_k[ra_idx][3:0] != '0));

  always_comb begin
    req_d         = '0;
    req_d.chain   = CHAIN_W'(ra_idx);
    req_d.slot    = slot_i[ra_idx];
    req_d.axprot  = prot_q[ra_idx];
    req_d.axcache = cache_q[ra_idx];
    req_d.fld     = FLD_PLD;
    if (ra_ent) begin
      req_d.addr = lptr_q[ra_idx];
      req_d.len  = SG_LEN;
      req_d.sgl  = 1'b1;
      req_d.fend = 1'b1;
    end else begin
      req_d.addr = raddr_q[ra_idx];
      req_d.len  = CRD_LEN_W'(k_q[ra_idx]);
      req_d.fld  = (rfld_q[ra_idx] == RF_TAG) ? FLD_TAG : FLD_PLD;
      req_d.cont = !fstart_q[ra_idx];
      req_d.fend = fend_q[ra_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_v_q <= 1'b0;
    end else if (ra_take) begin
      req_v_q <= 1'b1;
    end else if (req_ready_i) begin
      req_v_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ra_take) begin
      req_q <= req_d;
    end
  end

  assign req_valid_o = req_v_q;
  assign req_o       = req_q;
  // A request counts as outstanding from its taking into the register: a chain that ends
  // meanwhile waits for it as for any other.
  assign req_take_o  = ra_take;
  assign req_chain_o = CHAIN_W'(ra_idx);

  // ---------------------------------------------------------------------------------------
  // SG extents: the next entry becomes the current extent once the current one is used up
  // ---------------------------------------------------------------------------------------
  logic [CHAINS-1:0] xload_c;  // the next entry becomes the current extent (or is skipped)
  logic [CHAINS-1:0] sgm_d;
  logic [CHAINS-1:0] xskip_c;  // an empty entry is skipped (cover point)

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      xload_c[c] = cmac_i[c] && live_i[c] && sg_on_q[c] && (hold_q[c] == '0) &&
                   (sleft_q[c] == '0) && nseg_v_q[c] && !rtake_c[c];
      xskip_c[c] = xload_c[c] && (nseg_len_q[c] == '0);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      logic done;
      logic left;
      done = (lcnt_q[c] == '0) && !lreq_q[c] && !nseg_v_q[c];
      left = (sleft_q[c] != '0);
      // List exhausted with bytes of the total to cover; bytes of an entry left once the
      // total is covered; a later entry that is not empty.
      sgm_d[c]   = cmac_i[c] && live_i[c] && sg_on_q[c] &&
                   (((rfld_q[c] != RF_NONE) && !left && done) ||
                    ((rfld_q[c] == RF_NONE) && (left || (nseg_v_q[c] &&
                                                         (nseg_len_q[c] != '0)))));
    end
  end

  assign sgm_o = sgm_d;

  // Fields of the open record that the CMAC part does not use (the chain table keeps them).
  logic unused_open;
  assign unused_open = ^{open_i.alg, open_i.slot, open_i.ctx, open_i.key, open_i.key_size,
                         open_i.aes_dir, open_i.aux, open_i.attr};

  // ---------------------------------------------------------------------------------------
  // Open values
  // ---------------------------------------------------------------------------------------
  logic  [ RLEFT_W-1:0] o_tot;  // source total: PLDLEN, plus TAG_LEN on verify
  logic  [ BLEFT_W-1:0] o_n;
  logic  [NBYTES_W-1:0] o_lastnb;
  logic                 o_empty;
  logic                 o_ver;
  rfld_e                o_rfld;
  logic  [ RLEFT_W-1:0] o_rleft;
  logic                 o_sg;
  logic                 o_r64;  // the first field fits one request

  assign o_empty = (open_i.len == '0);
  assign o_ver = (open_i.dir == DIR_DEC);
  assign o_tot = RLEFT_W'(open_i.len) + (o_ver ? RLEFT_W'(open_i.tag_len) : '0);
  assign o_n      = o_empty ? BLEFT_W'(1)
                          : BLEFT_W'(open_i.len[LEN_W-1:4]) + BLEFT_W'(open_i.len[3:0] != '0);
  assign o_lastnb = o_empty ? '0
                            : ((open_i.len[3:0] == '0) ? NBYTES_W'(BLK_BYTES)
                                                       : NBYTES_W'(open_i.len[3:0]));
  assign o_rfld = !o_empty ? RF_MSG : (o_ver ? RF_TAG : RF_NONE);
  assign o_rleft = !o_empty ? RLEFT_W'(open_i.len) : (o_ver ? RLEFT_W'(open_i.tag_len) : '0);
  assign o_sg = open_i.sg && (o_tot != '0);
  assign o_r64 = (o_rleft <= RLEFT_W'(ROOM_TAG));

  // ---------------------------------------------------------------------------------------
  // Per-chain state
  // ---------------------------------------------------------------------------------------
  // Per chain (no select before the add): raddr's low part + k and lptr's low part + 16,
  // each with its carry.
  logic [CHAINS-1:0][ADDR_LO_W:0] radd_lo;
  logic [CHAINS-1:0][ADDR_LO_W:0] ladd_lo;
  logic [CHAINS-1:0] e_c;  // the expected MAC of the chain is sent
  logic [CHAINS-1:0] clr_set;
  logic [CHAINS-1:0] clr_sent;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      radd_lo[c] = (ADDR_LO_W + 1)'(raddr_q[c][ADDR_LO_W-1:0]) + (ADDR_LO_W + 1)'(k_q[c]);
      ladd_lo[c] = (ADDR_LO_W + 1)'(lptr_q[c][ADDR_LO_W-1:0]) + (ADDR_LO_W + 1)'(SG_BYTES);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      e_c[c]     = ir_tag && (ir_i == CI_W'(c));
      clr_set[c] = end_i[c] && cmac_i[c] && (exp_in_q[c] || e_c[c]);
    end
  end

  // Control flags and counters (reset); the data fields are loaded at the open.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mfold_q  <= '0;
      fip_q    <= '0;
      exp_in_q <= '0;
      lreq_q   <= '0;
      nseg_v_q <= '0;
      hold_q   <= '0;
      want_m_q <= '0;
      want_e_q <= '0;
      clr_q    <= '0;
      acry_q   <= '0;
      lcry_q   <= '0;
      bq_q     <= '0;
      bh_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (open_c[c]) begin
          mfold_q[c]  <= o_empty;
          fip_q[c]    <= 1'b0;
          exp_in_q[c] <= 1'b0;
          lreq_q[c]   <= 1'b0;
          nseg_v_q[c] <= 1'b0;
          hold_q[c]   <= '0;
          want_m_q[c] <= !o_sg && (o_rfld != RF_NONE);
          want_e_q[c] <= o_sg;
          acry_q[c]   <= 1'b0;
          lcry_q[c]   <= 1'b0;
          bq_q[c]     <= '0;
          bh_q[c]     <= '0;
        end else begin
          // folds and tokens
          if (fold_c[c]) begin
            mfold_q[c] <= 1'b1;
          end else if (take_c[c]) begin
            mfold_q[c] <= 1'b0;
          end
          if (rd_c[c]) begin
            fip_q[c] <= 1'b1;
          end else if (fold_c[c]) begin
            fip_q[c] <= 1'b0;
          end
          if (e_c[c]) begin
            exp_in_q[c] <= 1'b1;
          end
          // buffer words: reserved at the request, released at the read or the bypass
          bq_q[c] <= bq_q[c] + ((rtake_c[c] && !ra_ent && (rfld_q[c] == RF_MSG)) ? rq_words : '0)
                     - BQ_W'(rd_c[c] || byp_c[c]);
          bh_q[c] <= bh_q[c] + BQ_W'(wr_c[c]) - BQ_W'(rd_c[c]);
          // request state
          want_m_q[c] <= want_m_d[c];
          want_e_q[c] <= want_e_d[c];
          if (rtake_c[c] || xload_c[c] || (ir_sge && (ir_i == CI_W'(c)))) begin
            hold_q[c] <= HOLD_SET;
          end else if (hold_q[c] != '0) begin
            hold_q[c] <= hold_q[c] - 1'b1;
          end
          if (rtake_c[c] && ra_ent) begin
            lreq_q[c] <= 1'b1;
            lcry_q[c] <= ladd_lo[c][ADDR_LO_W];
          end else begin
            lcry_q[c] <= 1'b0;
            if (ir_sge && (ir_i == CI_W'(c))) begin
              lreq_q[c] <= 1'b0;
            end
          end
          if (ir_sge && (ir_i == CI_W'(c))) begin
            nseg_v_q[c] <= 1'b1;
          end else if (xload_c[c]) begin
            nseg_v_q[c] <= 1'b0;
          end
          acry_q[c] <= rtake_c[c] && !ra_ent && radd_lo[c][ADDR_LO_W];
        end
        if (clr_set[c]) begin
          clr_q[c] <= 1'b1;
        end else if (clr_sent[c]) begin
          clr_q[c] <= 1'b0;
        end
      end
    end
  end

  // Data fields.
  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      k_q[c]    <= k_d[c];
      fend_q[c] <= fend_d[c];
      xend_q[c] <= xend_d[c];
      if (open_c[c]) begin
        bleft_q[c]  <= o_n;
        last_q[c]   <= (o_n == BLEFT_W'(1));
        lastnb_q[c] <= o_lastnb;
        dir_q[c]    <= open_i.dir;
        tlen_q[c]   <= open_i.tag_len;
        prot_q[c]   <= open_i.axprot;
        cache_q[c]  <= open_i.axcache;
        rfld_q[c]   <= o_rfld;
        rleft_q[c]  <= o_rleft;
        racc_q[c]   <= '0;
        fstart_q[c] <= 1'b1;
        bwp_q[c]    <= '0;
        brp_q[c]    <= '0;
        raddr_q[c]  <= o_sg ? '0 : open_i.ptr;
        sleft_q[c]  <= o_sg ? '0 : SGLEN_W'(o_tot);
        sg_on_q[c]  <= o_sg;
        lptr_q[c]   <= {open_i.ptr[PTR_W-1:4], 4'd0};
        lcnt_q[c]   <= o_sg ? open_i.sg_cnt : '0;
        // The first request is known at the open: k = min(rleft, 64) (no extent yet from
        // an SG list).
        k_q[c]      <= o_sg ? '0 : (o_r64 ? K_W'(o_rleft) : ROOM_TAG);
        fend_q[c]   <= !o_sg && o_r64;
        xend_q[c]   <= 1'b0;
      end else begin
        if (take_c[c]) begin
          bleft_q[c] <= bleft_q[c] - 1'b1;
          last_q[c]  <= (bleft_q[c] == BLEFT_W'(2));
        end
        if (wr_c[c]) begin
          bwp_q[c] <= bwp_q[c] + 1'b1;
        end
        if (rd_c[c]) begin
          brp_q[c] <= brp_q[c] + 1'b1;
        end
        if (rtake_c[c] && !ra_ent) begin
          raddr_q[c][ADDR_LO_W-1:0] <= radd_lo[c][ADDR_LO_W-1:0];
          sleft_q[c] <= sleft_q[c] - SGLEN_W'(k_q[c]);
          racc_q[c] <= racc_k[c][3:0];
          fstart_q[c] <= 1'b0;
          if (fend_q[c]) begin
            // The field is requested in full: the expected MAC follows on verify.
            if ((rfld_q[c] == RF_MSG) && (dir_q[c] == DIR_DEC)) begin
              rfld_q[c]   <= RF_TAG;
              rleft_q[c]  <= RLEFT_W'(tlen_q[c]);
              racc_q[c]   <= '0;
              fstart_q[c] <= 1'b1;
            end else begin
              rfld_q[c]  <= RF_NONE;
              rleft_q[c] <= '0;
            end
          end else begin
            rleft_q[c] <= rleft_q[c] - RLEFT_W'(k_q[c]);
          end
        end else if (acry_q[c]) begin
          raddr_q[c][PTR_W-1:ADDR_LO_W] <= raddr_q[c][PTR_W-1:ADDR_LO_W] + 1'b1;
        end else if (xload_c[c] && (nseg_len_q[c] != '0) && (rfld_q[c] != RF_NONE)) begin
          raddr_q[c] <= nseg_addr_q[c];
          sleft_q[c] <= nseg_len_q[c];
        end
        if (rtake_c[c] && ra_ent) begin
          lptr_q[c][ADDR_LO_W-1:0] <= ladd_lo[c][ADDR_LO_W-1:0];
          lcnt_q[c] <= lcnt_q[c] - 1'b1;
        end else if (lcry_q[c]) begin
          lptr_q[c][PTR_W-1:ADDR_LO_W] <= lptr_q[c][PTR_W-1:ADDR_LO_W] + 1'b1;
        end
        if (ir_sge && (ir_i == CI_W'(c))) begin
          nseg_addr_q[c] <= ir_sg_addr;
          nseg_len_q[c]  <= ir_sg_len;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Per-chain outputs
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      logic mac_ok;
      // The MAC token: the whole source read and checked, the expected MAC in on verify.
      mac_ok     = (rfld_q[c] == RF_NONE) && (rd_out_i[c] == '0) && (lcnt_q[c] == '0) &&
                   !lreq_q[c] && !nseg_v_q[c] && (sleft_q[c] == '0) &&
                   ((dir_q[c] == DIR_ENC) || exp_in_q[c]);
      ok_o[c] = !last_q[c] || mac_ok;
    end
  end

  assign mfold_o    = mfold_q;
  assign last_o     = last_q;
  assign clr_pend_o = clr_q;

  // ---------------------------------------------------------------------------------------
  // Tag unit port: expected MAC (verify), the generate record of each MAC token (in a FIFO,
  // as an expected-MAC item may take the port), the clear of an early end after the
  // expected MAC; one per cycle in that order of priority, from a register
  // ---------------------------------------------------------------------------------------
  localparam int unsigned GREC_W = SLOT_W + TAGLEN_W;

  logic                   gen_push;
  logic                   gen_in_ready;
  logic                   gen_v;
  logic      [GREC_W-1:0] gen_rec;
  logic                   gen_pop;
  logic                   clr_any;
  logic      [  CI_W-1:0] clr_idx;
  logic                   set_v_q;
  tag_cmac_t              set_q;
  tag_cmac_t              set_d;
  logic      [  CI_W-1:0] tk_i;

  assign tk_i     = CI_W'(take_chain_i);
  assign gen_push = take_valid_i && cmac_i[tk_i] && last_q[tk_i] && (dir_q[tk_i] == DIR_ENC);

  jice_fifo #(
      .WIDTH(GREC_W),
      .DEPTH(CHAINS),
      .RAM  (1'b0)
  ) u_genq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (gen_push),
      .in_ready_o (gen_in_ready),
      .in_data_i  ({slot_i[tk_i], tlen_q[tk_i]}),
      .out_valid_o(gen_v),
      .out_ready_i(gen_pop),
      .out_data_o (gen_rec),
      .count_o    ()
  );

  always_comb begin
    clr_any = (clr_q != '0);
    clr_idx = '0;
    for (int c = CHAINS - 1; c >= 0; c--) begin
      if (clr_q[c]) begin
        clr_idx = CI_W'(c);
      end
    end
  end

  assign gen_pop = gen_v && !ir_tag;

  always_comb begin
    set_d = '0;
    clr_sent = '0;
    if (ir_tag) begin
      set_d.slot    = slot_i[ir_i];
      set_d.dir     = DIR_DEC;
      set_d.tag_len = tlen_q[ir_i];
      set_d.exp     = ir_q.data;
    end else if (gen_v) begin
      set_d.slot    = gen_rec[GREC_W-1:TAGLEN_W];
      set_d.dir     = DIR_ENC;
      set_d.tag_len = gen_rec[TAGLEN_W-1:0];
    end else if (clr_any) begin
      set_d.slot        = slot_i[clr_idx];
      set_d.dir         = DIR_DEC;
      set_d.tag_len     = tlen_q[clr_idx];
      set_d.clr         = 1'b1;
      clr_sent[clr_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_v_q <= 1'b0;
    end else begin
      set_v_q <= ir_tag || gen_v || clr_any;
    end
  end

  // The expected MAC is not kept here beyond the cycle after it was sent.
  always_ff @(posedge clk_i) begin
    if (ir_tag || gen_v || clr_any || set_v_q) begin
      set_q <= set_d;
    end
  end

  assign cmac_set_valid_o = set_v_q;
  assign cmac_set_o       = set_q;

  // Signals that only the assertions and cover points read.
  logic unused_chk;
  assign unused_chk = ^{ir_q.last, xskip_c, gen_in_ready};

  // ---------------------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(req_hs, req_valid_o, req_ready_i, req_o)
  `JICE_ASSERT_KNOWN(set_valid_known_a, cmac_set_valid_o)
  `JICE_ASSERT_ONEHOT0(fold_one_a, fold_c)
  // The generate FIFO never overflows (one record per MAC token, at most CHAINS waiting).
  `JICE_ASSERT(gen_room_a, gen_push |-> gen_in_ready)
  // A fold only of a held block; a message item only with a word reserved for it.
  `JICE_ASSERT(fold_held_a, fa_take |-> (bh_q[fa_idx] != '0) && !mfold_q[fa_idx])
  `JICE_ASSERT(item_word_a, ir_msg |-> (bq_q[ir_i] > bh_q[ir_i]))
  `JICE_ASSERT(one_fold_a, !(fr_v_q && byp))
  // A request only with room for its words; the expected MAC item has TAG_LEN bytes.
`ifndef SYNTHESIS
  logic room_ok;  // the data request's words fit the buffer
  logic ext_ok;  // the data request lies within its extent and field

  assign room_ok = (32'(bq_q[ra_idx]) + 32'(rq_words)) <= CMSG_WORDS;
  assign ext_ok  = (k_q[ra_idx] != '0) && (SGLEN_W'(k_q[ra_idx]) <= sleft_q[ra_idx]) &&
                   (RLEFT_W'(k_q[ra_idx]) <= rleft_q[ra_idx]);
`endif

  `JICE_ASSERT(req_room_a, ra_take && !ra_ent && (rfld_q[ra_idx] == RF_MSG) |-> room_ok)
  `JICE_ASSERT(tag_len_a, ir_tag |-> (ir_q.nbytes == tlen_q[ir_i]) && ir_q.last)
  // An SG entry request only with entries left; every request within its extent.
  `JICE_ASSERT(ent_cnt_a, ra_take && ra_ent |-> (lcnt_q[ra_idx] != '0) && sg_on_q[ra_idx])
  `JICE_ASSERT(req_ext_a, ra_take && !ra_ent |-> ext_ok)
  `JICE_ASSERT(ent_item_a, ir_sge |-> lreq_q[ir_i])

  for (genvar g = 0; g < CHAINS; g++) begin : g_chk
    `JICE_ASSERT(bq_max_a, bq_q[g] <= BQ_W'(CMSG_WORDS))
    `JICE_ASSERT(bh_max_a, bh_q[g] <= bq_q[g])
    // bleft never wraps; the subkey only on M_n, which is folded once.
    `JICE_ASSERT(bleft_a, cmac_i[g] && live_i[g] |-> (bleft_q[g] != '0))
    `JICE_ASSERT(mac_take_a, take_c[g] && cmac_i[g] && last_q[g] |-> ok_o[g])
  end

  `JICE_COVER(c_byp, byp)
  `JICE_COVER(c_fold_late, fold_valid_o && (tok_out_i[fold_chain_o] == '0))
  `JICE_COVER(c_fold_two, fr_v_q && $past(fr_v_q) && (fr_c_q != $past(fr_c_q)))
  `JICE_COVER(c_sg_zero, xskip_c != '0)
  `JICE_COVER(c_sg_split, ra_take && !ra_ent && (rfld_q[ra_idx] == RF_TAG) && !fstart_q[ra_idx])
  `JICE_COVER(c_sgm, sgm_d != '0)
  `JICE_COVER(c_clr, cmac_set_valid_o && cmac_set_o.clr)
  `JICE_COVER(c_gen_wait, gen_v && ir_tag)

endmodule : jice_fmt_chain_cmac
