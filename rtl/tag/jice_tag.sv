// jice_tag: tag unit: E(K,J0) combine, truncation, constant-time compare, result queues.
// Function: holds E(K,J0), direction and tag length per job slot (from the J0 token) and the
//           expected tag of a decryption (from the TAG token). A GHASH sum is combined with
//           its slot's E(K,J0), truncated to the tag length (the first tag_len bytes, bits
//           [127 : 128-8*tag_len], zero below) and queued in its channel's result FIFO. The
//           FIFO head gives the result: encryption ST_OK with the tag; decryption, once its
//           expected tag is held, ST_OK with the tag or ST_AUTH_FAIL with a zero tag, by a
//           full-width XOR/OR compare in one cycle (no early exit, data-independent timing);
//           an aborted job (NULL) its status and phase without a tag. Taking a result into
//           the output register frees the slot's E(K,J0) and expected tag and writes zeros
//           over them; popped result FIFO words and a taken output register are zeroed too,
//           so no E(K,J0), expected or computed tag stays after its job's result. CMAC_EN: a
//           CMAC job's set (direction, tag length, expected MAC) writes the slot's registers;
//           its MAC C_n is truncated, compared on verify, its result queued for the wdma.
// Latency:  sum_valid_i in cycle t: res_valid_o at t+2 (output register free, expected tag of
//           a decryption held by t); an expected tag arriving at e after the sum: e+2;
//           cmac_mac_valid_i at t: mres_valid_o at t+2 (CMAC result FIFO empty).
// Handshakes: ekj0_*, exp_*, sum_*, cmac_set_*, cmac_mac_* without backpressure;
//           res_valid_o/res_ready_i and mres_valid_o/mres_ready_i valid/ready, held until
//           taken. The result FIFOs never overflow: the jobs in flight bound them (asserted).
`include "jice_assert.svh"

module jice_tag #(
    parameter int unsigned NUM_SLOTS = 24,
    parameter int unsigned LA_DEPTH  = 16,
    parameter int unsigned IL_DEPTH  = 8,
    parameter bit          CMAC_EN   = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Route stage: E(K,J0) with direction and tag length, at the job's J0 token
    input  logic                          ekj0_valid_i,
    input  jice_pkg::tag_ekj0_t           ekj0_i,
    // Route stage: expected tag of a decryption, at the job's TAG token
    input  logic                          exp_valid_i,
    input  jice_pkg::tag_exp_t            exp_i,
    // GHASH: final sum of each job, or the NULL status of a failed job, in channel order
    input  logic                          sum_valid_i,
    input  jice_pkg::gh_sum_t             sum_i,
    // Results per channel (index jice_pkg::CH_LA = 0, CH_IL = 1), job order, valid/ready
    output logic                    [1:0] res_valid_o,
    input  logic                    [1:0] res_ready_i,
    output jice_pkg::tag_res_t            res_o           [2],
    // Chain unit: a CMAC job's direction, tag length and expected MAC, once per job before
    // its MAC; clr = 1 clears the slot (the job ended before its MAC token)
    input  logic                          cmac_set_valid_i,
    input  jice_pkg::tag_cmac_t           cmac_set_i,
    // Route stage: C_n of a CMAC job's MAC token
    input  logic                          cmac_mac_valid_i,
    input  jice_pkg::tag_cmac_mac_t       cmac_mac_i,
    // CMAC results to the write DMA's detached intake, in MAC order, valid/ready
    output logic                          mres_valid_o,
    input  logic                          mres_ready_i,
    output jice_pkg::chain_res_t          mres_o
);

  import jice_pkg::*;

  localparam int unsigned BLK = 128;
  localparam int unsigned AW = $clog2(NUM_SLOTS);
  localparam int unsigned STATUS_BITS = 8;
  localparam int unsigned PHASE_BITS = 4;
  // Result FIFO entry: slot, aborted, and one word: the truncated tag, or for an aborted job
  // the NULL token's status and phase in its low bits. The direction and tag length are read
  // from the slot's registers at the head: they are written at the job's J0 token and stay
  // until the slot's next job, which cannot start before this result is taken.
  localparam int unsigned ENT_W = SLOT_W + 1 + BLK;
  localparam int unsigned FLOP_MAX = jice_ram_macro_pkg::flop_max_bits();
  // CMAC result FIFO: one result per look-aside job at most.
  localparam int unsigned CMAC_DEPTH = (NUM_SLOTS > IL_DEPTH) ? (NUM_SLOTS - IL_DEPTH) : 1;
  localparam int unsigned MRES_W = $bits(chain_res_t);

  `JICE_STATIC_ASSERT(g_slots_chk, (NUM_SLOTS >= 2) && (NUM_SLOTS <= MAX_SLOTS),
                      "jice_tag: NUM_SLOTS must be 2 to MAX_SLOTS")
  `JICE_STATIC_ASSERT(g_flop_chk, NUM_SLOTS * BLK <= 4096,
                      "jice_tag: per-slot arrays over 4,096 bits need a RAM")
  `JICE_STATIC_ASSERT(g_depth_chk, (LA_DEPTH >= 1) && (IL_DEPTH >= 1),
                      "jice_tag: result FIFO depths must be at least 1")
  // The result FIFOs are flops: each must stay within the specification's limit for arrays
  // outside a RAM wrapper (4,096 bits: LA_DEPTH and IL_DEPTH up to 30 at 134 bits a word).
  `JICE_STATIC_ASSERT(g_fifo_flop_chk,
                      (LA_DEPTH * ENT_W <= FLOP_MAX) && (IL_DEPTH * ENT_W <= FLOP_MAX),
                      "jice_tag: a result FIFO over 4,096 bits needs a RAM")
  `JICE_STATIC_ASSERT(g_cmac_depth_chk,
                      !CMAC_EN || ((NUM_SLOTS > IL_DEPTH) && (CMAC_DEPTH * MRES_W <= FLOP_MAX)),
                      "jice_tag: the CMAC result FIFO must hold 1 .. 4,096 / 150 results")

  // Byte mask of a tag length: bytes 0 .. tag_len-1 (byte k at bits [127-8k -: 8]).
  function automatic logic [BLK-1:0] tag_mask(logic [TAGLEN_W-1:0] tag_len);
    logic [BLK-1:0] m;
    for (int unsigned k = 0; k < BLK_BYTES; k++) begin
      m[BLK-1-8*k-:8] = (TAGLEN_W'(k) < tag_len) ? 8'hff : 8'h00;
    end
    return m;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-slot state (flops: NUM_SLOTS x 128 bits per array)
  // ---------------------------------------------------------------------------------------
  logic  [NUM_SLOTS-1:0] exp_vld_q;
  logic  [      BLK-1:0] ekj0_q                                                 [NUM_SLOTS];
  dir_e                  dir_q                                                  [NUM_SLOTS];
  logic  [ TAGLEN_W-1:0] tlen_q                                                 [NUM_SLOTS];
  logic  [      BLK-1:0] exp_q                                                  [NUM_SLOTS];
  logic  [NUM_SLOTS-1:0] free_slot;  // a result of the slot is taken this cycle

  chan_e                 sum_chan;
  logic  [   SLOT_W-1:0] sum_slot;
  logic                  sum_aborted;
  logic  [      BLK-1:0] sum_val;
  logic  [       AW-1:0] ekj0_idx;
  logic  [       AW-1:0] exp_idx;
  logic  [       AW-1:0] sum_idx;

  // gh_sum_t is {chan, slot, aborted, sum}.
  assign {sum_chan, sum_slot, sum_aborted, sum_val} = sum_i;
  assign ekj0_idx = ekj0_i.slot[AW-1:0];
  assign exp_idx = exp_i.slot[AW-1:0];
  assign sum_idx = sum_slot[AW-1:0];

  // CMAC set and release (CMAC_EN): the set writes the registers that a GCM job's J0 and
  // TAG tokens write; the release is the push of the slot's CMAC result, or a clr.
  logic                 cs_wr;  // a set with clr = 0
  logic                 cs_clr;  // a set with clr = 1
  logic [       AW-1:0] cs_idx;
  logic [      BLK-1:0] cs_exp;  // expected MAC of a verify, masked to the tag length
  logic [NUM_SLOTS-1:0] cm_free;  // the slot's CMAC result is pushed this cycle

  assign cs_wr = CMAC_EN && cmac_set_valid_i && !cmac_set_i.clr;
  assign cs_clr = CMAC_EN && cmac_set_valid_i && cmac_set_i.clr;
  assign cs_idx = cmac_set_i.slot[AW-1:0];
  assign cs_exp = (cmac_set_i.dir == DIR_DEC) ? (cmac_set_i.exp & tag_mask(
      cmac_set_i.tag_len
  )) : '0;

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
    logic cs_hit;
    logic cm_rel;  // CMAC release of the slot: result pushed or clr
    assign cs_hit = cs_wr && (cs_idx == AW'(s));
    assign cm_rel = cm_free[s] || (cs_clr && (cs_idx == AW'(s)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        exp_vld_q[s] <= 1'b0;
      end else begin
        // A new value for the slot wins over the release in the same cycle.
        if (exp_valid_i && (exp_idx == AW'(s))) begin
          exp_vld_q[s] <= 1'b1;
        end else if (cs_hit) begin
          exp_vld_q[s] <= (cmac_set_i.dir == DIR_DEC);
        end else if (free_slot[s] || cm_rel) begin
          exp_vld_q[s] <= 1'b0;
        end
      end
    end

    // The release of a slot (its result taken) writes zeros over its E(K,J0) and expected
    // tag, so that none stays after its job; a new value in the same cycle wins. The expected
    // tag is stored masked to the slot's tag length (written at the J0 token, which precedes
    // the TAG token by at least two tokens), so the compare at the head needs no mask.
    always_ff @(posedge clk_i) begin
      if (ekj0_valid_i && (ekj0_idx == AW'(s))) begin
        ekj0_q[s] <= ekj0_i.ekj0;
        dir_q[s]  <= ekj0_i.dir;
        tlen_q[s] <= ekj0_i.tag_len;
      end else if (cs_hit) begin
        dir_q[s]  <= cmac_set_i.dir;
        tlen_q[s] <= cmac_set_i.tag_len;
      end else if (free_slot[s]) begin
        ekj0_q[s] <= '0;
      end
      if (exp_valid_i && (exp_idx == AW'(s))) begin
        exp_q[s] <= exp_i.tag & tag_mask(tlen_q[s]);
      end else if (cs_hit) begin
        exp_q[s] <= cs_exp;
      end else if (free_slot[s] || cm_rel) begin
        exp_q[s] <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Combine and truncate (cycle of the sum) into the channel's result FIFO
  // ---------------------------------------------------------------------------------------
  logic [  BLK-1:0] sum_tag;
  logic [  BLK-1:0] sum_word;
  logic [ENT_W-1:0] push_ent;
  logic [      1:0] push;
  logic [      1:0] fifo_in_ready;
  logic [      1:0] hd_vld;
  logic [ENT_W-1:0] hd_ent        [2];
  logic [      1:0] pop;
  // Head of a channel: a decryption waiting for its expected tag
  logic [      1:0] hd_wait;

  assign sum_tag = (sum_val ^ ekj0_q[sum_idx]) & tag_mask(tlen_q[sum_idx]);
  // An aborted entry keeps only the NULL token's status and phase (sum[11:0]), no tag bit.
  assign sum_word = sum_aborted ? BLK'(sum_val[STATUS_BITS+PHASE_BITS-1:0]) : sum_tag;
  assign push_ent = {sum_slot, sum_aborted, sum_word};
  assign push = {sum_valid_i && (sum_chan == CH_IL), sum_valid_i && (sum_chan == CH_LA)};

  jice_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(LA_DEPTH),
      .RAM(1'b0),
      .CLEAR_ON_POP(1'b1)
  ) u_fifo_la (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push[CH_LA]),
      .in_ready_o (fifo_in_ready[CH_LA]),
      .in_data_i  (push_ent),
      .out_valid_o(hd_vld[CH_LA]),
      .out_ready_i(pop[CH_LA]),
      .out_data_o (hd_ent[CH_LA]),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(IL_DEPTH),
      .RAM(1'b0),
      .CLEAR_ON_POP(1'b1)
  ) u_fifo_il (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push[CH_IL]),
      .in_ready_o (fifo_in_ready[CH_IL]),
      .in_data_i  (push_ent),
      .out_valid_o(hd_vld[CH_IL]),
      .out_ready_i(pop[CH_IL]),
      .out_data_o (hd_ent[CH_IL]),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // Head of each channel: compare and output register
  // ---------------------------------------------------------------------------------------
  logic [NUM_SLOTS-1:0] free_ch   [2];
  logic [          1:0] out_vld_q;

  for (genvar c = 0; c < 2; c++) begin : g_chan
    logic     [  SLOT_W-1:0] hd_slot;
    logic                    hd_aborted;
    logic     [     BLK-1:0] hd_word;
    dir_e                    hd_dir;
    logic     [TAGLEN_W-1:0] hd_tlen;
    logic     [      AW-1:0] hd_idx;
    logic                    hd_dec;
    logic                    hd_ready;  // the result can be formed
    logic                    mismatch;
    logic                    load;
    tag_res_t                res;
    tag_res_t                out_q;

    assign {hd_slot, hd_aborted, hd_word} = hd_ent[c];
    assign hd_idx = hd_slot[AW-1:0];
    assign hd_dir = dir_q[hd_idx];
    assign hd_tlen = tlen_q[hd_idx];
    assign hd_dec = !hd_aborted && (hd_dir == DIR_DEC);
    // A decryption whose expected tag has not arrived waits at the head ("Latency").
    assign hd_wait[c] = hd_vld[c] && hd_dec && !exp_vld_q[hd_idx];
    assign hd_ready = hd_vld[c] && !hd_wait[c];

    // Constant-time check: all 128 bits compared at once, OR-reduced. Both operands are zero
    // beyond the tag length (the tag masked at the combine, the expected tag at its write).
    assign mismatch = |(hd_word ^ exp_q[hd_idx]);

    always_comb begin
      res.slot = hd_slot;
      if (hd_aborted) begin
        res.status  = status_e'(hd_word[STATUS_BITS-1:0]);
        res.phase   = phase_e'(hd_word[STATUS_BITS+:PHASE_BITS]);
        res.tag_len = '0;
        res.tag     = '0;
      end else begin
        res.status  = (hd_dec && mismatch) ? ST_AUTH_FAIL : ST_OK;
        res.phase   = PH_NONE;
        res.tag_len = hd_tlen;
        res.tag     = hd_word & {BLK{!(hd_dec && mismatch)}};
      end
    end

    assign load   = hd_ready && (!out_vld_q[c] || res_ready_i[c]);
    assign pop[c] = load;

    always_comb begin
      free_ch[c] = '0;
      if (load) begin
        free_ch[c][hd_idx] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_vld_q[c] <= 1'b0;
      end else if (load) begin
        out_vld_q[c] <= 1'b1;
      end else if (res_ready_i[c]) begin
        out_vld_q[c] <= 1'b0;
      end
    end

    // A result taken with no next one leaves zeros in the output register.
    always_ff @(posedge clk_i) begin
      if (load) begin
        out_q <= res;
      end else if (out_vld_q[c] && res_ready_i[c]) begin
        out_q <= '0;
      end
    end

    assign res_valid_o[c] = out_vld_q[c];
    assign res_o[c]       = out_q;

    `JICE_ASSERT(a_res_known, out_vld_q[c] |-> !$isunknown(out_q))
    `JICE_ASSERT(a_fifo_no_overflow, push[c] |-> fifo_in_ready[c])
  end

  assign free_slot = free_ch[CH_LA] | free_ch[CH_IL];

  // ---------------------------------------------------------------------------------------
  // Chain MAC compare (CMAC_EN): truncation and compare in the MAC's cycle, on an XOR and OR
  // tree of its own (never in a GCM result's path); the result register, then the CMAC
  // result FIFO, whose push releases the slot.
  // ---------------------------------------------------------------------------------------
  logic       mreg_vld_q;
  chain_res_t mreg_q;
  logic       mfifo_in_ready;

  if (CMAC_EN) begin : g_cmac
    logic       [ AW-1:0] m_idx;
    logic       [BLK-1:0] m_tag;
    logic                 m_dec;
    logic                 m_mis;
    chain_res_t           m_res;

    assign m_idx = cmac_mac_i.slot[AW-1:0];
    assign m_dec = (dir_q[m_idx] == DIR_DEC);
    assign m_tag = cmac_mac_i.mac & tag_mask(tlen_q[m_idx]);
    // Constant-time check: all 128 bits at once, both operands zero beyond the tag length.
    assign m_mis = |(m_tag ^ exp_q[m_idx]);

    always_comb begin
      m_res        = '0;
      m_res.slot   = cmac_mac_i.slot;
      m_res.status = (m_dec && m_mis) ? ST_AUTH_FAIL : ST_OK;
      m_res.phase  = PH_NONE;
      // Generate: the MAC for the write DMA; verify: neither the MAC nor a tag length.
      m_res.nbytes = m_dec ? '0 : NBYTES_W'(tlen_q[m_idx]);
      m_res.data   = m_tag & {BLK{!m_dec}};
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mreg_vld_q <= 1'b0;
      end else begin
        mreg_vld_q <= cmac_mac_valid_i;
      end
    end

    // The register holds a result for one cycle, then zeros (no MAC stays in it).
    always_ff @(posedge clk_i) begin
      if (cmac_mac_valid_i) begin
        mreg_q <= m_res;
      end else if (mreg_vld_q) begin
        mreg_q <= '0;
      end
    end

    always_comb begin
      cm_free = '0;
      if (mreg_vld_q) begin
        cm_free[mreg_q.slot[AW-1:0]] = 1'b1;
      end
    end

    // Popped words are zeroed: a generate's MAC leaves the unit only to the write DMA.
    jice_fifo #(
        .WIDTH       (MRES_W),
        .DEPTH       (CMAC_DEPTH),
        .RAM         (1'b0),
        .CLEAR_ON_POP(1'b1)
    ) u_fifo_cmac (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (1'b0),
        .in_valid_i (mreg_vld_q),
        .in_ready_o (mfifo_in_ready),
        .in_data_i  (mreg_q),
        .out_valid_o(mres_valid_o),
        .out_ready_i(mres_ready_i),
        .out_data_o (mres_o),
        .count_o    ()
    );
  end else begin : g_no_cmac
    assign mreg_vld_q     = 1'b0;
    assign mreg_q         = '0;
    assign cm_free        = '0;
    assign mfifo_in_ready = 1'b1;
    assign mres_valid_o   = 1'b0;
    assign mres_o         = '0;
    logic unused_cmac;
    assign unused_cmac = ^{cmac_mac_valid_i, cmac_mac_i, mres_ready_i};
  end

  // Result handshakes, per channel at module level (Verilator 5.052 evaluates $stable inside
  // a generate loop of several iterations wrongly).
`ifndef SYNTHESIS
  tag_res_t res_la;
  tag_res_t res_il;
  assign res_la = g_chan[CH_LA].out_q;
  assign res_il = g_chan[CH_IL].out_q;
  `JICE_ASSERT_HS(a_res_la_hs, out_vld_q[CH_LA], res_ready_i[CH_LA], res_la)
  `JICE_ASSERT_HS(a_res_il_hs, out_vld_q[CH_IL], res_ready_i[CH_IL], res_il)
`endif

  // Fields not needed here: the channel of E(K,J0) and of the expected tag (the slot names
  // the job); the FIFO ready flags (used by the overflow assertions).
  logic unused_fields;
  assign unused_fields = ^{ekj0_i.chan, exp_i.chan, fifo_in_ready, mfifo_in_ready};

  // ---------------------------------------------------------------------------------------
  // Assertions on the neighbours
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(a_valid_known, {ekj0_valid_i, exp_valid_i, sum_valid_i, res_ready_i})
  `JICE_ASSERT(a_ekj0_known, ekj0_valid_i |-> !$isunknown(ekj0_i))
  `JICE_ASSERT(a_exp_known, exp_valid_i |-> !$isunknown(exp_i))
  `JICE_ASSERT(a_sum_known, sum_valid_i |-> !$isunknown(sum_i))
  `JICE_ASSERT(a_ekj0_slot_range, ekj0_valid_i |-> (32'(ekj0_i.slot) < NUM_SLOTS))
  `JICE_ASSERT(a_exp_slot_range, exp_valid_i |-> (32'(exp_i.slot) < NUM_SLOTS))
  `JICE_ASSERT(a_sum_slot_range, sum_valid_i |-> (32'(sum_slot) < NUM_SLOTS))
  `JICE_ASSERT(a_ekj0_tag_len, ekj0_valid_i |-> tag_len_ok(ekj0_i.tag_len))
`ifndef SYNTHESIS
  // E(K,J0) held per slot (for the checks only).
  logic [NUM_SLOTS-1:0] ekj0_vld_q;
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_ekj0_vld
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ekj0_vld_q[s] <= 1'b0;
      end else if (ekj0_valid_i && (ekj0_idx == AW'(s))) begin
        ekj0_vld_q[s] <= 1'b1;
      end else if (free_slot[s]) begin
        ekj0_vld_q[s] <= 1'b0;
      end
    end
  end
  // A slot's E(K,J0) and expected tag are not written over while held.
  `JICE_ASSERT(a_ekj0_free, ekj0_valid_i |-> !ekj0_vld_q[ekj0_idx])
  `JICE_ASSERT(a_exp_free, exp_valid_i |-> !exp_vld_q[exp_idx])
  `JICE_ASSERT(a_exp_dec, exp_valid_i |-> ekj0_vld_q[exp_idx] && (dir_q[exp_idx] == DIR_DEC))
  // A sum that is not an abort finds its E(K,J0).
  `JICE_ASSERT(a_sum_ekj0, sum_valid_i && !sum_aborted |-> ekj0_vld_q[sum_idx])
  // A head entry that is not an abort still has its slot's E(K,J0), so the direction and tag
  // length read from the slot at the head are its job's.
  logic [AW-1:0] hd_idx_la;
  logic [AW-1:0] hd_idx_il;
  assign hd_idx_la = g_chan[CH_LA].hd_idx;
  assign hd_idx_il = g_chan[CH_IL].hd_idx;
  `JICE_ASSERT(a_hd_la_ekj0, hd_vld[CH_LA] && !g_chan[CH_LA].hd_aborted |-> ekj0_vld_q[hd_idx_la])
  `JICE_ASSERT(a_hd_il_ekj0, hd_vld[CH_IL] && !g_chan[CH_IL].hd_aborted |-> ekj0_vld_q[hd_idx_il])
`endif

  // Chain MAC compare: one set with clr = 0 per CMAC job (one writer of the slot's
  // registers per job: not over a GCM job's E(K,J0), no J0 token over a set), a clr only
  // after one and before the MAC, a MAC only after the set (on verify with the expected MAC
  // held); no push into a full CMAC result FIFO.
  `JICE_ASSERT_KNOWN(a_cmac_valid_known, {cmac_set_valid_i, cmac_mac_valid_i, mres_ready_i})
  `JICE_ASSERT(a_cmac_set_known, cmac_set_valid_i |-> !$isunknown(cmac_set_i))
  `JICE_ASSERT(a_cmac_mac_known, cmac_mac_valid_i |-> !$isunknown(cmac_mac_i))
  `JICE_ASSERT(a_cmac_set_slot, cmac_set_valid_i |-> (32'(cmac_set_i.slot) < NUM_SLOTS))
  `JICE_ASSERT(a_cmac_mac_slot, cmac_mac_valid_i |-> (32'(cmac_mac_i.slot) < NUM_SLOTS))
  `JICE_ASSERT(
      a_cmac_tag_len,
      cs_wr |-> (cmac_set_i.tag_len >= TAGLEN_W'(4)) && (cmac_set_i.tag_len <= TAGLEN_W'(16)))
  `JICE_ASSERT(a_cmac_exp_zero,
               cs_wr && (cmac_set_i.dir == DIR_DEC) |-> ((cmac_set_i.exp & ~tag_mask(
               cmac_set_i.tag_len)) == '0))
  `JICE_ASSERT(a_cmac_built, CMAC_EN || (!cmac_set_valid_i && !cmac_mac_valid_i))
  `JICE_ASSERT(a_cmac_fifo_room, mreg_vld_q |-> mfifo_in_ready)
  `JICE_ASSERT_HS(a_mres_hs, mres_valid_o, mres_ready_i, mres_o)
  `JICE_ASSERT(a_mres_known, mres_valid_o |-> !$isunknown(mres_o))
`ifndef SYNTHESIS
  logic mres_mac;  // the head carries a MAC (a generate)
  assign mres_mac = mres_valid_o && (mres_o.nbytes != '0);
  `JICE_ASSERT(a_mres_mac_len,
               mres_mac |-> (mres_o.nbytes >= NBYTES_W'(4)) && (mres_o.status == ST_OK))
  // A CMAC set held per slot, from the set to the MAC or a clr (for the checks only).
  logic [NUM_SLOTS-1:0] cset_q;
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_cset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cset_q[s] <= 1'b0;
      end else if (cs_wr && (cs_idx == AW'(s))) begin
        cset_q[s] <= 1'b1;
      end else if ((cmac_mac_valid_i && (cmac_mac_i.slot[AW-1:0] == AW'(s))) ||
                   (cs_clr && (cs_idx == AW'(s)))) begin
        cset_q[s] <= 1'b0;
      end
    end
  end
  `JICE_ASSERT(a_cmac_set_free,
               cs_wr |-> !cset_q[cs_idx] && !ekj0_vld_q[cs_idx] && !exp_vld_q[cs_idx])
  `JICE_ASSERT(a_cmac_no_j0, ekj0_valid_i |-> !cset_q[ekj0_idx])
  `JICE_ASSERT(a_cmac_no_exp, exp_valid_i |-> !cset_q[exp_idx])
  `JICE_ASSERT(a_cmac_clr_after_set, cs_clr |-> cset_q[cs_idx])
  `JICE_ASSERT(a_cmac_mac_after_set, cmac_mac_valid_i |-> cset_q[cmac_mac_i.slot[AW-1:0]])
  logic [AW-1:0] mac_idx;
  assign mac_idx = cmac_mac_i.slot[AW-1:0];
  `JICE_ASSERT(a_cmac_mac_exp,
               cmac_mac_valid_i && (dir_q[mac_idx] == DIR_DEC) |-> exp_vld_q[mac_idx])
  `JICE_ASSERT(a_cmac_set_mac,
               !(cmac_set_valid_i && cmac_mac_valid_i && (cs_idx == cmac_mac_i.slot[AW-1:0])))
`endif
  // CMAC results: generate, verify passed, verify failed; a clr; a head waiting for the
  // write DMA (its det_seen or its MAC writer).
  `JICE_COVER(c_cmac_gen, mreg_vld_q && (mreg_q.nbytes != '0))
  `JICE_COVER(c_cmac_ver_ok, mreg_vld_q && (mreg_q.nbytes == '0) && (mreg_q.status == ST_OK))
  `JICE_COVER(c_cmac_ver_fail, mreg_vld_q && (mreg_q.status == ST_AUTH_FAIL))
  `JICE_COVER(c_cmac_clr, cs_clr)
  `JICE_COVER(c_cmac_wait, mres_valid_o && !mres_ready_i)

  // A decryption's expected tag arriving after its sum: the head waits for it.
  `JICE_COVER(c_late_exp_la, hd_wait[CH_LA])
  `JICE_COVER(c_late_exp_il, hd_wait[CH_IL])

endmodule : jice_tag
