// jice_sched_cpl: completion path of the queue scheduler.
// Function: keeps the dispatch order of (slot, queue) and checks that job-done reports of
//           the write DMA follow it; builds each completion record (cookie, status and
//           phase, queue, context, ring phase bit, bytes written) and its address
//           cr_base + 16 * cr_wr, and requests the write. The slot is freed once its fields
//           are read into the record; (queue, IRQ bit) of each requested write is kept
//           until its B response, which gives the release event of the queue.
// Latency:  done handshake in cycle d, slot lookup d+1, slot free pulse d+2, cpl_valid_o
//           from d+4 (low address add d+2, high add d+3); release event the cycle after
//           cpl_rsp. One completion per cycle.
// Handshakes: done valid/ready (done_ready_o depends on registered state only); cpl
//           valid/ready, payload registered and held; cpl_rsp has no backpressure.
module jice_sched_cpl
  import jice_pkg::*;
#(
    parameter  int unsigned NUM_QUEUES = 8,
    parameter  int unsigned JOB_SLOTS  = 16,
    parameter  int unsigned BQ_DEPTH   = 8,                   // completion writes awaiting B
    localparam int unsigned QIDX_W     = $clog2(NUM_QUEUES),
    localparam int unsigned SIDX_W     = $clog2(JOB_SLOTS)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // dispatch order (parsed job)
    input  logic                                     disp_valid_i,
    input  logic    [    SIDX_W-1:0]                 disp_slot_i,
    input  logic    [    QIDX_W-1:0]                 disp_qid_i,
    // job done from the write DMA, in dispatch order
    input  logic                                     done_valid_i,
    output logic                                     done_ready_o,
    input  logic    [    SLOT_W-1:0]                 done_slot_i,
    input  status_e                                  done_status_i,
    input  phase_e                                   done_phase_i,
    input  logic    [          31:0]                 done_bytes_i,
    // slot fields (job table)
    output logic    [    SIDX_W-1:0]                 lk_slot_o,
    input  logic    [          63:0]                 lk_cookie_i,
    input  logic    [     CTX_W-1:0]                 lk_ctx_i,
    input  logic                                     lk_irq_i,
    input  status_e                                  lk_status_i,
    // queue values (configuration and completion ring index)
    input  logic    [NUM_QUEUES-1:0][     PTR_W-1:0] cr_base_i,
    input  logic    [NUM_QUEUES-1:0][           2:0] axprot_i,
    input  logic    [NUM_QUEUES-1:0][           3:0] axcache_i,
    input  logic    [NUM_QUEUES-1:0][RING_IDX_W-1:0] cr_wr_i,
    input  logic    [NUM_QUEUES-1:0]                 wr_phase_i,
    output logic                                     issue_o,          // cr_wr of issue_qid_o used
    output logic    [    QIDX_W-1:0]                 issue_qid_o,
    // completion record writes through the write DMA
    output logic                                     cpl_valid_o,
    input  logic                                     cpl_ready_i,
    output logic    [     PTR_W-1:0]                 cpl_addr_o,
    output cpl_t                                     cpl_o,
    output logic    [   QUEUE_W-1:0]                 cpl_qid_o,
    output logic    [           2:0]                 cpl_axprot_o,
    output logic    [           3:0]                 cpl_axcache_o,
    input  logic                                     cpl_rsp_valid_i,
    input  logic    [   QUEUE_W-1:0]                 cpl_rsp_qid_i,
    input  status_e                                  cpl_rsp_err_i,
    // slot free (the cycle after the slot fields are read)
    output logic                                     free_valid_o,
    output logic    [    SIDX_W-1:0]                 free_slot_o,
    // release (the cycle after the B response)
    output logic                                     rel_valid_o,
    output logic    [    QIDX_W-1:0]                 rel_qid_o,
    output logic                                     rel_irq_o,
    output status_e                                  rel_err_o
);

  `include "jice_assert.svh"

  localparam int unsigned CNT_W = $clog2(JOB_SLOTS + 1);
  localparam int unsigned CPL_ALIGN_W = $clog2(CPL_BYTES);  // 4
  localparam int unsigned ADD_W = 32;  // split of address adds
  localparam int unsigned HI_W = PTR_W - ADD_W;
  localparam int unsigned ORD_W = SIDX_W + QIDX_W;
  localparam int unsigned BQ_W = QIDX_W + 1;
  localparam int unsigned BQC_W = $clog2(BQ_DEPTH + 1);

  `JICE_STATIC_ASSERT(g_chk_bq, BQ_DEPTH >= 1, "jice_sched_cpl: BQ_DEPTH must be at least 1")

  // dispatch-order FIFO
  logic                     ord_valid;
  logic                     ord_ready;
  logic    [     ORD_W-1:0] ord_head;
  logic                     ord_in_ready;
  logic    [     CNT_W-1:0] ord_count;
  logic    [    SIDX_W-1:0] ord_slot;
  logic    [    QIDX_W-1:0] ord_qid;
  logic                     done_hs;
  // stage 1: done registered
  logic                     s1_valid_q;
  logic                     s1_valid_d;
  logic    [    SIDX_W-1:0] s1_slot_q;
  logic    [    QIDX_W-1:0] s1_qid_q;
  status_e                  s1_status_q;
  phase_e                   s1_phase_q;
  logic    [          31:0] s1_bytes_q;
  // stage 2: record fields and address operands
  logic                     s2_valid_q;
  logic                     s2_valid_d;
  logic    [    QIDX_W-1:0] s2_qid_q;
  logic                     s2_irq_q;
  cpl_t                     s2_cpl_q;
  cpl_t                     s2_cpl_d;
  logic    [     PTR_W-1:0] s2_base_q;
  logic    [RING_IDX_W-1:0] s2_idx_q;
  logic    [           2:0] s2_prot_q;
  logic    [           3:0] s2_cache_q;
  // stage 3: low half of the address
  logic                     s3_valid_q;
  logic                     s3_valid_d;
  logic    [    QIDX_W-1:0] s3_qid_q;
  logic                     s3_irq_q;
  cpl_t                     s3_cpl_q;
  logic    [     ADD_W-1:0] s3_lo_q;
  logic                     s3_carry_q;
  logic    [      HI_W-1:0] s3_hi_q;
  logic    [           2:0] s3_prot_q;
  logic    [           3:0] s3_cache_q;
  logic    [       ADD_W:0] s3_sum;
  // output register
  logic                     out_valid_q;
  logic                     out_valid_d;
  logic    [    QIDX_W-1:0] out_qid_q;
  logic                     out_irq_q;
  logic    [     PTR_W-1:0] out_addr_q;
  cpl_t                     out_cpl_q;
  logic    [           2:0] out_prot_q;
  logic    [           3:0] out_cache_q;
  // stage moves
  logic                     out_free;
  logic                     s3_adv;
  logic                     s2_adv;
  logic                     s1_adv;
  logic                     cpl_hs;
  // B FIFO
  logic                     bq_in_ready;
  logic                     bq_valid;
  logic    [      BQ_W-1:0] bq_head;
  logic    [     BQC_W-1:0] bq_count;
  logic    [    QIDX_W-1:0] bq_qid;
  logic                     bq_irq;
  // slot free register
  logic                     free_valid_q;
  logic    [    SIDX_W-1:0] free_slot_q;
  // release register
  logic                     rel_valid_q;
  logic    [    QIDX_W-1:0] rel_qid_q;
  logic                     rel_irq_q;
  status_e                  rel_err_q;

  // ---------------------------------------------------------------------------------------
  // Dispatch order. The look-aside channel is in order, so the write DMA reports done in
  // this order; the FIFO's slot and queue are used, the report's slot is checked.
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH(ORD_W),
      .DEPTH(JOB_SLOTS),
      .RAM  (0)
  ) u_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (disp_valid_i),
      .in_ready_o (ord_in_ready),
      .in_data_i  ({disp_slot_i, disp_qid_i}),
      .out_valid_o(ord_valid),
      .out_ready_i(ord_ready),
      .out_data_o (ord_head),
      .count_o    (ord_count)
  );

  assign {ord_slot, ord_qid} = ord_head;

  // Stage moves. done_ready_o uses registered state only, so it has no path from
  // cpl_ready_i.
  assign out_free            = !out_valid_q || cpl_ready_i;
  assign s3_adv              = s3_valid_q && out_free;
  assign s2_adv              = s2_valid_q && (!s3_valid_q || s3_adv);
  assign s1_adv              = s1_valid_q && (!s2_valid_q || s2_adv);
  assign done_ready_o        = !s1_valid_q || !s2_valid_q;
  assign done_hs             = done_valid_i && done_ready_o;
  assign ord_ready           = done_hs;
  assign cpl_hs              = out_valid_q && cpl_ready_i;

  always_comb begin : p_valids
    s1_valid_d  = done_hs || (s1_valid_q && !s1_adv);
    s2_valid_d  = s1_adv || (s2_valid_q && !s2_adv);
    s3_valid_d  = s2_adv || (s3_valid_q && !s3_adv);
    out_valid_d = s3_adv || (out_valid_q && !cpl_ready_i);
  end

  // ---------------------------------------------------------------------------------------
  // Stage 1 logic: the record. A status found at dispatch is the job's first error.
  // ---------------------------------------------------------------------------------------
  assign lk_slot_o   = s1_slot_q;
  assign issue_o     = s1_adv;
  assign issue_qid_o = s1_qid_q;

  always_comb begin : p_record
    s2_cpl_d               = '0;
    s2_cpl_d.cookie        = lk_cookie_i;
    s2_cpl_d.qid           = 4'(s1_qid_q);
    s2_cpl_d.ctx           = lk_ctx_i;
    s2_cpl_d.phase         = wr_phase_i[s1_qid_q];
    s2_cpl_d.bytes_written = s1_bytes_q;
    if (lk_status_i != ST_OK) begin
      s2_cpl_d.status    = lk_status_i;
      s2_cpl_d.err_phase = PH_DISPATCH;
    end else begin
      s2_cpl_d.status    = s1_status_q;
      s2_cpl_d.err_phase = s1_phase_q;
    end
  end

  assign s3_sum = {1'b0, s2_base_q[ADD_W-1:0]} + {1'b0, ADD_W'({s2_idx_q, {CPL_ALIGN_W{1'b0}}})};

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin : p_ctrl_regs
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s2_valid_q   <= 1'b0;
      s3_valid_q   <= 1'b0;
      out_valid_q  <= 1'b0;
      free_valid_q <= 1'b0;
      rel_valid_q  <= 1'b0;
    end else begin
      s1_valid_q   <= s1_valid_d;
      s2_valid_q   <= s2_valid_d;
      s3_valid_q   <= s3_valid_d;
      out_valid_q  <= out_valid_d;
      free_valid_q <= s1_adv;
      rel_valid_q  <= cpl_rsp_valid_i;
    end
  end

  // Slot free: the record has taken the slot's fields (cookie, context, IRQ bit, dispatch
  // status) at s1_adv, and the write DMA reported the job done after its last B, so no unit
  // uses the slot any more. The completion write and its B need only queue and IRQ bit.
  always_ff @(posedge clk_i) begin : p_free_regs
    if (s1_adv) begin
      free_slot_q <= s1_slot_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_s1_regs
    if (done_hs) begin
      s1_slot_q   <= ord_slot;
      s1_qid_q    <= ord_qid;
      s1_status_q <= done_status_i;
      s1_phase_q  <= done_phase_i;
      s1_bytes_q  <= done_bytes_i;
    end
  end

  always_ff @(posedge clk_i) begin : p_s2_regs
    if (s1_adv) begin
      s2_qid_q   <= s1_qid_q;
      s2_irq_q   <= lk_irq_i;
      s2_cpl_q   <= s2_cpl_d;
      s2_base_q  <= cr_base_i[s1_qid_q];
      s2_idx_q   <= cr_wr_i[s1_qid_q];
      s2_prot_q  <= axprot_i[s1_qid_q];
      s2_cache_q <= axcache_i[s1_qid_q];
    end
  end

  always_ff @(posedge clk_i) begin : p_s3_regs
    if (s2_adv) begin
      s3_qid_q   <= s2_qid_q;
      s3_irq_q   <= s2_irq_q;
      s3_cpl_q   <= s2_cpl_q;
      s3_lo_q    <= s3_sum[ADD_W-1:0];
      s3_carry_q <= s3_sum[ADD_W];
      s3_hi_q    <= s2_base_q[PTR_W-1:ADD_W];
      s3_prot_q  <= s2_prot_q;
      s3_cache_q <= s2_cache_q;
    end
  end

  always_ff @(posedge clk_i) begin : p_out_regs
    if (s3_adv) begin
      out_qid_q   <= s3_qid_q;
      out_irq_q   <= s3_irq_q;
      out_addr_q  <= {s3_hi_q + HI_W'(s3_carry_q), s3_lo_q};
      out_cpl_q   <= s3_cpl_q;
      out_prot_q  <= s3_prot_q;
      out_cache_q <= s3_cache_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // B FIFO: one entry per requested completion write, B responses in request order. Its
  // entries are no longer tied to slots; the write DMA holds at most BQ_DEPTH completion
  // writes between the cpl handshake and their B (asserted by a_bq_space).
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(BQ_DEPTH),
      .RAM  (0)
  ) u_bq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_hs),
      .in_ready_o (bq_in_ready),
      .in_data_i  ({out_qid_q, out_irq_q}),
      .out_valid_o(bq_valid),
      .out_ready_i(cpl_rsp_valid_i),
      .out_data_o (bq_head),
      .count_o    (bq_count)
  );

  assign {bq_qid, bq_irq} = bq_head;

  always_ff @(posedge clk_i) begin : p_rel_regs
    if (cpl_rsp_valid_i) begin
      rel_qid_q <= bq_qid;
      rel_irq_q <= bq_irq;
      rel_err_q <= cpl_rsp_err_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign cpl_valid_o   = out_valid_q;
  assign cpl_addr_o    = out_addr_q;
  assign cpl_o         = out_cpl_q;
  assign cpl_qid_o     = QUEUE_W'(out_qid_q);
  assign cpl_axprot_o  = out_prot_q;
  assign cpl_axcache_o = out_cache_q;
  assign free_valid_o  = free_valid_q;
  assign free_slot_o   = free_slot_q;
  assign rel_valid_o   = rel_valid_q;
  assign rel_qid_o     = rel_qid_q;
  assign rel_irq_o     = rel_irq_q;
  assign rel_err_o     = rel_err_q;

  // The reported slot and queue, the FIFO flags and counts are read by the assertions only:
  // the order FIFO and the B FIFO are the authority for slot and queue.
  logic unused_chk;
  assign unused_chk = ^{done_slot_i, cpl_rsp_qid_i, ord_valid, ord_in_ready, ord_count,
                        bq_in_ready, bq_valid, bq_count};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(a_done_hs, done_valid_i, done_ready_o, {done_slot_i, done_status_i, done_phase_i,
                                                          done_bytes_i})
  `JICE_ASSERT_HS(a_cpl_hs, cpl_valid_o, cpl_ready_i, {cpl_addr_o, cpl_o, cpl_qid_o, cpl_axprot_o,
                                                       cpl_axcache_o})
  `JICE_ASSERT(a_done_dispatched, done_valid_i |-> ord_valid)
  `JICE_ASSERT(a_done_in_order, done_valid_i && ord_valid |-> (done_slot_i == SLOT_W'(ord_slot)))
  `JICE_ASSERT(a_order_space, disp_valid_i |-> ord_in_ready)
  `JICE_ASSERT(a_bq_space, cpl_hs |-> bq_in_ready)
  `JICE_ASSERT(a_rsp_expected, cpl_rsp_valid_i |-> bq_valid)
  `JICE_ASSERT(a_rsp_queue, cpl_rsp_valid_i && bq_valid |-> (cpl_rsp_qid_i == QUEUE_W'(bq_qid)))
  `JICE_ASSERT(a_rsp_status,
               cpl_rsp_valid_i |-> (cpl_rsp_err_i inside {ST_OK, ST_WR_SLVERR, ST_WR_DECERR}))
  `JICE_ASSERT(a_cnt_bound, (32'(ord_count) <= JOB_SLOTS) && (32'(bq_count) <= BQ_DEPTH))
  `JICE_ASSERT(a_cpl_aligned, cpl_valid_o |-> (cpl_addr_o[CPL_ALIGN_W-1:0] == '0))
  for (genvar gq = 0; gq < NUM_QUEUES; gq++) begin : g_q_asserts
    // The register file keeps ring base bits [3:0] zero; the address add uses them as they are.
    `JICE_ASSERT(a_base_aligned, cr_base_i[gq][CPL_ALIGN_W-1:0] == '0)
  end

endmodule : jice_sched_cpl
