// jice_ghash_issue: GHASH issue arbiter and the four data accumulator slots.
// Function: each cycle issues at most one data group or NULL to the lanes: the oldest ready
//           of the two channels' pending FIFO heads, else the group closing in the collect
//           stage (bypass). A group is ready when it is a NULL, its job's first group, or its
//           slot's previous group issued MUL_STAGES or more cycles ago. Forms the lane
//           operands: lane j = block j (XOR the accumulator on the group's first lane) and
//           H^(LANES-j) of the slot; the accumulator is the lane result of this cycle when it
//           is the slot's previous group (forwarding), else the slot's register. Lane 0 goes
//           to the spare-lane user when the group leaves it free. Holds per slot {channel,
//           parity}: H^1..H^LANES, the accumulator, the cycles since the last issue and the
//           busy flag (job's first token to its last group's issue).
// Latency:  issue decision and operands in the cycle of the candidates; a group's reduced sum
//           is written into its slot's accumulator MUL_STAGES cycles after its issue.
// Handshakes: hd_pop_o/byp_take_o take the candidates; no backpressure elsewhere.
`include "jice_assert.svh"

module jice_ghash_issue #(
    parameter int unsigned LANES      = 4,
    parameter int unsigned MUL_STAGES = 2,
    parameter int unsigned META_W     = 8
) (
    input logic clk_i,
    input logic rst_ni,
    // Candidates of the two channels (index jice_pkg::CH_LA, CH_IL)
    input logic [1:0] cl_vld_i,
    input logic [1:0] cl_new_i,
    input logic [1:0][$clog2(LANES+1)-1:0] cl_n_i,
    input logic [1:0] cl_last_i,
    input logic [1:0] cl_fold_i,
    input logic [1:0] cl_par_i,
    input logic [1:0][jice_pkg::SLOT_W-1:0] cl_slot_i,
    input logic [1:0][11:0] cl_status_i,
    input logic [1:0][LANES*128-1:0] cl_blk_i,
    output logic [1:0] byp_take_o,
    input logic [1:0] hd_vld_i,
    input logic [1:0][$clog2(LANES+1)-1:0] hd_n_i,
    input logic [1:0] hd_last_i,
    input logic [1:0] hd_fold_i,
    input logic [1:0] hd_par_i,
    input logic [1:0][jice_pkg::SLOT_W-1:0] hd_slot_i,
    input logic [1:0][11:0] hd_status_i,
    input logic [1:0][3:0] hd_seq_i,
    input logic [1:0][LANES*128-1:0] hd_blk_i,
    output logic [1:0] hd_pop_o,
    // Slot H powers from the job-slot RAM (registered here) and job starts
    input logic hload_vld_i,
    input logic [1:0] hload_slot_i,  // {channel, parity}
    input logic [LANES*128-1:0] hload_data_i,
    input logic start_vld_i,  // a job's first token
    input logic [1:0] start_slot_i,
    // Spare-lane user (lane 0 when free)
    output logic spare_free_o,
    input logic sp_vld_i,
    input logic [127:0] sp_a_i,
    input logic [127:0] sp_b_i,
    // Lane operands
    output logic [LANES-1:0] load_o,
    output logic [LANES*128-1:0] a_o,
    output logic [LANES*128-1:0] b_o,
    output logic grp_vld_o,
    output logic [META_W-1:0] grp_meta_o,
    // Group results of the lanes (MUL_STAGES after issue)
    input logic res_vld_i,
    input logic [META_W-1:0] res_meta_i,
    input logic [127:0] res_sum_i,
    // Final sums (a job's last group, or its NULL), registered
    output logic sum_valid_o,
    output jice_pkg::gh_sum_t sum_o
);

  import jice_pkg::*;

  localparam int unsigned BLK = 128;
  localparam int unsigned NW = $clog2(LANES + 1);
  localparam int unsigned NSLOT = 4;
  localparam int unsigned CNT_W = $clog2(MUL_STAGES + 1);
  localparam logic [CNT_W-1:0] CNT_READY = CNT_W'(MUL_STAGES);
  localparam int unsigned SEQ_W = 4;
  localparam int unsigned SEQ_HALF = 8;
  localparam int unsigned STATUS_W = 12;

  `JICE_STATIC_ASSERT(g_meta_chk, META_W == 2 + 2 + STATUS_W + SLOT_W,
                      "jice_ghash_issue: META_W must match the meta layout")

  // ---------------------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------------------
  logic [NSLOT-1:0] busy_q;
  logic [NSLOT-1:0] busy_d;
  logic [CNT_W-1:0] cnt_q[NSLOT];
  logic [CNT_W-1:0] cnt_d[NSLOT];
  logic [LANES*BLK-1:0] h_q[NSLOT];
  logic [BLK-1:0] acc_q[NSLOT];
  logic [NSLOT-1:0] slot_rdy;  // previous group of the slot issued MUL_STAGES or more ago

  for (genvar s = 0; s < NSLOT; s++) begin : g_rdy
    assign slot_rdy[s] = (cnt_q[s] >= CNT_READY);
  end

  // ---------------------------------------------------------------------------------------
  // Candidates and arbitration
  // ---------------------------------------------------------------------------------------
  logic [1:0] hd_rdy;
  logic [1:0][1:0] hd_sidx;
  logic [1:0][1:0] cl_sidx;
  logic [1:0] byp_ok;
  logic la_older;  // LA head closed before IL head
  logic gnt_la;
  logic gnt_il;
  logic gnt_byp;
  logic gnt_chan;  // channel of the bypass grant

  for (genvar c = 0; c < 2; c++) begin : g_cand
    assign hd_sidx[c] = {1'(c), hd_par_i[c]};
    assign cl_sidx[c] = {1'(c), cl_par_i[c]};
    assign hd_rdy[c] = hd_vld_i[c] && ((hd_n_i[c] == '0) || !hd_fold_i[c] || slot_rdy[hd_sidx[c]]);
    // The first token of a job cannot issue in its own cycle: its H powers are being
    // written; a NULL needs none.
    assign byp_ok[c] = cl_vld_i[c] && !hd_vld_i[c] &&
                       ((cl_n_i[c] == '0) || (!cl_new_i[c] &&
                        (!cl_fold_i[c] || slot_rdy[cl_sidx[c]])));
  end

  logic [SEQ_W-1:0] seq_diff;
  assign seq_diff = hd_seq_i[CH_IL] - hd_seq_i[CH_LA];
  assign la_older = (seq_diff < SEQ_W'(SEQ_HALF));

  always_comb begin
    gnt_la   = 1'b0;
    gnt_il   = 1'b0;
    gnt_byp  = 1'b0;
    gnt_chan = 1'b0;
    if (hd_rdy[CH_LA] && hd_rdy[CH_IL]) begin
      gnt_la = la_older;
      gnt_il = !la_older;
    end else if (hd_rdy[CH_LA]) begin
      gnt_la = 1'b1;
    end else if (hd_rdy[CH_IL]) begin
      gnt_il = 1'b1;
    end else if (byp_ok[CH_LA]) begin
      gnt_byp = 1'b1;
    end else if (byp_ok[CH_IL]) begin
      gnt_byp  = 1'b1;
      gnt_chan = 1'b1;
    end
  end

  assign hd_pop_o   = {gnt_il, gnt_la};
  assign byp_take_o = {gnt_byp && gnt_chan, gnt_byp && !gnt_chan};

  // ---------------------------------------------------------------------------------------
  // Selected group
  // ---------------------------------------------------------------------------------------
  logic                 gnt;
  logic [       NW-1:0] sel_n;
  logic                 sel_last;
  logic                 sel_fold;
  logic [          1:0] sel_sidx;
  logic [   SLOT_W-1:0] sel_slot;
  logic [ STATUS_W-1:0] sel_status;
  logic [LANES*BLK-1:0] sel_blk;
  logic                 sel_null;
  logic                 sel_new;  // the bypass group of a job that starts this cycle

  assign gnt = gnt_la || gnt_il || gnt_byp;

  always_comb begin
    if (gnt_byp) begin
      sel_n      = cl_n_i[gnt_chan];
      sel_last   = cl_last_i[gnt_chan];
      sel_fold   = cl_fold_i[gnt_chan];
      sel_sidx   = cl_sidx[gnt_chan];
      sel_slot   = cl_slot_i[gnt_chan];
      sel_status = cl_status_i[gnt_chan];
      sel_blk    = cl_blk_i[gnt_chan];
    end else begin
      sel_n      = hd_n_i[gnt_il];
      sel_last   = hd_last_i[gnt_il];
      sel_fold   = hd_fold_i[gnt_il];
      sel_sidx   = hd_sidx[gnt_il];
      sel_slot   = hd_slot_i[gnt_il];
      sel_status = hd_status_i[gnt_il];
      sel_blk    = hd_blk_i[gnt_il];
    end
  end

  assign sel_null = (sel_n == '0);
  assign sel_new  = gnt_byp && cl_new_i[gnt_chan];

  // Result fields of the lanes: {slot index, last, null, status, job slot}
  logic [         1:0] res_sidx;
  logic                res_last;
  logic                res_null;
  logic [STATUS_W-1:0] res_status;
  logic [  SLOT_W-1:0] res_slot;
  assign {res_sidx, res_last, res_null, res_status, res_slot} = res_meta_i;

  // Accumulator of the selected slot: this cycle's result of its previous group, else the
  // slot's register (the previous group issued more than MUL_STAGES cycles ago).
  logic           acc_fwd;
  logic [BLK-1:0] acc_sel;
  assign acc_fwd = res_vld_i && !res_last && !res_null && (res_sidx == sel_sidx);
  assign acc_sel = acc_fwd ? res_sum_i : acc_q[sel_sidx];

  // ---------------------------------------------------------------------------------------
  // Lane operands
  // ---------------------------------------------------------------------------------------
  logic [LANES-1:0] lane_own;
  logic             lane0_data;

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      lane_own[j] = gnt && !sel_null && (32'(sel_n) >= (LANES - j));
    end
  end

  assign lane0_data   = lane_own[0];
  assign spare_free_o = !lane0_data;

  always_comb begin
    for (int unsigned j = 0; j < LANES; j++) begin
      a_o[BLK*j+:BLK] = sel_blk[BLK*j+:BLK];
      if (sel_fold && (32'(sel_n) == (LANES - j))) begin
        a_o[BLK*j+:BLK] = sel_blk[BLK*j+:BLK] ^ acc_sel;
      end
      // lane j multiplies by H^(LANES-j), stored at [128(LANES-j-1) +: 128]
      b_o[BLK*j+:BLK] = h_q[sel_sidx][BLK*(LANES-1-j)+:BLK];
    end
    if (!lane0_data) begin
      a_o[BLK-1:0] = sp_a_i;
      b_o[BLK-1:0] = sp_b_i;
    end
  end

  always_comb begin
    load_o    = lane_own;
    load_o[0] = lane0_data || sp_vld_i;
  end

  assign grp_vld_o  = gnt;
  assign grp_meta_o = {sel_sidx, sel_last, sel_null, sel_status, sel_slot};

  // ---------------------------------------------------------------------------------------
  // Slot state next values
  // ---------------------------------------------------------------------------------------
  always_comb begin
    busy_d = busy_q;
    for (int unsigned s = 0; s < NSLOT; s++) begin
      cnt_d[s] = cnt_q[s];
      if (cnt_q[s] < CNT_READY) begin
        cnt_d[s] = cnt_q[s] + CNT_W'(1);
      end
    end
    if (gnt && !sel_null) begin
      cnt_d[sel_sidx] = CNT_W'(1);
    end
    // A job start wins over the last issue of the slot's previous job in the same cycle;
    // a NULL job that starts and issues in one cycle (bypass) ends free.
    if (start_vld_i) begin
      busy_d[start_slot_i] = 1'b1;
      cnt_d[start_slot_i]  = CNT_READY;
    end
    if (gnt && sel_last && (sel_new || !start_vld_i || (start_slot_i != sel_sidx))) begin
      busy_d[sel_sidx] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      for (int unsigned s = 0; s < NSLOT; s++) begin
        cnt_q[s] <= CNT_READY;
      end
    end else begin
      busy_q <= busy_d;
      cnt_q  <= cnt_d;
    end
  end

  // A slot's last issue (its job's last group or NULL) reads the H powers and the
  // accumulator for the last time: both are written with zeros at its end, so that no H
  // power or partial sum stays after the job. The H powers of a job starting on the slot in
  // the same cycle win; an accumulator result of the slot's job in that cycle loses (the
  // last group has taken it by forwarding). A NULL issues without waiting for the job's
  // group still in the lanes; that group's result finds the slot free and is dropped.
  logic [NSLOT-1:0] slot_clr;
  logic [NSLOT-1:0] acc_we;
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    assign slot_clr[s] = gnt && sel_last && (sel_sidx == 2'(s));
    assign acc_we[s]   = res_vld_i && !res_last && !res_null && (res_sidx == 2'(s)) && busy_q[s];
    always_ff @(posedge clk_i) begin
      if (hload_vld_i && (hload_slot_i == 2'(s))) begin
        h_q[s] <= hload_data_i;
      end else if (slot_clr[s]) begin
        h_q[s] <= '0;
      end
      if (slot_clr[s]) begin
        acc_q[s] <= '0;
      end else if (acc_we[s]) begin
        acc_q[s] <= res_sum_i;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Sum output register: a job's last group, or its NULL with status and phase in [11:0]
  // ---------------------------------------------------------------------------------------
  logic    sum_vld_q;
  gh_sum_t sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_vld_q <= 1'b0;
    end else begin
      sum_vld_q <= res_vld_i && res_last;
    end
  end

  // gh_sum_t is {chan, slot, aborted, sum}; written as a concatenation of its fields.
  // The tag unit takes the sum in its valid cycle; zeros follow unless a new sum does.
  always_ff @(posedge clk_i) begin
    if (res_vld_i && res_last) begin
      sum_q <= {
        chan_e'(res_sidx[1]),
        res_slot,
        res_null,
        res_null ? {{(BLK - STATUS_W) {1'b0}}, res_status} : res_sum_i
      };
    end else if (sum_vld_q) begin
      sum_q <= '0;
    end
  end

  assign sum_valid_o = sum_vld_q;
  assign sum_o       = sum_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Spacing rule (jice_pkg::GH_JOB_GAP): a job's accumulator slot is free at its first token,
  // or its previous job's last group issues in that cycle.
  `JICE_ASSERT(
      a_slot_free_at_start,
      start_vld_i |-> (!busy_q[start_slot_i] || (gnt && sel_last && (sel_sidx == start_slot_i))))
  `JICE_ASSERT(a_hload_with_start, hload_vld_i |-> start_vld_i && (hload_slot_i == start_slot_i))
  `JICE_ASSERT_ONEHOT0(a_one_grant, {gnt_la, gnt_il, gnt_byp})
  `JICE_ASSERT(a_spare_only_free, sp_vld_i |-> spare_free_o)
  `JICE_ASSERT(a_issue_slot_busy,
               gnt |-> busy_q[sel_sidx] || (start_vld_i && (start_slot_i == sel_sidx)))
  `JICE_ASSERT(a_fold_ready, gnt && sel_fold && !sel_null |-> slot_rdy[sel_sidx])
  // Released slots hold zeros: no H power or partial sum stays after a job's last issue.
  for (genvar s = 0; s < NSLOT; s++) begin : g_clr_a
    `JICE_ASSERT(a_slot_cleared,
                 slot_clr[s] && !(hload_vld_i && (hload_slot_i == 2'(s)))
                                 |=> (h_q[s] == '0) && (acc_q[s] == '0))
  end
  `JICE_ASSERT(a_sum_cleared, sum_vld_q && !(res_vld_i && res_last) |=> (sum_q == '0))
  // The close sequence numbers of the two heads stay comparable: a pending group issues
  // within the issue-delay bound (at most 5 cycles, asserted in jice_ghash_chan) and at most
  // one group closes per cycle, so the heads are fewer than SEQ_HALF closes apart.
`ifndef SYNTHESIS
  logic heads_near;
  assign heads_near = (seq_diff < SEQ_W'(SEQ_HALF - 2)) || (seq_diff > SEQ_W'(SEQ_HALF + 2));
  `JICE_ASSERT(a_seq_close, hd_vld_i[CH_LA] && hd_vld_i[CH_IL] |-> heads_near)
`endif
  `JICE_ASSERT_KNOWN(a_gnt_known, {gnt, hd_pop_o, byp_take_o})

`ifndef SYNTHESIS
  // Lane 0 is used by data in at most two consecutive cycles (spare-lane no-starvation).
  logic [1:0] lane0_run_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane0_run_q <= '0;
    end else if (lane0_data) begin
      lane0_run_q <= (lane0_run_q == 2'd3) ? 2'd3 : lane0_run_q + 2'd1;
    end else begin
      lane0_run_q <= '0;
    end
  end
  `JICE_ASSERT(a_lane0_run, lane0_data |-> (lane0_run_q < 2'd2))
`endif

endmodule : jice_ghash_issue
