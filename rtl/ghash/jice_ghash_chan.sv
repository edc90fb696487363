// jice_ghash_chan: GHASH group collection of one channel.
// Function: gathers the channel's GHASH blocks into groups of LANES: the collect buffer holds
//           up to LANES-1 blocks; the LANES-th block, or the LEN block, closes a group, and a
//           NULL closes an empty one. The closing cycle aligns the group to the right-hand
//           lanes (block k of an n-block group to lane LANES-n+k) and offers it for issue at
//           once (bypass); unless it is taken, it enters a two-entry pending FIFO whose head
//           is offered from the next cycle. Keeps the parity of the channel's current job
//           (its accumulator slot), flipped by a token with first set.
// Latency:  a group closing in cycle t is offered in cycle t (bypass) and, if not taken, from
//           the FIFO head in t+1 on.
// Handshakes: tokens arrive without backpressure (one per cycle at most); byp_take_i takes
//           the closing group, hd_pop_i the FIFO head. The FIFO never overflows under the
//           spacing rule (asserted).
`include "jice_assert.svh"

module jice_ghash_chan #(
    parameter int unsigned LANES = 4,
    parameter int unsigned DELAY_MAX = 2  // largest issue delay of a group (asserted)
) (
    input logic clk_i,
    input logic rst_ni,
    // Token of this channel in the collect stage
    input logic tok_vld_i,
    input jice_pkg::gh_kind_e tok_kind_i,
    input logic tok_first_i,
    input logic [127:0] tok_data_i,
    input logic [jice_pkg::SLOT_W-1:0] tok_slot_i,
    input logic [3:0] seq_i,  // close sequence number to give
    output logic job_par_o,  // parity of the token's job
    // Closing group (bypass candidate), cycle of the closing token
    output logic cl_vld_o,
    output logic cl_new_o,  // job's first token is the closing one
    output logic [$clog2(LANES+1)-1:0] cl_n_o,  // blocks, 0 for a NULL
    output logic cl_last_o,  // the job's last group (LEN or NULL)
    output logic cl_fold_o,  // an earlier group of the job exists
    output logic cl_par_o,
    output logic [jice_pkg::SLOT_W-1:0] cl_slot_o,
    output logic [11:0] cl_status_o,  // NULL: phase [11:8], status [7:0]
    output logic [LANES*128-1:0] cl_blk_o,  // aligned: lane j at [128j +: 128]
    input logic byp_take_i,
    // Pending FIFO head
    output logic hd_vld_o,
    output logic [$clog2(LANES+1)-1:0] hd_n_o,
    output logic hd_last_o,
    output logic hd_fold_o,
    output logic hd_par_o,
    output logic [jice_pkg::SLOT_W-1:0] hd_slot_o,
    output logic [11:0] hd_status_o,
    output logic [3:0] hd_seq_o,
    output logic [LANES*128-1:0] hd_blk_o,
    input logic hd_pop_i
);

  import jice_pkg::*;

  localparam int unsigned BLK = 128;
  localparam int unsigned NW = $clog2(LANES + 1);
  localparam int unsigned POS_W = $clog2(LANES);
  localparam int unsigned FIFO_DEPTH = 2;
  localparam logic [POS_W-1:0] POS_LAST = POS_W'(LANES - 1);
  localparam int unsigned STATUS_W = 12;
  // Entry: n, last, fold, par, slot, status, seq, blocks
  localparam int unsigned ENT_W = NW + 3 + SLOT_W + STATUS_W + 4 + LANES * BLK;

  // ---------------------------------------------------------------------------------------
  // Job and collect state
  // ---------------------------------------------------------------------------------------
  logic             open_q;
  logic             open_d;
  logic             par_q;
  logic             par_d;
  logic             fold_q;  // a group of the current job has closed
  logic             fold_d;
  logic [POS_W-1:0] pos_q;  // blocks held in the collect buffer
  logic [POS_W-1:0] pos_d;
  logic [  BLK-1:0] buf_q                                            [LANES-1];
  logic             tok_blk;  // AAD or TEXT
  logic             tok_len;
  logic             tok_null;
  logic             close;
  logic [   NW-1:0] close_n;

  assign tok_blk  = tok_vld_i && ((tok_kind_i == GH_AAD) || (tok_kind_i == GH_TEXT));
  assign tok_len  = tok_vld_i && (tok_kind_i == GH_LEN);
  assign tok_null = tok_vld_i && (tok_kind_i == GH_NULL);

  // Blocks collected before this token: none for a job's first token.
  logic [POS_W-1:0] pos_cur;
  assign pos_cur = tok_first_i ? '0 : pos_q;
  assign job_par_o = tok_first_i ? !par_q : par_q;

  assign close = tok_len || tok_null || (tok_blk && (pos_cur == POS_LAST));
  always_comb begin
    if (tok_null) begin
      close_n = '0;
    end else begin
      close_n = NW'(pos_cur) + NW'(1);
    end
  end

  always_comb begin
    open_d = open_q;
    par_d  = par_q;
    fold_d = fold_q;
    pos_d  = pos_q;
    if (tok_vld_i) begin
      if (tok_first_i) begin
        par_d  = !par_q;
        fold_d = 1'b0;
      end
      open_d = !(tok_len || tok_null);
      if (close) begin
        pos_d  = '0;
        fold_d = 1'b1;
      end else begin
        pos_d = pos_cur + POS_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      par_q  <= 1'b1;  // the first job takes parity 0
      fold_q <= 1'b0;
      pos_q  <= '0;
    end else begin
      open_q <= open_d;
      par_q  <= par_d;
      fold_q <= fold_d;
      pos_q  <= pos_d;
    end
  end

  for (genvar k = 0; k < LANES - 1; k++) begin : g_buf
    always_ff @(posedge clk_i) begin
      if (tok_blk && !close && (pos_cur == POS_W'(k))) begin
        buf_q[k] <= tok_data_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Alignment: block k of an n-block group to lane LANES-n+k; the closing token is block
  // n-1 (lane LANES-1). Lanes left of the group are zero.
  // ---------------------------------------------------------------------------------------
  logic [LANES*BLK-1:0] cl_blk;

  always_comb begin
    cl_blk = '0;
    for (int unsigned j = 0; j < LANES; j++) begin
      if (j == LANES - 1) begin
        cl_blk[BLK*j+:BLK] = tok_data_i;
      end else begin
        for (int unsigned k = 0; k < LANES - 1; k++) begin
          // lane j holds buffered block k when LANES-n+k == j, i.e. pos_cur == LANES-1-j+k
          if ((k <= j) && (32'(pos_cur) == (LANES - 1 - j + k))) begin
            cl_blk[BLK*j+:BLK] = buf_q[k];
          end
        end
      end
    end
  end

  assign cl_vld_o    = close;
  assign cl_new_o    = tok_first_i;
  assign cl_n_o      = close_n;
  assign cl_last_o   = tok_len || tok_null;
  assign cl_fold_o   = !tok_first_i && fold_q;
  assign cl_par_o    = job_par_o;
  assign cl_slot_o   = tok_slot_i;
  assign cl_status_o = tok_data_i[STATUS_W-1:0];
  assign cl_blk_o    = cl_blk;

  // ---------------------------------------------------------------------------------------
  // Pending FIFO: two entries, head at entry 0; push and pop in one cycle allowed.
  // ---------------------------------------------------------------------------------------
  logic [FIFO_DEPTH-1:0] ent_vld_q;
  logic [FIFO_DEPTH-1:0] ent_vld_d;
  logic [     ENT_W-1:0] ent_q                                [FIFO_DEPTH];
  logic [     ENT_W-1:0] cl_ent;
  logic                  push;
  logic                  pop;
  logic                  shift;  // entry 1 moves to entry 0
  logic [FIFO_DEPTH-1:0] wr_ent;  // entry written by the push

  assign cl_ent = {close_n, cl_last_o, cl_fold_o, cl_par_o, tok_slot_i, cl_status_o, seq_i, cl_blk};
  assign push = close && !byp_take_i;
  assign pop = hd_pop_i && ent_vld_q[0];
  assign shift = pop && ent_vld_q[1];

  always_comb begin
    ent_vld_d = ent_vld_q;
    wr_ent    = '0;
    if (pop) begin
      ent_vld_d = {1'b0, ent_vld_q[1]};
    end
    if (push) begin
      if (!ent_vld_d[0]) begin
        wr_ent[0] = 1'b1;
      end else begin
        wr_ent[1] = 1'b1;
      end
    end
    ent_vld_d = ent_vld_d | wr_ent;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_vld_q <= '0;
    end else begin
      ent_vld_q <= ent_vld_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_ent[0]) begin
      ent_q[0] <= cl_ent;
    end else if (shift) begin
      ent_q[0] <= ent_q[1];
    end
    if (wr_ent[1]) begin
      ent_q[1] <= cl_ent;
    end
  end

  assign hd_vld_o = ent_vld_q[0];
  assign {hd_n_o, hd_last_o, hd_fold_o, hd_par_o, hd_slot_o, hd_status_o, hd_seq_o,
          hd_blk_o} = ent_q[0];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 2) && (LANES <= MAX_LANES),
                      "jice_ghash_chan: LANES must be 2 to MAX_LANES")
  `JICE_STATIC_ASSERT(g_delay_chk, (DELAY_MAX >= 1) && (DELAY_MAX <= 15),
                      "jice_ghash_chan: DELAY_MAX must be 1 to 15")

  // Job framing: first only outside a job, other tokens only inside one.
  `JICE_ASSERT(a_first_outside_job, tok_vld_i && tok_first_i |-> !open_q)
  `JICE_ASSERT(a_token_inside_job, tok_vld_i && !tok_first_i |-> open_q)
  // The pending FIFO never overflows.
  `JICE_ASSERT(a_fifo_no_overflow, push |-> !(ent_vld_q[1] && !pop))
  `JICE_ASSERT(a_fifo_order, ent_vld_q[1] |-> ent_vld_q[0])
  `JICE_ASSERT(a_bypass_only_close, byp_take_i |-> close && !ent_vld_q[0])
  `JICE_ASSERT(a_pop_only_head, hd_pop_i |-> ent_vld_q[0])

`ifndef SYNTHESIS
  // Issue delay of a pending group: cycles since it closed, checked at its issue.
  logic [3:0] age_q[FIFO_DEPTH];
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q[0] <= '0;
      age_q[1] <= '0;
    end else begin
      age_q[0] <= wr_ent[0] ? 4'd1 : (shift ? age_q[1] + 4'd1 : age_q[0] + 4'd1);
      age_q[1] <= wr_ent[1] ? 4'd1 : age_q[1] + 4'd1;
    end
  end
  `JICE_ASSERT(a_issue_delay, pop |-> (age_q[0] <= 4'(DELAY_MAX)))
  // Every waiting group is within the bound in every cycle, so a group that never issues
  // fails too.
  `JICE_ASSERT(a_wait_bound0, ent_vld_q[0] |-> (age_q[0] <= 4'(DELAY_MAX)))
  `JICE_ASSERT(a_wait_bound1, ent_vld_q[1] |-> (age_q[1] <= 4'(DELAY_MAX)))
`endif

endmodule : jice_ghash_chan
