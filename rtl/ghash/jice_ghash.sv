// jice_ghash: parallel GHASH unit (q lanes, modified Horner form).
// Function: GHASH_H(A, C) of every job of the token stream with LANES lanes: groups of LANES
//           blocks multiplied by H^LANES..H with the accumulator folded into the group's
//           first lane, a last group of n blocks (closed by LEN) by H^n..H ("High-Throughput
//           GCM VLSI Architecture for IEEE 802.1ae Applications", section III). Two
//           accumulator slots per channel (ping-pong) and one for the IV hash; job H powers
//           from a job-slot RAM read at the job's first token; IV hash and multiplier side
//           port on the spare lane. Sums (or a NULL's status) go to sum_o in channel order.
// Latency:  token at in_i in cycle t, in the collect stage at t+1; a group issues at
//           t+1+d (d = issue delay, 0 .. 2 for MUL_STAGES = 2, 0 .. 4 for 3); its sum is on
//           sum_o at t+2+d+MUL_STAGES. Last TEXT at in_i in cycle T: sum_valid_o at T+5 ..
//           T+7 (MUL_STAGES = 2), T+6 .. T+10 (MUL_STAGES = 3).
// Handshakes: in_i and sum_o without backpressure (one token per cycle); ivh_* and mul_*
//           valid/ready with ready from registers; ivh_done_o, mul_rsp_valid_o pulses.
//           Spacing rule jice_pkg::GH_JOB_GAP asserted on the stream (GH_JOB_GAP + 1 cycles
//           from a job's LEN or NULL to the first token of the channel's job after next) and
//           on the slots (slot free at a job's first token).
`include "jice_assert.svh"

module jice_ghash #(
    parameter int unsigned LANES      = 4,
    parameter int unsigned MUL_STAGES = 2,
    parameter int unsigned NUM_SLOTS  = 24
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Token input from the route stage: one per cycle at most, no backpressure
    input  logic                                     in_valid_i,
    input  jice_pkg::gh_in_t                         in_i,
    // Job-slot H-power RAM write port (formatter): H^k at [128(k-1) +: 128]
    input  logic                                     hp_we_i,
    input  logic              [jice_pkg::SLOT_W-1:0] hp_slot_i,
    input  logic              [jice_pkg::HPOW_W-1:0] hp_data_i,
    // IV-hash port (formatter)
    input  logic                                     ivh_valid_i,
    output logic                                     ivh_ready_o,
    input  logic              [jice_pkg::SLOT_W-1:0] ivh_slot_i,
    input  logic              [               127:0] ivh_data_i,
    input  logic                                     ivh_last_i,
    output logic                                     ivh_done_o,
    output logic              [               127:0] ivh_j0_o,
    // Multiplier side port (H-power unit)
    input  logic                                     mul_valid_i,
    output logic                                     mul_ready_o,
    input  logic              [               127:0] mul_a_i,
    input  logic              [               127:0] mul_b_i,
    output logic                                     mul_rsp_valid_o,
    output logic              [               127:0] mul_rsp_o,
    // Final sum of each job to the tag unit, in channel order; no backpressure
    output logic                                     sum_valid_o,
    output jice_pkg::gh_sum_t                        sum_o
);

  import jice_pkg::*;

  localparam int unsigned BLK = 128;
  localparam int unsigned HP_W = LANES * BLK;
  localparam int unsigned NW = $clog2(LANES + 1);
  localparam int unsigned AW = $clog2(NUM_SLOTS);
  localparam int unsigned STATUS_W = 12;
  localparam int unsigned META_W = 2 + 2 + STATUS_W + SLOT_W;
  localparam int unsigned SPARE_META_W = 2;
  // Largest issue delay of a group and smallest sufficient spacing, per MUL_STAGES (found by
  // an exhaustive search of the schedule; see the unit's specification).
  localparam int unsigned DELAY_MAX = (MUL_STAGES <= 2) ? MUL_STAGES : (MUL_STAGES == 3) ? 4 : 5;
  localparam int unsigned GAP_MIN = (MUL_STAGES <= 2) ? 1 : MUL_STAGES;

  `JICE_STATIC_ASSERT(g_lanes_chk, (LANES >= 2) && (LANES <= MAX_LANES),
                      "jice_ghash: LANES must be 2 to MAX_LANES")
  `JICE_STATIC_ASSERT(g_stages_chk, (MUL_STAGES >= 1) && (MUL_STAGES <= LANES),
                      "jice_ghash: MUL_STAGES (GF_MUL_STAGES) must be 1 to LANES")
  `JICE_STATIC_ASSERT(g_gap_chk, GH_JOB_GAP >= GAP_MIN,
                      "jice_ghash: GH_JOB_GAP too small for MUL_STAGES")
  `JICE_STATIC_ASSERT(g_slots_chk, (NUM_SLOTS >= 2) && (NUM_SLOTS <= MAX_SLOTS),
                      "jice_ghash: NUM_SLOTS must be 2 to MAX_SLOTS")

  // ---------------------------------------------------------------------------------------
  // Input register (collect stage s1)
  // ---------------------------------------------------------------------------------------
  logic   s1_vld_q;
  gh_in_t s1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_vld_q <= 1'b0;
    end else begin
      s1_vld_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      s1_q <= in_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Job-slot H-power RAM: data reads (a job's first token, not a NULL) take the port at
  // once; the IV hash's H read takes a cycle without one.
  // ---------------------------------------------------------------------------------------
  logic              data_re;
  logic              iv_rd_req;
  logic [SLOT_W-1:0] iv_rd_slot;
  logic              iv_rd_gnt;
  logic              rd_data_q;  // RAM data of a data read in this cycle
  logic              rd_iv_q;  // RAM data of the IV read in this cycle
  logic [  HP_W-1:0] rdata;

  assign data_re   = in_valid_i && in_i.first && (in_i.kind != GH_NULL);
  assign iv_rd_gnt = iv_rd_req && !data_re;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= 1'b0;
      rd_iv_q   <= 1'b0;
    end else begin
      rd_data_q <= data_re;
      rd_iv_q   <= iv_rd_gnt;
    end
  end

  jice_ram_1r1w #(
      .DEPTH(NUM_SLOTS),
      .WIDTH(HP_W)
  ) u_hpow_ram (
      .clk_i  (clk_i),
      .we_i   (hp_we_i),
      .waddr_i(hp_slot_i[AW-1:0]),
      .wdata_i(hp_data_i[HP_W-1:0]),
      .re_i   (data_re || iv_rd_gnt),
      .raddr_i(data_re ? in_i.slot[AW-1:0] : iv_rd_slot[AW-1:0]),
      .rdata_o(rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Channels
  // ---------------------------------------------------------------------------------------
  logic [1:0]               tok_vld;
  logic [1:0]               job_par;
  logic [1:0]               cl_vld;
  logic [1:0]               cl_new;
  logic [1:0][      NW-1:0] cl_n;
  logic [1:0]               cl_last;
  logic [1:0]               cl_fold;
  logic [1:0]               cl_par;
  logic [1:0][  SLOT_W-1:0] cl_slot;
  logic [1:0][STATUS_W-1:0] cl_status;
  logic [1:0][    HP_W-1:0] cl_blk;
  logic [1:0]               byp_take;
  logic [1:0]               hd_vld;
  logic [1:0][      NW-1:0] hd_n;
  logic [1:0]               hd_last;
  logic [1:0]               hd_fold;
  logic [1:0]               hd_par;
  logic [1:0][  SLOT_W-1:0] hd_slot;
  logic [1:0][STATUS_W-1:0] hd_status;
  logic [1:0][         3:0] hd_seq;
  logic [1:0][    HP_W-1:0] hd_blk;
  logic [1:0]               hd_pop;
  logic [3:0]               seq_q;  // close sequence number of the next group

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q <= '0;
    end else if (|cl_vld) begin
      seq_q <= seq_q + 4'd1;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_chan
    assign tok_vld[c] = s1_vld_q && (s1_q.chan == chan_e'(c));

    jice_ghash_chan #(
        .LANES    (LANES),
        .DELAY_MAX(DELAY_MAX)
    ) u_chan (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .tok_vld_i  (tok_vld[c]),
        .tok_kind_i (s1_q.kind),
        .tok_first_i(s1_q.first),
        .tok_data_i (s1_q.data),
        .tok_slot_i (s1_q.slot),
        .seq_i      (seq_q),
        .job_par_o  (job_par[c]),
        .cl_vld_o   (cl_vld[c]),
        .cl_new_o   (cl_new[c]),
        .cl_n_o     (cl_n[c]),
        .cl_last_o  (cl_last[c]),
        .cl_fold_o  (cl_fold[c]),
        .cl_par_o   (cl_par[c]),
        .cl_slot_o  (cl_slot[c]),
        .cl_status_o(cl_status[c]),
        .cl_blk_o   (cl_blk[c]),
        .byp_take_i (byp_take[c]),
        .hd_vld_o   (hd_vld[c]),
        .hd_n_o     (hd_n[c]),
        .hd_last_o  (hd_last[c]),
        .hd_fold_o  (hd_fold[c]),
        .hd_par_o   (hd_par[c]),
        .hd_slot_o  (hd_slot[c]),
        .hd_status_o(hd_status[c]),
        .hd_seq_o   (hd_seq[c]),
        .hd_blk_o   (hd_blk[c]),
        .hd_pop_i   (hd_pop[c])
    );
  end

  // A job starts with its first token in the collect stage; its slot is {channel, parity}.
  logic       start_vld;
  logic [1:0] start_slot;
  assign start_vld  = s1_vld_q && s1_q.first;
  assign start_slot = {s1_q.chan, job_par[s1_q.chan]};

  // ---------------------------------------------------------------------------------------
  // Issue, lanes, spare-lane users
  // ---------------------------------------------------------------------------------------
  logic                    spare_free;
  logic                    sp_vld;
  logic [         BLK-1:0] sp_a;
  logic [         BLK-1:0] sp_b;
  logic [SPARE_META_W-1:0] sp_meta;
  logic [       LANES-1:0] lane_load;
  logic [        HP_W-1:0] lane_a;
  logic [        HP_W-1:0] lane_b;
  logic                    iss_vld;
  logic [      META_W-1:0] iss_meta;
  logic                    res_vld;
  logic [      META_W-1:0] res_meta;
  logic [         BLK-1:0] res_sum;
  logic                    sp_res_vld;
  logic [SPARE_META_W-1:0] sp_res_meta;
  logic [         BLK-1:0] sp_res;

  jice_ghash_issue #(
      .LANES     (LANES),
      .MUL_STAGES(MUL_STAGES),
      .META_W    (META_W)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cl_vld_i    (cl_vld),
      .cl_new_i    (cl_new),
      .cl_n_i      (cl_n),
      .cl_last_i   (cl_last),
      .cl_fold_i   (cl_fold),
      .cl_par_i    (cl_par),
      .cl_slot_i   (cl_slot),
      .cl_status_i (cl_status),
      .cl_blk_i    (cl_blk),
      .byp_take_o  (byp_take),
      .hd_vld_i    (hd_vld),
      .hd_n_i      (hd_n),
      .hd_last_i   (hd_last),
      .hd_fold_i   (hd_fold),
      .hd_par_i    (hd_par),
      .hd_slot_i   (hd_slot),
      .hd_status_i (hd_status),
      .hd_seq_i    (hd_seq),
      .hd_blk_i    (hd_blk),
      .hd_pop_o    (hd_pop),
      .hload_vld_i (rd_data_q),
      .hload_slot_i(start_slot),
      .hload_data_i(rdata),
      .start_vld_i (start_vld),
      .start_slot_i(start_slot),
      .spare_free_o(spare_free),
      .sp_vld_i    (sp_vld),
      .sp_a_i      (sp_a),
      .sp_b_i      (sp_b),
      .load_o      (lane_load),
      .a_o         (lane_a),
      .b_o         (lane_b),
      .grp_vld_o   (iss_vld),
      .grp_meta_o  (iss_meta),
      .res_vld_i   (res_vld),
      .res_meta_i  (res_meta),
      .res_sum_i   (res_sum),
      .sum_valid_o (sum_valid_o),
      .sum_o       (sum_o)
  );

  jice_ghash_lanes #(
      .LANES       (LANES),
      .MUL_STAGES  (MUL_STAGES),
      .GRP_META_W  (META_W),
      .SPARE_META_W(SPARE_META_W)
  ) u_lanes (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .load_i      (lane_load),
      .a_i         (lane_a),
      .b_i         (lane_b),
      .grp_vld_i   (iss_vld),
      .grp_meta_i  (iss_meta),
      .spare_vld_i (sp_vld),
      .spare_meta_i(sp_meta),
      .grp_vld_o   (res_vld),
      .grp_meta_o  (res_meta),
      .grp_sum_o   (res_sum),
      .spare_vld_o (sp_res_vld),
      .spare_meta_o(sp_res_meta),
      .spare_sum_o (sp_res)
  );

  jice_ghash_ivh #(
      .MUL_STAGES(MUL_STAGES)
  ) u_ivh (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ivh_valid_i    (ivh_valid_i),
      .ivh_ready_o    (ivh_ready_o),
      .ivh_slot_i     (ivh_slot_i),
      .ivh_data_i     (ivh_data_i),
      .ivh_last_i     (ivh_last_i),
      .ivh_done_o     (ivh_done_o),
      .ivh_j0_o       (ivh_j0_o),
      .mul_valid_i    (mul_valid_i),
      .mul_ready_o    (mul_ready_o),
      .mul_a_i        (mul_a_i),
      .mul_b_i        (mul_b_i),
      .mul_rsp_valid_o(mul_rsp_valid_o),
      .mul_rsp_o      (mul_rsp_o),
      .rd_req_o       (iv_rd_req),
      .rd_slot_o      (iv_rd_slot),
      .rd_gnt_i       (iv_rd_gnt),
      .h_load_i       (rd_iv_q),
      .h_data_i       (rdata[BLK-1:0]),
      .spare_free_i   (spare_free),
      .sp_vld_o       (sp_vld),
      .sp_a_o         (sp_a),
      .sp_b_o         (sp_b),
      .sp_meta_o      (sp_meta),
      .sp_res_vld_i   (sp_res_vld),
      .sp_res_meta_i  (sp_res_meta),
      .sp_res_i       (sp_res)
  );

  // Fields wider than this configuration uses (upper H powers, upper slot bits); their
  // ranges are checked by the assertions below.
  logic unused_fields;
  assign unused_fields = ^{hp_data_i, hp_slot_i, iv_rd_slot};

  // ---------------------------------------------------------------------------------------
  // Assertions on the neighbours
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_KNOWN(a_in_valid_known, in_valid_i)
  `JICE_ASSERT(a_in_known, in_valid_i |-> !$isunknown(in_i))
  `JICE_ASSERT(a_in_slot_range, in_valid_i |-> (32'(in_i.slot) < NUM_SLOTS))
  `JICE_ASSERT(a_hp_slot_range, hp_we_i |-> (32'(hp_slot_i) < NUM_SLOTS))
  `JICE_ASSERT(a_ivh_slot_range, ivh_valid_i |-> (32'(ivh_slot_i) < NUM_SLOTS))
  `JICE_ASSERT(a_one_close, $onehot0(cl_vld))
  `JICE_ASSERT_KNOWN(a_out_known, {sum_valid_o, ivh_ready_o, ivh_done_o, mul_ready_o,
                                   mul_rsp_valid_o})

`ifndef SYNTHESIS
  // Spacing rule jice_pkg::GH_JOB_GAP on the GHASH stream: at least GH_JOB_GAP tokens lie
  // between the last token of job k and the first GHASH-bound token of job k+2 of a channel,
  // so the first token comes GH_JOB_GAP + 1 or more cycles after job k's LEN or NULL (a
  // decryption's TAG token, later still, only widens the gap). Job k+2 takes the slot
  // {channel, parity} of job k; a cycle count per slot since its last job ended, saturating,
  // checked at the collect stage, where every token arrives one cycle after in_i.
  localparam int unsigned GAP_CYC = GH_JOB_GAP + 1;
  localparam int unsigned GAP_CW = $clog2(GAP_CYC + 1);
  localparam logic [GAP_CW-1:0] GAP_SAT = GAP_CW'(GAP_CYC);

  logic                   end_vld;
  logic [1:0]             tok_sidx;
  logic [3:0][GAP_CW-1:0] since_end_q;

  assign end_vld  = s1_vld_q && ((s1_q.kind == GH_LEN) || (s1_q.kind == GH_NULL));
  assign tok_sidx = {s1_q.chan, job_par[s1_q.chan]};

  for (genvar s = 0; s < 4; s++) begin : g_gap
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        since_end_q[s] <= GAP_SAT;
      end else if (end_vld && (tok_sidx == 2'(s))) begin
        since_end_q[s] <= GAP_CW'(1);
      end else if (since_end_q[s] < GAP_SAT) begin
        since_end_q[s] <= since_end_q[s] + GAP_CW'(1);
      end
    end
  end

  `JICE_ASSERT(a_job_gap, start_vld |-> (since_end_q[start_slot] >= GAP_SAT))
`endif

endmodule : jice_ghash
