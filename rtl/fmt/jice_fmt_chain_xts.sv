// jice_fmt_chain_xts: XTS part of the chain unit (IEEE Std 1619-2018 tweaks T = E(Key2, i)).
// Function: the open of an XTS chain from the J0 stage (xopen_t), into a free chain (the
//           highest free one) and a free tweak buffer; per buffer (one XTS chain each) the
//           next tweak value i (ctwk) with its increment in four 32-bit steps with
//           registered carries, the tweak tokens still to issue (cnt), the tokens in flight
//           (tok_out), the ready condition for the chain table's ready FIFO, and the
//           XTW_DEPTH x 128 buffer (flops, a shift FIFO whose head is word 0) that takes the
//           returned tweaks and the stealing return of the token generator's XC1 token. A
//           release (xrel) stops the chain, zeroes its tweak value and buffer and drops
//           later returns; the buffer is free when the chain table frees the chain.
// Latency:  a pop to the chain's push into the ready FIFO 1 cycle; a take to the next ready
//           2 cycles (one increment step), up to 5 when the increment carries; a return
//           (the chain's return register) to xtw_valid_o 1 cycle.
// Handshakes: xopen_valid_i only with xopen_ready_o (xopen_chain_o and xopen_buf_o from
//           flops); xtw_pop_i[x] only with xtw_valid_o[x] (xtw_o[x] from flops); take,
//           return, release and free events without ready.
`include "jice_assert.svh"

module jice_fmt_chain_xts
  import jice_pkg::*;
  import jice_fmt_pkg::*;
#(
    parameter int unsigned CHAINS = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // open from the J0 stage (jice_fmt_iv)
    input  logic       [  CHAINS-1:0] free_i,                   // chain free next cycle (st_d)
    output logic                      xopen_ready_o,            // a chain and a buffer free
    output logic       [ CHAIN_W-1:0] xopen_chain_o,            // flops
    output logic                      xopen_buf_o,              // flops
    input  logic                      xopen_valid_i,
    input  xopen_t                    xopen_i,
    output logic       [  CHAINS-1:0] open_o,                   // the chain opens this cycle
    // chain table: flops and events of the cycle
    input  logic       [  CHAINS-1:0] inq_i,                    // in the ready FIFO
    input  logic       [  CHAINS-1:0] freed_i,                  // leaves ENDW for FREE
    input  logic                      take_valid_i,             // a chain token is issued
    input  logic       [ CHAIN_W-1:0] take_chain_i,
    input  logic                      ret_valid_i,              // the return register
    input  chain_ret_t                ret_i,
    input  logic       [ CHAIN_W-1:0] hd_i,                     // the ready FIFO's head
    output logic       [  CHAINS-1:0] rdy_o,                    // ready, not in the FIFO
    output logic       [  CHAINS-1:0] rel_o,                    // released this cycle
    output logic       [   BLK_W-1:0] hd_twk_o,                 // tweak value of the head
    // tweak buffers to the token generator (jice_fmt_la)
    output logic       [XTW_BUFS-1:0] xtw_valid_o,              // head word held
    output logic       [   BLK_W-1:0] xtw_o        [XTW_BUFS],
    input  logic       [XTW_BUFS-1:0] xtw_pop_i,
    input  logic                      xrel_valid_i,             // pulse: the job ends
    input  logic                      xrel_buf_i                // its buffer (its chain)
);

  `JICE_STATIC_ASSERT(g_chains_chk, (CHAINS >= 2) && (CHAINS <= MAX_CHAINS),
                      "jice_fmt_chain_xts: CHAINS must be 2..MAX_CHAINS")
  `JICE_STATIC_ASSERT(g_bufs_chk, (XTW_BUFS == 2) && (XTW_DEPTH == 4),
                      "jice_fmt_chain_xts: built for XTW_BUFS = 2 and XTW_DEPTH = 4")

  localparam int unsigned CI_W = $clog2(CHAINS);
  localparam int unsigned WCNT_W = 3;  // words held and tokens in flight, 0 .. XTW_DEPTH
  localparam int unsigned TW_WORDS = BLK_W / 32;  // 32-bit words of a tweak value
  localparam int unsigned TWI_W = 2;  // word index of the increment
  localparam logic [WCNT_W-1:0] DEPTH = WCNT_W'(XTW_DEPTH);

  // Word k of the tweak value (its bytes 4k .. 4k+3, byte 4k the low byte) in internal
  // block order, where byte b is in bits [127-8b -: 8].
  function automatic logic [31:0] tw_word(logic [BLK_W-1:0] t, int unsigned k);
    logic [31:0] w;
    for (int unsigned j = 0; j < 4; j++) begin
      w[8*j+:8] = t[BLK_W-1-8*(4*k+j)-:8];
    end
    return w;
  endfunction

  function automatic logic [BLK_W-1:0] tw_put(logic [BLK_W-1:0] t, int unsigned k, logic [31:0] w);
    logic [BLK_W-1:0] r;
    r = t;
    for (int unsigned j = 0; j < 4; j++) begin
      r[BLK_W-1-8*(4*k+j)-:8] = w[8*j+:8];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per buffer (one XTS chain each)
  // ---------------------------------------------------------------------------------------
  logic [XTW_BUFS-1:0]                           bv_q;  // bound to a chain
  logic [XTW_BUFS-1:0]                           bv_d;
  logic [XTW_BUFS-1:0]                           live_q;  // chain not released
  logic [XTW_BUFS-1:0][  CHAIN_W-1:0]            ch_q;
  logic [XTW_BUFS-1:0][    BLK_W-1:0]            twk_q;  // ctwk: next tweak value
  logic [XTW_BUFS-1:0][ XUNITS_W-1:0]            cnt_q;  // tweak tokens to issue
  logic [XTW_BUFS-1:0]                           inc_q;  // increment running
  logic [XTW_BUFS-1:0][    TWI_W-1:0]            iw_q;  // its word
  logic [XTW_BUFS-1:0][   WCNT_W-1:0]            tok_q;  // tokens in flight
  logic [XTW_BUFS-1:0][   WCNT_W-1:0]            nw_q;  // words held
  logic [XTW_BUFS-1:0][   WCNT_W-1:0]            nw_d;
  logic [XTW_BUFS-1:0][XTW_DEPTH-1:0][BLK_W-1:0] wd_q;  // word 0 is the head

  // Events of the cycle, per buffer.
  logic [XTW_BUFS-1:0]                           b_open;
  logic [XTW_BUFS-1:0]                           b_rel;
  logic [XTW_BUFS-1:0]                           b_take;
  logic [XTW_BUFS-1:0]                           b_ret;  // a return of the chain
  logic [XTW_BUFS-1:0]                           b_wr;  // ... written into the buffer
  logic [XTW_BUFS-1:0]                           b_pop;
  logic [XTW_BUFS-1:0]                           b_free;
  logic [XTW_BUFS-1:0]                           b_clr;  // tweak value and words zeroed
  logic [XTW_BUFS-1:0]                           b_rdy;
  logic [XTW_BUFS-1:0][   WCNT_W-1:0]            b_pos;  // write position after a pop
  logic [XTW_BUFS-1:0][   WCNT_W-1:0]            b_occ;  // tokens in flight + words
  logic [XTW_BUFS-1:0][ TW_WORDS-1:0][     31:0] b_inc;  // each word plus one
  logic [XTW_BUFS-1:0][ TW_WORDS-1:0]            b_ones;  // each word all ones (carry)

  // ---------------------------------------------------------------------------------------
  // Open: the highest free chain (the token generator's open takes the lowest) and the
  // lowest free buffer, both registered from the next-state free flags.
  // ---------------------------------------------------------------------------------------
  logic                                          xo_ready_q;
  logic [ CHAIN_W-1:0]                           xo_chain_q;
  logic                                          xo_buf_q;
  logic                                          free_any;
  logic [ CHAIN_W-1:0]                           free_idx;

  always_comb begin
    free_any = 1'b0;
    free_idx = '0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (free_i[c]) begin
        free_any = 1'b1;
        free_idx = CHAIN_W'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xo_ready_q <= 1'b0;
      xo_chain_q <= '0;
      xo_buf_q   <= 1'b0;
    end else begin
      xo_ready_q <= free_any && (bv_d != '1);
      xo_chain_q <= free_idx;
      xo_buf_q   <= bv_d[0];
    end
  end

  assign xopen_ready_o = xo_ready_q;
  assign xopen_chain_o = xo_chain_q;
  assign xopen_buf_o   = xo_buf_q;

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      open_o[c] = xopen_valid_i && (xo_chain_q == CHAIN_W'(c));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      b_open[x] = xopen_valid_i && (xo_buf_q == 1'(x));
      b_rel[x] = xrel_valid_i && (xrel_buf_i == 1'(x)) && live_q[x];
      b_take[x] = take_valid_i && (take_chain_i == ch_q[x]) && bv_q[x];
      b_ret[x] = ret_valid_i && (ret_i.chain == ch_q[x]) && bv_q[x];
      // Returns after the release are dropped; the release zeroes the words.
      b_wr[x] = b_ret[x] && live_q[x] && !b_rel[x];
      b_pop[x] = xtw_pop_i[x];
      b_clr[x] = b_open[x] || b_rel[x];
      b_pos[x] = nw_q[x] - WCNT_W'(b_pop[x]);
      b_occ[x] = tok_q[x] + nw_q[x];
      // Ready: tweak tokens to issue, the increment idle, room for one more word, and not
      // already in the ready FIFO (a taken chain leaves the FIFO as its increment starts).
      b_rdy[x]  = live_q[x] && !b_rel[x] && (cnt_q[x] != '0) && !inc_q[x] &&
                  (b_occ[x] < DEPTH) && !inq_i[CI_W'(ch_q[x])];
    end
  end

  // The free event depends on the chain table's next state: a block of its own, so that no
  // output of this module depends on it.
  always_comb begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      b_free[x] = bv_q[x] && !live_q[x] && freed_i[CI_W'(ch_q[x])];
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      rdy_o[c] = 1'b0;
      rel_o[c] = 1'b0;
      for (int unsigned x = 0; x < XTW_BUFS; x++) begin
        if (ch_q[x] == CHAIN_W'(c)) begin
          rdy_o[c] = rdy_o[c] || b_rdy[x];
          rel_o[c] = rel_o[c] || b_rel[x];
        end
      end
    end
  end

  // The candidate's block for an XTS chain at the FIFO head: its buffer's tweak value.
  assign hd_twk_o = (bv_q[1] && (ch_q[1] == hd_i)) ? twk_q[1] : twk_q[0];

  // ---------------------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      bv_d[x] = bv_q[x];
      if (b_open[x]) begin
        bv_d[x] = 1'b1;
      end else if (b_free[x]) begin
        bv_d[x] = 1'b0;
      end
      nw_d[x] = nw_q[x] + WCNT_W'(b_wr[x]) - WCNT_W'(b_pop[x]);
      if (b_clr[x]) begin
        nw_d[x] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bv_q   <= '0;
      live_q <= '0;
      inc_q  <= '0;
      iw_q   <= '0;
      tok_q  <= '0;
      nw_q   <= '0;
      cnt_q  <= '0;
    end else begin
      bv_q <= bv_d;
      nw_q <= nw_d;
      for (int unsigned x = 0; x < XTW_BUFS; x++) begin
        if (b_open[x]) begin
          live_q[x] <= 1'b1;
          cnt_q[x]  <= xopen_i.nunits;
          tok_q[x]  <= '0;
          inc_q[x]  <= 1'b0;
          iw_q[x]   <= '0;
        end else begin
          if (b_rel[x]) begin
            live_q[x] <= 1'b0;
          end
          // Tokens in flight: the generator's stealing return (no token of the chain in
          // flight) is not one of them.
          tok_q[x] <= tok_q[x] + WCNT_W'(b_take[x]) - WCNT_W'(b_ret[x] && (tok_q[x] != '0));
          if (b_take[x]) begin
            cnt_q[x] <= cnt_q[x] - 1'b1;
          end
          // Increment after each issue: word 0 in the next cycle, then each carry into the
          // next word in the cycle after; 2^128 - 1 wraps to 0. A release stops it.
          if (b_rel[x]) begin
            inc_q[x] <= 1'b0;
          end else if (b_take[x]) begin
            inc_q[x] <= 1'b1;
            iw_q[x]  <= '0;
          end else if (inc_q[x]) begin
            if (b_ones[x][iw_q[x]] && (iw_q[x] != TWI_W'(TW_WORDS - 1))) begin
              iw_q[x] <= iw_q[x] + 1'b1;
            end else begin
              inc_q[x] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Chain index: loaded at the open.
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      if (b_open[x]) begin
        ch_q[x] <= xo_chain_q;
      end
    end
  end

  // Tweak value: i_0 at the open, the increment word by word (one 32-bit incrementer per
  // word, enabled by the word index: no multiplexer ahead of the add), zero at the release.
  always_comb begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      for (int unsigned k = 0; k < TW_WORDS; k++) begin
        b_inc[x][k]  = tw_word(twk_q[x], k) + 32'd1;
        b_ones[x][k] = (tw_word(twk_q[x], k) == '1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      if (b_clr[x]) begin
        twk_q[x] <= b_open[x] ? xopen_i.tweak : '0;
      end else if (inc_q[x]) begin
        for (int unsigned k = 0; k < TW_WORDS; k++) begin
          if (iw_q[x] == TWI_W'(k)) begin
            twk_q[x] <= tw_put(twk_q[x], k, b_inc[x][k]);
          end
        end
      end
    end
  end

  // Buffer words: a pop shifts every word down by one and zeroes the top (so the popped
  // word is gone); a return is written at the first free position after the pop; an open
  // or a release zeroes every word.
  always_ff @(posedge clk_i) begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      for (int unsigned k = 0; k < XTW_DEPTH; k++) begin
        if (b_clr[x]) begin
          wd_q[x][k] <= '0;
        end else if (b_wr[x] && (b_pos[x] == WCNT_W'(k))) begin
          wd_q[x][k] <= ret_i.block;
        end else if (b_pop[x]) begin
          wd_q[x][k] <= (k == XTW_DEPTH - 1) ? '0 : wd_q[x][(k+1)%XTW_DEPTH];
        end
      end
    end
  end

  // The open record's slot, key and key size are the chain table's.
  logic unused_open;
  assign unused_open = ^{xopen_i.slot, xopen_i.key, xopen_i.key_size};

  for (genvar x = 0; x < XTW_BUFS; x++) begin : g_port
    assign xtw_valid_o[x] = (nw_q[x] != '0);
    assign xtw_o[x]       = wd_q[x][0];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(in_valid_known_a, {xopen_valid_i, xtw_pop_i, xrel_valid_i, take_valid_i,
                                        ret_valid_i})
  `JICE_ASSERT_KNOWN(out_valid_known_a, {xopen_ready_o, xtw_valid_o})
  // Opens: only with xopen_ready_o, of a free chain into a free buffer, with 1 .. 32,768
  // units.
  `JICE_ASSERT(xopen_ready_a, xopen_valid_i |-> xopen_ready_o)
  `JICE_ASSERT(xopen_buf_a, xopen_ready_o |-> !bv_q[xo_buf_q])
  `JICE_ASSERT(xopen_range_a, xopen_ready_o |-> (32'(xo_chain_q) < CHAINS))
  `JICE_ASSERT(xopen_units_a,
               xopen_valid_i |-> (xopen_i.nunits != '0) && (xopen_i.nunits <= 16'd32768))
  // A buffer is used by one chain at a time.
  `JICE_ASSERT(buf_chain_a, bv_q[0] && bv_q[1] |-> (ch_q[0] != ch_q[1]))
  // Releases only of a live chain.
  `JICE_ASSERT(xrel_live_a, xrel_valid_i |-> live_q[xrel_buf_i])

  for (genvar x = 0; x < XTW_BUFS; x++) begin : g_chk
    // Tokens in flight plus words held at most XTW_DEPTH; no return into a full buffer; a
    // pop only of a valid head; tweak tokens only while some are due and never while the
    // increment runs; the stealing return (no token in flight) only after the chain's last
    // tweak token and before its release.
    `JICE_ASSERT(occ_a, bv_q[x] |-> (b_occ[x] <= DEPTH))
    `JICE_ASSERT(wr_room_a, b_wr[x] |-> (nw_q[x] < DEPTH))
    `JICE_ASSERT(pop_valid_a, xtw_pop_i[x] |-> xtw_valid_o[x])
    `JICE_ASSERT(take_cnt_a, b_take[x] |-> live_q[x] && (cnt_q[x] != '0) && !inc_q[x])
    `JICE_ASSERT(steal_a, b_ret[x] && (tok_q[x] == '0) |-> live_q[x] && (cnt_q[x] == '0))
    `JICE_ASSERT(bound_a, !bv_q[x] |-> !live_q[x] && (nw_q[x] == '0))
    // Key material: the tweak value and every word zero once the chain is released.
    `JICE_ASSERT(rel_zero_a, bv_q[x] && !live_q[x] |-> (twk_q[x] == '0) && (wd_q[x] == '0))
  end

`ifndef SYNTHESIS
  // An XTS chain issues exactly its nunits tweak tokens unless it is released early:
  // issued + still to issue is nunits while live.
  logic [XTW_BUFS-1:0][XUNITS_W-1:0] iss_q;
  logic [XTW_BUFS-1:0][XUNITS_W-1:0] nun_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_q <= '0;
      nun_q <= '0;
    end else begin
      for (int unsigned x = 0; x < XTW_BUFS; x++) begin
        if (b_open[x]) begin
          iss_q[x] <= '0;
          nun_q[x] <= xopen_i.nunits;
        end else if (b_take[x]) begin
          iss_q[x] <= iss_q[x] + 1'b1;
        end
      end
    end
  end

  logic [XTW_BUFS-1:0] b_carry;  // the increment carries out of its word

  always_comb begin
    for (int unsigned x = 0; x < XTW_BUFS; x++) begin
      b_carry[x] = inc_q[x] && !b_rel[x] && b_ones[x][iw_q[x]];
    end
  end
`endif

  for (genvar x = 0; x < XTW_BUFS; x++) begin : g_cnt_chk
    `JICE_ASSERT(units_a, live_q[x] |-> (iss_q[x] + cnt_q[x] == nun_q[x]))
  end

  `JICE_COVER(c_xt_carry0, (b_carry & {iw_q[1] == 2'd0, iw_q[0] == 2'd0}) != '0)
  `JICE_COVER(c_xt_carry1, (b_carry & {iw_q[1] == 2'd1, iw_q[0] == 2'd1}) != '0)
  `JICE_COVER(c_xt_carry2, (b_carry & {iw_q[1] == 2'd2, iw_q[0] == 2'd2}) != '0)
  `JICE_COVER(c_xt_wrap, (b_carry & {iw_q[1] == 2'd3, iw_q[0] == 2'd3}) != '0)
  `JICE_COVER(c_xt_full, (nw_q[0] == DEPTH) || (nw_q[1] == DEPTH))
  `JICE_COVER(c_xt_rel_tok, (b_rel & {tok_q[1] != '0, tok_q[0] != '0}) != '0)
  `JICE_COVER(c_xt_steal, (b_wr & {tok_q[1] == '0, tok_q[0] == '0}) != '0)
  `JICE_COVER(c_xt_two, bv_q == '1)

endmodule : jice_fmt_chain_xts
