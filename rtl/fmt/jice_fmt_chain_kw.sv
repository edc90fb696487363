// jice_fmt_chain_kw: key unwrap of the chain unit (NIST SP 800-38F KW-AD, KWP-AD) and its
//           import hand-off to the key-load sequencer.
// Function: the one import chain in flight (kw_c_o): blob items into the A word and the R
//           array, the first step's input once the blob is in, each return's next input
//           (W^-1 in its indexed form), the verdict (every check in one cycle) and the
//           import record imp_res_o (install on a pass; no install, with the AES flush where
//           steps ran, on a failure or an early end; no install for an import that opened
//           no chain). The chain table keeps the chain's state, key and value; this module
//           gives it the value writes, the pushes into the ready FIFO and the verdict.
// Latency:  last blob item to the first step 1 cycle (more while first_ok_i is low); return
//           to the next input 0 cycles (in the return register's cycle); verdict 1 cycle
//           after the last return, imp_res the cycle after it.
// Handshakes: imp_res_* valid/ready (from flops); imp_done_i a pulse; the chain signals c_*
//           are the table's flops and events of chain kw_c_o.
`include "jice_assert.svh"

module jice_fmt_chain_kw
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter int unsigned CHAINS = 16
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // open of an import chain
    input  logic                     open_valid_i,
    input  logic       [CHAIN_W-1:0] open_chain_i,
    input  fmt_copen_t               open_i,
    input  logic                     imp_nochain_i,    // an import ended as a NULL job
    // the import chain kw_c_o in the chain table
    output logic       [CHAIN_W-1:0] kw_c_o,
    output logic                     kw_open_o,        // an import chain is open
    input  logic                     c_live_i,         // LOAD or RUN
    input  logic                     c_end_i,          // ends early this cycle
    input  logic                     c_item_i,         // a read item of the chain
    input  logic                     c_err_i,          // ... with an error
    input  logic                     c_ret_i,          // a return of the chain
    input  logic                     c_take_i,         // its token is issued
    input  logic                     c_free_i,         // its result is taken (FREE next)
    input  logic                     c_drained_i,
    input  logic                     c_endw_i,         // in ENDW
    input  logic                     c_kill_i,
    input  logic       [ BLK_W-1:64] c_cval_hi_i,      // A of the chain value
    input  logic       [  BLK_W-1:0] crd_data_i,       // the item's data
    input  logic                     crd_last_i,
    input  logic       [  BLK_W-1:0] ret_block_i,      // the return register's block
    input  logic                     first_ok_i,       // the ready FIFO takes the first step
    // to the chain table
    output logic                     first_o,          // the first step is formed
    output logic                     verdict_o,        // the verdict is taken
    output logic                     pass_o,
    output logic                     cval_we_o,
    output logic       [  BLK_W-1:0] cval_o,
    output logic                     push_o,           // the chain becomes ready
    output logic                     rpush_o,          // ... by a return
    output logic                     imp_hs_o,
    output logic                     imp_chain_o,      // the record belongs to kw_c_o
    output logic                     imp_wait_o,       // taken, imp_done_i due
    // import install (jice_ctx key-load sequencer)
    output logic                     imp_res_valid_o,
    input  logic                     imp_res_ready_i,
    output imp_res_t                 imp_res_o,
    input  logic                     imp_done_i,
    input  logic                     imp_refused_i
);

  // Phase of the one import in flight (its chain is kw_c_q).
  typedef enum logic [2:0] {
    KW_IDLE  = 3'd0,  // no import step state (no import open, or ended)
    KW_LOAD  = 3'd1,  // blob items into the A word and the R array
    KW_FIRST = 3'd2,  // the blob is in: form the first step's input
    KW_RUN   = 3'd3,  // steps in flight
    KW_CHK   = 3'd4   // the last step returned: verdict
  } kw_ph_e;

  localparam int unsigned SEMI_W = 64;  // a semiblock of SP 800-38F
  localparam int unsigned R_WORDS = 8;  // R[1] .. R[8]
  localparam int unsigned STEP_W = 6;  // step index t, 1 .. 48
  localparam int unsigned RIDX_W = 3;  // R index i - 1, 0 .. 7
  localparam int unsigned PLEN_W = 7;  // plaintext bytes, 16 .. 64
  localparam int unsigned P_BYTES = R_WORDS * SEMI_W / 8;
  localparam logic [SEMI_W-1:0] KW_ICV1 = 64'hA6A6_A6A6_A6A6_A6A6;
  localparam logic [31:0] KW_ICV2 = 32'hA659_59A6;

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain_kw: CHAINS must be 2..MAX_CHAINS")

  logic kw_open;  // an import is opened this cycle

  assign kw_open = open_valid_i;

  logic                                kw_open_q;  // an import chain is open (to its free)
  logic      [CHAIN_W-1:0]             kw_c_q;
  kw_ph_e                              kw_ph_q;
  kw_ph_e                              kw_ph_d;
  logic                                kw_kwp_q;  // ALG_KWP_IMPORT
  logic      [R_WORDS-1:0][SEMI_W-1:0] kw_r_q;  // kw_r_q[i-1] = R[i], byte 0 in [63:56]
  imp_attr_t                           kw_attr_q;
  logic      [ PLEN_W-1:0]             kw_plen_q;
  logic      [ RIDX_W-1:0]             kw_nm1_q;  // n - 1
  logic      [        2:0]             kw_item_q;  // blob item index
  logic      [ STEP_W-1:0]             kw_t_q;  // t of the step in flight
  logic      [ STEP_W-1:0]             kw_tn_q;  // t - 1, registered a step ahead
  logic      [ RIDX_W-1:0]             kw_ridx_q;  // i - 1 of the step in flight
  logic      [ RIDX_W-1:0]             kw_rn_q;  // i' - 1 of the next step, a step ahead
  logic      [ SEMI_W-1:0]             kw_a_q;  // A of the last step (the verdict input)
  logic      [P_BYTES-1:0]             kw_mask_q;  // KWP pad bytes of P
  logic                                kw_stepped_q;  // a step token was issued
  logic                                kw_given_q;  // imp_res loaded for this import

  logic                                kw_item;  // a blob item of the import's LOAD
  logic                                kw_ret;  // a return of the import's RUN
  logic                                kw_last;  // ... of the last step (t = 1)
  logic                                kw_end;  // the import chain ends early
  logic                                kw_verdict;  // the verdict is taken this cycle
  logic                                kw_clr;  // the R array, A and attributes zeroed
  logic                                kw_first;  // the first step is formed
  logic      [  BLK_W-1:0]             kw_cval_d;  // next input block of the import
  logic                                kw_cval_we;
  logic                                kw_push;  // the import chain becomes ready
  logic                                kw_pass;
  logic                                kw_drained;
  logic                                kw_early_res;  // imp_res of an early end
  logic                                kw_rpush;  // ... by a return
  // Import port.
  logic                                imp_v_q;
  imp_res_t                            imp_q;
  imp_res_t                            imp_d;
  logic                                imp_load;
  logic                                imp_hs;
  logic                                imp_wait_q;  // imp_res taken, imp_done_i due
  logic                                imp_chain_q;  // the import has a chain (kw_c_q)


  // Plaintext length the install attributes need ("Key import descriptor", blob lengths):
  // a constant table, no add.
  function automatic logic [PLEN_W-1:0] imp_plen(key_size_e ks, usage_e usage, logic xpn);
    if (usage == USE_XTS) begin
      return (ks == KS_128) ? 7'd32 : 7'd64;
    end else if (xpn) begin
      case (ks)
        KS_128:  return 7'd28;
        KS_192:  return 7'd36;
        default: return 7'd44;
      endcase
    end
    case (ks)
      KS_128:  return 7'd16;
      KS_192:  return 7'd24;
      default: return 7'd32;
    endcase
  endfunction

  // Steps s = 6n from the blob length in semiblocks n + 1 (3 .. 9).
  function automatic logic [STEP_W-1:0] imp_steps(logic [3:0] semis);
    case (semis)
      4'd3:    return 6'd12;
      4'd4:    return 6'd18;
      4'd5:    return 6'd24;
      4'd6:    return 6'd30;
      4'd7:    return 6'd36;
      4'd8:    return 6'd42;
      default: return 6'd48;
    endcase
  endfunction

  logic [       3:0] open_semis;
  logic              kw_is_c_end;
  logic [RIDX_W-1:0] kw_hi_idx;  // R index - 1 of an item's first semiblock
  logic [RIDX_W-1:0] kw_lo_idx;

  assign kw_lo_idx   = {kw_item_q[1:0], 1'b0};
  assign kw_hi_idx   = kw_lo_idx - 1'b1;

  assign open_semis  = open_i.len[6:3];
  assign kw_is_c_end = c_end_i;
  assign kw_item     = (kw_ph_q == KW_LOAD) && c_item_i && !c_err_i;
  assign kw_ret      = (kw_ph_q == KW_RUN) && c_ret_i;
  assign kw_last     = kw_ret && (kw_t_q == STEP_W'(1));
  assign kw_end      = kw_open_q && kw_is_c_end;
  assign kw_first    = (kw_ph_q == KW_FIRST) && !kw_end && first_ok_i;
  assign kw_verdict  = (kw_ph_q == KW_CHK) && !kw_end;
  assign kw_clr      = kw_end || kw_verdict;
  assign kw_push     = kw_first || (kw_ret && !kw_last && !kw_end);
  assign kw_rpush    = kw_ret && !kw_last && !kw_end;

  always_comb begin
    kw_ph_d = kw_ph_q;
    if (kw_open) begin
      kw_ph_d = KW_LOAD;
    end else if (kw_clr) begin
      kw_ph_d = KW_IDLE;
    end else begin
      case (kw_ph_q)
        KW_LOAD:  if (kw_item && crd_last_i) kw_ph_d = KW_FIRST;
        KW_FIRST: if (kw_first) kw_ph_d = KW_RUN;
        KW_RUN:   if (kw_last) kw_ph_d = KW_CHK;
        default:  kw_ph_d = kw_ph_q;
      endcase
    end
  end

  // Next input block. Item 0 of the blob brings A = C[0] into the chain value; the first
  // step is (A XOR [s]_64) || R[n]; each return of step (t, i) gives the next step
  // (B[127:64] XOR [t - 1]_64) || R[i'], with R[i'] (i' != i as n >= 2) read from the R
  // array while R[i] is written. [t]_64 has at most 6 significant bits.
  always_comb begin
    kw_cval_we = 1'b0;
    kw_cval_d  = '0;
    if (kw_item && (kw_item_q == '0)) begin
      kw_cval_we = 1'b1;
      kw_cval_d  = {crd_data_i[BLK_W-1:SEMI_W], {SEMI_W{1'b0}}};
    end else if (kw_first) begin
      kw_cval_we = 1'b1;
      kw_cval_d  = {c_cval_hi_i ^ {{(SEMI_W - STEP_W) {1'b0}}, kw_t_q}, kw_r_q[kw_ridx_q]};
    end else if (kw_ret && !kw_last) begin
      kw_cval_we = 1'b1;
      kw_cval_d = {
        ret_block_i[BLK_W-1:SEMI_W] ^ {{(SEMI_W - STEP_W) {1'b0}}, kw_tn_q}, kw_r_q[kw_rn_q]
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kw_open_q    <= 1'b0;
      kw_ph_q      <= KW_IDLE;
      kw_stepped_q <= 1'b0;
      kw_given_q   <= 1'b0;
    end else begin
      kw_ph_q <= kw_ph_d;
      if (kw_open) begin
        kw_open_q    <= 1'b1;
        kw_stepped_q <= 1'b0;
        kw_given_q   <= 1'b0;
      end else begin
        if (kw_open_q && c_free_i) begin
          kw_open_q <= 1'b0;
        end
        if (c_take_i && kw_open_q) begin
          kw_stepped_q <= 1'b1;
        end
        if (imp_load && kw_open_q) begin
          kw_given_q <= 1'b1;
        end
      end
    end
  end

  // Step counters: t and i - 1 count down; their next values are registered a step ahead
  // (one cycle after each change; the next return is a round trip later).
  always_ff @(posedge clk_i) begin
    if (kw_open) begin
      kw_c_q <= open_chain_i;
      kw_kwp_q <= (open_i.alg == ALG_KWP_IMPORT);
      kw_plen_q <= imp_plen(
          key_size_e'(open_i.attr.key_size), usage_e'(open_i.attr.usage), open_i.attr.xpn
      );
      kw_nm1_q <= RIDX_W'(open_semis - 4'd2);
      kw_t_q <= imp_steps(open_semis);
      kw_ridx_q <= RIDX_W'(open_semis - 4'd2);
      kw_item_q <= '0;
    end else begin
      if (kw_item) begin
        kw_item_q <= kw_item_q + 1'b1;
      end
      if (kw_ret) begin
        kw_t_q    <= kw_tn_q;
        kw_ridx_q <= kw_rn_q;
      end
    end
    if (kw_ph_q != KW_IDLE) begin
      kw_tn_q <= kw_t_q - 1'b1;
      kw_rn_q <= (kw_ridx_q == '0) ? kw_nm1_q : kw_ridx_q - 1'b1;
    end
  end

  // Pad byte mask of KWP: bytes kw_plen .. 8n - 1 of P, decoded during the blob load.
  always_ff @(posedge clk_i) begin
    if (kw_ph_q == KW_LOAD) begin
      for (int unsigned b = 0; b < P_BYTES; b++) begin
        kw_mask_q[b] <= (PLEN_W'(b) >= kw_plen_q) && (RIDX_W'(b >> 3) <= kw_nm1_q);
      end
    end
  end

  // R array, A of the last step and the attributes: loaded by the blob and the steps,
  // zeroed at the verdict (their values move into the import port) and at an early end.
  always_ff @(posedge clk_i) begin
    if (kw_clr) begin
      kw_r_q    <= '0;
      kw_a_q    <= '0;
      kw_attr_q <= '0;
    end else begin
      if (kw_open) begin
        kw_attr_q <= open_i.attr;
      end
      if (kw_item) begin
        if (kw_item_q == '0) begin
          kw_r_q[0] <= crd_data_i[SEMI_W-1:0];
        end else begin
          // Item k >= 1: C[2k] and C[2k+1], that is R[2k] and R[2k+1]; item 4 (n = 8)
          // holds C[8] only.
          kw_r_q[kw_hi_idx] <= crd_data_i[BLK_W-1:SEMI_W];
          if (kw_item_q != 3'd4) begin
            kw_r_q[kw_lo_idx] <= crd_data_i[SEMI_W-1:0];
          end
        end
      end
      if (kw_ret) begin
        kw_r_q[kw_ridx_q] <= ret_block_i[SEMI_W-1:0];
      end
      if (kw_last) begin
        kw_a_q <= ret_block_i[BLK_W-1:SEMI_W];
      end
    end
  end

  // Verdict: every check on every unwrap, in one cycle; the status names none of them.
  logic [R_WORDS*SEMI_W-1:0] kw_p;
  logic [P_BYTES-1:0] p_nz;
  logic chk_icv1;
  logic chk_icv2;
  logic chk_len;
  logic chk_pad;

  // P = R[1] || .. || R[8], byte 0 of P in the top bits.
  always_comb begin
    for (int unsigned w = 0; w < R_WORDS; w++) begin
      kw_p[(R_WORDS-w)*SEMI_W-1-:SEMI_W] = kw_r_q[w];
    end
  end

  always_comb begin
    for (int unsigned b = 0; b < P_BYTES; b++) begin
      p_nz[b] = |kw_p[R_WORDS*SEMI_W-1-8*b-:8];
    end
  end

  assign chk_icv1 = (kw_a_q == KW_ICV1);
  assign chk_icv2 = (kw_a_q[SEMI_W-1:32] == KW_ICV2);
  assign chk_len  = (kw_a_q[31:0] == {{(32 - PLEN_W) {1'b0}}, kw_plen_q});
  assign chk_pad  = ((p_nz & kw_mask_q) == '0);
  assign kw_pass  = kw_kwp_q ? (chk_icv2 && chk_len && chk_pad) : chk_icv1;

  // ---------------------------------------------------------------------------------------
  // Import port: imp_res to the key-load sequencer, imp_done_i back
  // ---------------------------------------------------------------------------------------
  // The plaintext's parts ("Key import descriptor", wrapped plaintext): the key first, then
  // the salt (XPN) or Key2 (XTS), byte 0 of P in the top bits.
  logic [ KEY_W-1:0] p_key;
  logic [ KEY_W-1:0] p_key2;
  logic [SALT_W-1:0] p_salt;

  always_comb begin
    case (key_size_e'(kw_attr_q.key_size))
      KS_128: begin
        p_key  = {kw_p[511:384], 128'd0};
        p_key2 = {kw_p[383:256], 128'd0};
        p_salt = kw_p[383:288];
      end
      KS_192: begin
        p_key  = {kw_p[511:320], 64'd0};
        p_key2 = {kw_p[319:128], 64'd0};
        p_salt = kw_p[319:224];
      end
      default: begin
        p_key  = kw_p[511:256];
        p_key2 = kw_p[255:0];
        p_salt = kw_p[255:160];
      end
    endcase
  end

  assign kw_drained   = c_drained_i && c_endw_i;
  assign kw_early_res = kw_open_q && kw_drained && !kw_given_q && !imp_v_q;
  assign imp_load     = kw_verdict || kw_early_res || imp_nochain_i;
  assign imp_hs       = imp_v_q && imp_res_ready_i;

  always_comb begin
    imp_d = '0;
    if (kw_verdict && kw_pass) begin
      imp_d.install  = 1'b1;
      imp_d.tgt      = kw_attr_q.tgt_ctx;
      imp_d.key_size = key_size_e'(kw_attr_q.key_size);
      imp_d.usage    = usage_e'(kw_attr_q.usage);
      imp_d.policy   = kw_attr_q.policy;
      imp_d.xpn      = kw_attr_q.xpn;
      imp_d.key      = p_key;
      if (kw_attr_q.xpn) begin
        imp_d.salt.ssci = {
          kw_attr_q.ssci[7:0], kw_attr_q.ssci[15:8], kw_attr_q.ssci[23:16], kw_attr_q.ssci[31:24]
        };
        imp_d.salt.salt = p_salt;
      end
      if (usage_e'(kw_attr_q.usage) == USE_XTS) begin
        imp_d.key2 = p_key2;
      end
    end else if (kw_verdict) begin
      // Unwrap failed: the sequencer flushes the AES, which holds the last steps' values.
      imp_d.flush = 1'b1;
    end else if (kw_early_res) begin
      imp_d.flush = kw_stepped_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      imp_v_q     <= 1'b0;
      imp_wait_q  <= 1'b0;
      imp_chain_q <= 1'b0;
    end else begin
      if (imp_load) begin
        imp_v_q     <= 1'b1;
        imp_chain_q <= !imp_nochain_i;
      end else if (imp_hs) begin
        imp_v_q <= 1'b0;
      end
      if (imp_hs) begin
        imp_wait_q <= 1'b1;
      end else if (imp_done_i) begin
        imp_wait_q <= 1'b0;
      end
    end
  end

  // The record holds the key only until the sequencer takes it.
  always_ff @(posedge clk_i) begin
    if (imp_load || imp_hs) begin
      imp_q <= imp_load ? imp_d : '0;
    end
  end

  assign imp_res_valid_o = imp_v_q;
  assign imp_res_o       = imp_q;


  assign kw_c_o          = kw_c_q;
  assign kw_open_o       = kw_open_q;
  assign first_o         = kw_first;
  assign verdict_o       = kw_verdict;
  assign pass_o          = kw_pass;
  assign cval_we_o       = kw_cval_we;
  assign cval_o          = kw_cval_d;
  assign push_o          = kw_push;
  assign rpush_o         = kw_rpush;
  assign imp_hs_o        = imp_hs;
  assign imp_chain_o     = imp_chain_q;
  assign imp_wait_o      = imp_wait_q;

  // Signals that only the assertions read (the refusal is the chain table's result).
  logic unused_chk;
  assign unused_chk = ^{c_live_i, c_kill_i, imp_refused_i};

  // Fields of the open record and of the attributes that the unwrap does not use.
  logic unused_in;
  assign unused_in = ^{open_i.slot, open_i.ctx, open_i.dir, open_i.key, open_i.key_size,
                       open_i.aes_dir, open_i.ptr, open_i.aux, open_i.tag_len, open_i.sg,
                       open_i.sg_cnt, open_i.axprot, open_i.axcache, kw_attr_q.rsvd,
                       kw_attr_q.rsvd_hi, open_i.len[LEN_W-1:7], open_i.len[2:0]};

  // ---------------------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(in_valid_known_a, {open_valid_i, imp_nochain_i, imp_done_i})
  `JICE_ASSERT_HS(imp_res_hs, imp_res_valid_o, imp_res_ready_i, imp_res_o)
`ifndef SYNTHESIS
  logic open_len_ok;  // a blob length of the import table
  logic kw_cnt_ok;  // t in 1 .. 48, i - 1 below n

  assign open_len_ok = (open_i.len[2:0] == 3'd0) && (open_i.len >= LEN_W'(24)) &&
                       (open_i.len <= LEN_W'(72));
  assign kw_cnt_ok = (kw_t_q >= STEP_W'(1)) && (kw_t_q <= STEP_W'(48)) && (kw_ridx_q <= kw_nm1_q);
`endif

  // An import of a KW or KWP blob length (24 .. 72 bytes) under an inverse-cipher key; at
  // most one import chain open.
  `JICE_ASSERT(open_alg_a, kw_open |-> alg_import(open_i.alg) && (open_i.aes_dir == AES_INV))
  `JICE_ASSERT(open_len_a, kw_open |-> open_len_ok)
  `JICE_ASSERT(one_import_a, kw_open |-> !kw_open_q)
  `JICE_ASSERT(chain_range_a, kw_open |-> (32'(open_chain_i) < CHAINS))
  // imp_res once per import (open or imp_nochain), never while the previous one waits.
  `JICE_ASSERT_ONEHOT0(imp_src_a, {kw_verdict, kw_early_res, imp_nochain_i})
  `JICE_ASSERT(imp_once_a, imp_load |-> !imp_v_q && !imp_wait_q)
  `JICE_ASSERT(imp_nochain_a, imp_nochain_i |-> !kw_open_q && !kw_open)
  `JICE_ASSERT(imp_done_a, imp_done_i |-> imp_wait_q)
  `JICE_ASSERT(imp_refused_a, imp_refused_i |-> imp_done_i)
  `JICE_ASSERT(
      imp_key_a,
      imp_v_q && !imp_q.install |-> (imp_q.key == '0) && (imp_q.key2 == '0) && (imp_q.salt == '0))
  // Import steps: t in 1 .. 48 and i - 1 below n while running.
  `JICE_ASSERT(kw_cnt_a, (kw_ph_q == KW_RUN) |-> kw_cnt_ok)
  `JICE_ASSERT(kw_n_a, (kw_ph_q != KW_IDLE) |-> (kw_nm1_q >= RIDX_W'(1)))
  `JICE_ASSERT(kw_run_a, (kw_ph_q inside {KW_FIRST, KW_RUN, KW_CHK}) |-> kw_open_q && c_live_i)
  // A zeroize never reaches a running import (the sequencer is reserved for it).
  `JICE_ASSERT(kw_kill_a, kw_open_q && c_live_i |-> !c_kill_i)
  // An import's DONE only from INST with imp_done_i (checked in the chain table).

`ifndef SYNTHESIS
  // Key material: the import registers are zero when no import step runs, the record after
  // its take; s = 6n steps issued before the verdict.
  logic              kw_used_q;
  logic [STEP_W-1:0] kw_steps_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kw_used_q  <= 1'b0;
      kw_steps_q <= '0;
    end else begin
      kw_used_q <= kw_used_q || kw_open;
      if (kw_open) begin
        kw_steps_q <= '0;
      end else if (c_take_i && kw_open_q) begin
        kw_steps_q <= kw_steps_q + 1'b1;
      end
    end
  end
`endif

  `JICE_ASSERT(
      kw_zero_a,
      kw_used_q && (kw_ph_q == KW_IDLE) |-> (kw_r_q == '0) && (kw_a_q == '0) && (kw_attr_q == '0))
  `JICE_ASSERT(imp_zero_a, imp_hs |=> imp_v_q || (imp_q == '0))
  `JICE_ASSERT(kw_steps_a, kw_verdict |-> (kw_steps_q == imp_steps(4'(kw_nm1_q) + 4'd2)))

  `JICE_COVER(c_pass_kw, kw_verdict && kw_pass && !kw_kwp_q)
  `JICE_COVER(c_pass_kwp, kw_verdict && kw_pass && kw_kwp_q)
  `JICE_COVER(c_pass_ks128, kw_verdict && kw_pass && (kw_attr_q.key_size == KS_128))
  `JICE_COVER(c_pass_ks192, kw_verdict && kw_pass && (kw_attr_q.key_size == KS_192))
  `JICE_COVER(c_pass_ks256, kw_verdict && kw_pass && (kw_attr_q.key_size == KS_256))
  `JICE_COVER(c_pass_gcm, kw_verdict && kw_pass && (kw_attr_q.usage == USE_GCM) && !kw_attr_q.xpn)
  `JICE_COVER(c_pass_xpn, kw_verdict && kw_pass && (kw_attr_q.usage == USE_GCM) && kw_attr_q.xpn)
  `JICE_COVER(c_pass_cmac, kw_verdict && kw_pass && (kw_attr_q.usage == USE_CMAC))
  `JICE_COVER(c_pass_kek, kw_verdict && kw_pass && (kw_attr_q.usage == USE_KEK))
  `JICE_COVER(c_pass_xts, kw_verdict && kw_pass && (kw_attr_q.usage == USE_XTS))
  `JICE_COVER(c_fail_icv, kw_verdict && (kw_kwp_q ? !chk_icv2 : !chk_icv1))
  `JICE_COVER(c_fail_len, kw_verdict && kw_kwp_q && chk_icv2 && !chk_len)
  `JICE_COVER(c_fail_pad, kw_verdict && kw_kwp_q && chk_icv2 && chk_len && !chk_pad)
  `JICE_COVER(c_imp_nochain, imp_nochain_i)
  `JICE_COVER(c_imp_wait, imp_v_q && !imp_res_ready_i)
  `JICE_COVER(c_refused, imp_done_i && imp_refused_i)

endmodule : jice_fmt_chain_kw
