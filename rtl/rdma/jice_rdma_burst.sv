// jice_rdma_burst: field extents to AXI read bursts.
// Function: an extent of at most 16 beats inside one 4 KB page is one burst; a longer one,
//           or one that crosses 4 KB, is split at span boundaries (16 beats; 4096 is a
//           multiple of the span): stage 1 len - 1; stage 2 end = addr[span] + len - 1 and
//           the upper address plus one; stage 3 offers one burst per cycle (beat-aligned
//           address, ARLEN from 4-bit beat-index differences, first and last byte lanes,
//           field and job end on the last burst). A marker extent becomes a marker
//           candidate. When the extent's job is stopped (stop_i) its remaining bursts are
//           dropped; an extent carrying job_last then becomes a marker with job_last. An
//           offered burst whose job is stopped (cand_stop_i) is withdrawn the same way (a
//           marker when it carries job_last), so no burst of a stopped job is taken.
// Latency:  three cycles from an extent to its first burst candidate.
// Handshakes: ext_i valid/ready; the candidate is a register held until cand_take_i.
`include "jice_assert.svh"

module jice_rdma_burst #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // extents
    input  logic                                           ext_valid_i,
    output logic                                           ext_ready_o,
    input  jice_rdma_pkg::extent_t                         ext_i,
    // stop flag of the stage-3 extent's slot
    output logic                    [jice_pkg::SLOT_W-1:0] cur_slot_o,
    input  logic                                           stop_i,
    // AR candidate
    output logic                                           cand_valid_o,
    input  logic                                           cand_take_i,
    output jice_rdma_pkg::ar_cand_t                        cand_o,
    output jice_rdma_pkg::fld_rec_t                        rec_o,
    // stop flag of the offered candidate's slot
    output logic                    [jice_pkg::SLOT_W-1:0] cand_slot_o,
    input  logic                                           cand_stop_i
);

  import jice_pkg::*;
  import jice_rdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned BL = $clog2(BB);  // byte-lane bits
  localparam int unsigned SL = BL + 4;  // span bits
  localparam int unsigned HW = AXI_ADDR_W - SL;  // upper address bits
  localparam int unsigned ENDW = TOT_W + 1;  // addr[span] + len - 1
  localparam int unsigned NSW = ENDW - SL;  // span count bits
  localparam int unsigned PGW = 12;  // 4 KB page offset bits

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_rdma_burst: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_addr_chk, (HW <= 32) && (AXI_ADDR_W >= 16),
                      "jice_rdma_burst: upper address above the span must be at most 32 bits")

  // Stage 1
  logic                 s1_vld_q;
  extent_t              s1_q;
  logic     [TOT_W-1:0] s1_lenm1_q;
  // Stage 2
  logic                 s2_vld_q;
  extent_t              s2_q;
  logic     [ ENDW-1:0] s2_end_q;
  logic     [   HW-1:0] s2_hinc_q;
  // Stage 3: extent being split
  logic                 s3_vld_q;
  extent_t              s3_q;
  logic     [   SL-1:0] s3_end_q;  // end offset inside the last span
  logic     [   HW-1:0] s3_hcur_q;  // upper address of the next non-first burst
  logic     [  NSW-1:0] s3_nspan_q;  // span boundaries still to cross
  logic                 s3_first_q;
  logic                 s3_one_q;  // the extent is one burst across a span boundary
  // Candidate
  logic                 cand_vld_q;
  ar_cand_t             cand_q;
  fld_rec_t             rec_q;

  logic                 s1_adv;
  logic                 s2_adv;
  logic                 s3_load;
  logic                 produce;  // stage 3 acts this cycle
  logic                 s3_done;
  logic                 cand_load;
  logic                 is_last;
  logic     [      3:0] beat_start;
  ar_cand_t             cand_d;
  fld_rec_t             rec_d;
  logic                 cand_d_vld;
  logic                 withdraw;  // the offered burst's job is stopped
  logic                 s2_one;  // crosses one span boundary, at most 16 beats, same page
  logic                 last_burst;

  // ---------------------------------------------------------------------------------------
  // Stages 1 and 2
  // ---------------------------------------------------------------------------------------
  assign s3_load     = s2_vld_q && (!s3_vld_q || s3_done);
  assign s2_adv      = s1_vld_q && (!s2_vld_q || s3_load);
  assign s1_adv      = ext_valid_i && ext_ready_o;
  assign ext_ready_o = !s1_vld_q || s2_adv;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_vld_q <= 1'b0;
      s2_vld_q <= 1'b0;
      s3_vld_q <= 1'b0;
    end else begin
      if (ext_ready_o) s1_vld_q <= ext_valid_i;
      if (!s2_vld_q || s3_load) s2_vld_q <= s2_adv;
      if (!s3_vld_q || s3_done) s3_vld_q <= s3_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_adv) begin
      s1_q       <= ext_i;
      s1_lenm1_q <= ext_i.len - 1'b1;
    end
    if (s2_adv) begin
      s2_q      <= s1_q;
      s2_end_q  <= ENDW'(s1_q.addr[SL-1:0]) + ENDW'(s1_lenm1_q);
      s2_hinc_q <= s1_q.addr[AXI_ADDR_W-1:SL] + 1'b1;
    end
  end

  // An extent that crosses one span boundary with its end beat index below its start beat
  // index has at most 16 beats; unless its span is the last of a 4 KB page it is one burst.
  assign s2_one = (s2_end_q[ENDW-1:SL] == NSW'(1)) &&
                  (s2_end_q[SL-1:BL] < s2_q.addr[SL-1:BL]) && !(&s2_q.addr[PGW-1:SL]);

  // ---------------------------------------------------------------------------------------
  // Stage 3: one burst per cycle
  // ---------------------------------------------------------------------------------------
  assign cand_load = !cand_vld_q || cand_take_i;
  assign produce = s3_vld_q && cand_load;
  assign is_last = (s3_nspan_q == '0);
  assign last_burst = is_last || (s3_first_q && s3_one_q);
  assign beat_start = s3_first_q ? s3_q.addr[SL-1:BL] : 4'd0;
  assign s3_done = produce && (s3_q.marker || stop_i || last_burst);
  assign cur_slot_o = s3_q.slot;

  always_comb begin
    cand_d       = '0;
    cand_d.prot  = s3_q.prot;
    cand_d.cache = s3_q.cache;
    rec_d        = '0;
    rec_d.slot   = s3_q.slot;
    rec_d.fld    = s3_q.fld;
    cand_d_vld   = 1'b0;
    if (s3_q.marker || stop_i) begin
      // A stopped extent leaves only the job's end, when it carries it.
      cand_d.marker  = 1'b1;
      rec_d.job_last = s3_q.job_last;
      rec_d.fld_last = s3_q.job_last;
      cand_d_vld     = s3_q.job_last;
    end else begin
      cand_d_vld = 1'b1;
      cand_d.addr    = s3_first_q ? ADDR_W'({s3_q.addr[AXI_ADDR_W-1:BL], BL'(0)}) :
                                    ADDR_W'({s3_hcur_q, SL'(0)});
      // 4-bit difference: a one-burst extent across a span boundary wraps modulo 16
      cand_d.arlen = last_burst ? (s3_end_q[SL-1:BL] - beat_start) : (4'd15 - beat_start);
      rec_d.lo = LANE_W'(s3_first_q ? s3_q.addr[BL-1:0] : '0);
      rec_d.hi = LANE_W'(last_burst ? s3_end_q[BL-1:0] : BL'(BB - 1));
      rec_d.fld_last = last_burst && s3_q.fld_last;
      rec_d.job_last = last_burst && s3_q.job_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_load) begin
      s3_q       <= s2_q;
      s3_end_q   <= s2_end_q[SL-1:0];
      s3_hcur_q  <= s2_hinc_q;
      s3_nspan_q <= s2_end_q[ENDW-1:SL];
      s3_first_q <= 1'b1;
      s3_one_q   <= s2_one;
    end else if (produce) begin
      s3_first_q <= 1'b0;
      s3_nspan_q <= s3_nspan_q - 1'b1;
      if (!s3_first_q) begin
        s3_hcur_q <= s3_hcur_q + 1'b1;
      end
    end
  end

  // A stop that reaches the offered burst hides it in the same cycle (the take needs the
  // candidate valid); from the next cycle it is the job's end marker (it carries job_last)
  // or gone. In that cycle nothing is taken, so cand_load is low.
  assign withdraw    = cand_vld_q && !cand_q.marker && cand_stop_i;
  assign cand_slot_o = rec_q.slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_vld_q <= 1'b0;
    end else if (cand_load) begin
      cand_vld_q <= produce && cand_d_vld;
    end else if (withdraw && !rec_q.job_last) begin
      cand_vld_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (produce && cand_d_vld) begin
      cand_q <= cand_d;
      rec_q  <= rec_d;
    end else if (withdraw) begin
      cand_q.marker <= 1'b1;
    end
  end

  assign cand_valid_o = cand_vld_q && !withdraw;
  assign cand_o       = cand_q;
  assign rec_o        = rec_q;

  // Beat index past the candidate's last beat, in its page and in its span: read by the
  // assertions only.
  logic [PGW-BL:0] cand_page_end;
  logic [     4:0] cand_span_end;
  assign cand_page_end = (PGW - BL + 1)'(cand_q.addr[PGW-1:BL]) + (PGW - BL + 1)'(cand_q.arlen);
  assign cand_span_end = 5'(cand_q.addr[SL-1:BL]) + 5'(cand_q.arlen);

  logic unused_chk;
  assign unused_chk = ^{s3_q, cand_page_end, cand_span_end};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(ext_hs_a, ext_valid_i, ext_ready_o, ext_i)
  // An offered candidate stays offered until taken, unless its job is stopped meanwhile.
  `JICE_ASSERT(cand_hold_a, cand_valid_o && !cand_take_i |=> cand_valid_o || withdraw)
  `JICE_ASSERT(withdraw_load_a, withdraw |-> !cand_load)
  // No burst of a stopped job is offered; a withdrawn job end comes back as a marker.
  `JICE_ASSERT(stop_burst_a, cand_valid_o && !cand_o.marker |-> !cand_stop_i)
  `JICE_ASSERT(withdraw_end_a, withdraw && rec_q.job_last |=> cand_valid_o && cand_o.marker)
  `JICE_ASSERT(cand_stable_a, cand_valid_o && !cand_take_i |=> $stable(cand_o) && $stable(rec_o))
  `JICE_ASSERT(take_valid_a, cand_take_i |-> cand_valid_o)
  // A burst stays inside its 4 KB page; one that leaves its span is a whole extent (stage 3
  // holds no rest of it).
  `JICE_ASSERT(page_a, cand_valid_o && !cand_o.marker |-> !cand_page_end[PGW-BL])
  `JICE_ASSERT(span_a,
               cand_valid_o && !cand_o.marker && cand_span_end[4] |-> !s3_vld_q || s3_first_q)
  `JICE_ASSERT(lanes_a,
               cand_valid_o && !cand_o.marker && (cand_o.arlen == '0) |-> rec_o.lo <= rec_o.hi)
  `JICE_ASSERT(ext_len_a, ext_valid_i && !ext_i.marker |-> ext_i.len != '0)

endmodule : jice_rdma_burst
