// jice_wdma_split: destination segments to write bursts.
// Function: per job in dispatch order: a job whose dispatch status is not ST_OK gets one
//           job-end entry; otherwise its segments are taken up to the one with last or err
//           (an error segment gives the job-end entry with the error; a zero-length segment
//           no burst). Each segment is split at span boundaries (16 beats, inside 4 KB):
//           stage 1 len - 1, stage 2 end = addr[span] + len - 1 and the upper address plus
//           one, stage 3 one burst entry per cycle (beat-aligned address, AWLEN, first and
//           last lanes), then the job-end entry after the job's last segment.
// Latency:  three cycles from a segment to its first burst entry.
// Handshakes: job_i, dst_i and bent_o valid/ready; dst_ready_o from registered state only.
`include "jice_assert.svh"

module jice_wdma_split #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // jobs: slot, dispatch status OK, AXI attributes
    input  logic                                        job_valid_i,
    output logic                                        job_ready_o,
    input  logic                 [jice_pkg::SLOT_W-1:0] job_slot_i,
    input  logic                                        job_ok_i,
    input  logic                 [                 2:0] job_prot_i,
    input  logic                 [                 3:0] job_cache_i,
    // destination segments
    input  logic                                        dst_valid_i,
    output logic                                        dst_ready_o,
    input  jice_pkg::dst_seg_t                          dst_i,
    // burst entries
    output logic                                        bent_valid_o,
    input  logic                                        bent_ready_i,
    output jice_wdma_pkg::bent_t                        bent_o
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned BL = $clog2(BB);
  localparam int unsigned SL = BL + 4;
  localparam int unsigned HW = AXI_ADDR_W - SL;
  localparam int unsigned ENDW = TOT_W + 1;
  localparam int unsigned NSW = ENDW - SL;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_wdma_split: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_addr_chk, (HW <= 32) && (AXI_ADDR_W <= ADDR_W) && (AXI_ADDR_W >= 16),
                      "jice_wdma_split: AXI_ADDR_W out of range")

  // A segment with bytes, or a job end, flowing through the three stages.
  typedef struct packed {
    logic              jend;        // job end only
    logic              jend_after;  // the job ends after this segment
    logic [SLOT_W-1:0] slot;
    logic [ADDR_W-1:0] addr;
    logic [TOT_W-1:0]  len;
    logic [2:0]        prot;
    logic [3:0]        cache;
    status_e           dst_err;
  } item_t;

  logic               in_seg_q;  // the job's segments are being taken
  logic  [SLOT_W-1:0] jslot_q;
  logic  [       2:0] jprot_q;
  logic  [       3:0] jcache_q;
  item_t              it_d;
  logic               it_vld;
  logic               s1_vld_q;
  item_t              s1_q;
  logic  [ TOT_W-1:0] s1_lenm1_q;
  logic               s2_vld_q;
  item_t              s2_q;
  logic  [  ENDW-1:0] s2_end_q;
  logic  [    HW-1:0] s2_hinc_q;
  logic               s3_vld_q;
  item_t              s3_q;
  logic  [    SL-1:0] s3_end_q;
  logic  [    HW-1:0] s3_hcur_q;
  logic  [   NSW-1:0] s3_nspan_q;
  logic               s3_first_q;
  logic               s3_tail_q;  // the bursts are out; the job-end entry follows
  logic               s1_rdy;
  logic               s2_adv;
  logic               s3_load;
  logic               s3_done;
  logic               emit;
  logic               is_last;
  logic  [       3:0] beat_start;
  bent_t              bent_d;
  logic               seg_zero;

  // ---------------------------------------------------------------------------------------
  // Input: jobs and segments to items
  // ---------------------------------------------------------------------------------------
  assign seg_zero = (dst_i.len == '0);

  always_comb begin
    it_d         = '0;
    it_d.slot    = in_seg_q ? jslot_q : job_slot_i;
    it_d.prot    = in_seg_q ? jprot_q : job_prot_i;
    it_d.cache   = in_seg_q ? jcache_q : job_cache_i;
    it_d.addr    = ADDR_W'(dst_i.addr[AXI_ADDR_W-1:0]);
    it_d.len     = dst_i.len[TOT_W-1:0];
    it_d.dst_err = ST_OK;
    it_vld       = 1'b0;
    if (!in_seg_q) begin
      it_d.jend = 1'b1;
      it_vld    = job_valid_i && !job_ok_i;
    end else if (dst_valid_i) begin
      if (dst_i.err != ST_OK) begin
        it_d.jend    = 1'b1;
        it_d.dst_err = dst_i.err;
        it_vld       = 1'b1;
      end else if (seg_zero) begin
        it_d.jend = 1'b1;
        it_vld    = dst_i.last;
      end else begin
        it_d.jend_after = dst_i.last;
        it_vld          = 1'b1;
      end
    end
  end

  assign job_ready_o = !in_seg_q && (job_ok_i || s1_rdy);
  // dst_ready_o depends on registered state only: a zero-length segment that is dropped
  // waits for stage 1 like any other, so the segment's length never reaches the ready.
  assign dst_ready_o = in_seg_q && s1_rdy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_seg_q <= 1'b0;
    end else if (!in_seg_q) begin
      in_seg_q <= job_valid_i && job_ok_i;
    end else if (dst_valid_i && dst_ready_o && (dst_i.last || (dst_i.err != ST_OK))) begin
      in_seg_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!in_seg_q && job_valid_i) begin
      jslot_q  <= job_slot_i;
      jprot_q  <= job_prot_i;
      jcache_q <= job_cache_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stages 1 and 2
  // ---------------------------------------------------------------------------------------
  assign s3_load = s2_vld_q && (!s3_vld_q || s3_done);
  assign s2_adv  = s1_vld_q && (!s2_vld_q || s3_load);
  assign s1_rdy  = !s1_vld_q || s2_adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_vld_q <= 1'b0;
      s2_vld_q <= 1'b0;
      s3_vld_q <= 1'b0;
    end else begin
      if (s1_rdy) s1_vld_q <= it_vld;
      if (!s2_vld_q || s3_load) s2_vld_q <= s2_adv;
      if (!s3_vld_q || s3_done) s3_vld_q <= s3_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_rdy && it_vld) begin
      s1_q       <= it_d;
      s1_lenm1_q <= it_d.len - 1'b1;
    end
    if (s2_adv) begin
      s2_q      <= s1_q;
      s2_end_q  <= ENDW'(s1_q.addr[SL-1:0]) + ENDW'(s1_lenm1_q);
      s2_hinc_q <= s1_q.addr[AXI_ADDR_W-1:SL] + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 3: one burst entry per cycle, then the job end
  // ---------------------------------------------------------------------------------------
  assign emit       = s3_vld_q && bent_ready_i;
  assign is_last    = (s3_nspan_q == '0);
  assign beat_start = s3_first_q ? s3_q.addr[SL-1:BL] : 4'd0;
  assign s3_done    = emit && (s3_q.jend || s3_tail_q || (is_last && !s3_q.jend_after));

  always_comb begin
    bent_d         = '0;
    bent_d.slot    = s3_q.slot;
    bent_d.prot    = s3_q.prot;
    bent_d.cache   = s3_q.cache;
    bent_d.dst_err = s3_q.dst_err;
    if (s3_q.jend || s3_tail_q) begin
      bent_d.jend = 1'b1;
    end else begin
      bent_d.addr  = s3_first_q ? ADDR_W'({s3_q.addr[AXI_ADDR_W-1:BL], BL'(0)}) :
                                  ADDR_W'({s3_hcur_q, SL'(0)});
      bent_d.awlen = is_last ? (s3_end_q[SL-1:BL] - beat_start) : (4'd15 - beat_start);
      bent_d.lo = LANE_W'(s3_first_q ? s3_q.addr[BL-1:0] : '0);
      bent_d.hi = LANE_W'(is_last ? s3_end_q[BL-1:0] : BL'(BB - 1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      s3_q       <= s2_q;
      s3_end_q   <= s2_end_q[SL-1:0];
      s3_hcur_q  <= s2_hinc_q;
      s3_nspan_q <= s2_end_q[ENDW-1:SL];
      s3_first_q <= 1'b1;
      s3_tail_q  <= 1'b0;
    end else if (emit && !s3_tail_q) begin
      s3_first_q <= 1'b0;
      s3_nspan_q <= s3_nspan_q - 1'b1;
      s3_tail_q  <= is_last;
      if (!s3_first_q) begin
        s3_hcur_q <= s3_hcur_q + 1'b1;
      end
    end
  end

  assign bent_valid_o = s3_vld_q;
  assign bent_o       = bent_d;

  logic unused_chk;
  assign unused_chk = ^{dst_i.addr[PTR_W-1:AXI_ADDR_W], dst_i.len[SGLEN_W-1:TOT_W], dst_i.slot,
                        s3_q.len};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, {
                  job_slot_i, job_ok_i, job_prot_i, job_cache_i})
  `JICE_ASSERT_HS(dst_hs_a, dst_valid_i, dst_ready_o, dst_i)
  `JICE_ASSERT_HS(bent_hs_a, bent_valid_o, bent_ready_i, bent_o)
  `JICE_ASSERT(seg_slot_a, dst_valid_i && in_seg_q |-> dst_i.slot == jslot_q)
  `JICE_ASSERT(seg_len_a, dst_valid_i && (dst_i.err == ST_OK) |-> dst_i.len < (1 << TOT_W))
  `JICE_ASSERT(
      span_a,
      bent_valid_o && !bent_o.jend |-> (5'(bent_o.addr[SL-1:BL]) + 5'(bent_o.awlen)) <= 5'd15)

endmodule : jice_wdma_split
