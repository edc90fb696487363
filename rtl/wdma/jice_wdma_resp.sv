// jice_wdma_resp: write response tracking and job completion of the write DMA.
// Function: the data write IDs (free list with a registered next-free index, and per ID the
//           record of its burst: slot, bytes, phase), the B register, the per-slot table
//           (outstanding bursts, bytes written, first write error), the done-order FIFO of
//           the in-order jobs, the det_seen flags and the detached-done FIFO of the chain
//           jobs (their in-order part ends at the job-end entry; their result, taken by the
//           MAC writer, enters the FIFO from there, a CMAC generate's with its MAC write's
//           last ID), the round-robin done report of the two FIFO heads (registered grant)
//           with the status precedence, and the request-order FIFO of the completion
//           writes' queues that answers each completion B.
// Latency:  last B of a job to done_valid_o five cycles (B register, ID record, slot count,
//           grant, done register); completion B to cpl_rsp_valid_o one cycle (B register).
// Handshakes: fin_i and done_o valid/ready (done_valid_o from a register); id_valid_o
//           offers the registered next free ID, id_take_i takes it; rec_we_i, mrec_we_i,
//           aw_valid_i, job_take_i, rtake_i, dd_valid_i and cpl_req_i are pulses (cpl_req_i
//           only with cpl_req_ready_o; dd_valid_i always finds room: one job per slot);
//           BREADY high out of reset; cpl_rsp_valid_o a pulse per completion B.
`include "jice_assert.svh"

module jice_wdma_resp #(
    parameter int unsigned AXI_ID_W  = 4,
    parameter int unsigned JOB_SLOTS = 16
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // job intake: the slot's table entry is cleared
    input  logic                                            job_take_i,
    input  logic                  [   jice_pkg::SLOT_W-1:0] job_slot_i,
    // write IDs to the beat engine
    output logic                                            id_valid_o,
    output logic                  [                    3:0] id_o,
    input  logic                                            id_take_i,
    // ID record at a burst's last beat
    input  logic                                            rec_we_i,
    input  logic                  [                    3:0] rec_id_i,
    input  logic                  [   jice_pkg::SLOT_W-1:0] rec_slot_i,
    input  logic                  [                    8:0] rec_bytes_i,
    input  jice_pkg::phase_e                                rec_phase_i,
    // ID record of a MAC write burst (PH_TAG_WR), at its ID take: the count rises with it
    input  logic                                            mrec_we_i,
    input  logic                  [                    3:0] mrec_id_i,
    input  logic                  [   jice_pkg::SLOT_W-1:0] mrec_slot_i,
    input  logic                  [                    8:0] mrec_bytes_i,
    // data AW entries: the slot's outstanding count rises with each
    input  logic                                            aw_valid_i,
    input  logic                  [   jice_pkg::SLOT_W-1:0] aw_slot_i,
    // completion writes taken by the AW arbiter (queue for the response, in request order)
    input  logic                                            cpl_req_i,
    output logic                                            cpl_req_ready_o,
    input  logic                  [  jice_pkg::QUEUE_W-1:0] cpl_req_qid_i,
    // AXI4 write response channel (master)
    input  logic                  [           AXI_ID_W-1:0] m_axi_bid_i,
    input  logic                  [                    1:0] m_axi_bresp_i,
    input  logic                                            m_axi_bvalid_i,
    output logic                                            m_axi_bready_o,
    // jobs finished issuing, in dispatch order
    input  logic                                            fin_valid_i,
    output logic                                            fin_ready_o,
    input  jice_wdma_pkg::fin_t                             fin_i,
    // results of detached chain jobs, taken by the MAC writer: det_seen cleared; the job
    // to the detached-done FIFO
    input  logic                                            rtake_i,
    input  logic                  [   jice_pkg::SLOT_W-1:0] rtake_slot_i,
    input  logic                                            dd_valid_i,
    input  jice_wdma_pkg::ddone_t                           dd_i,
    output logic                  [jice_pkg::MAX_SLOTS-1:0] det_seen_o,
    // job done
    output logic                                            done_valid_o,
    input  logic                                            done_ready_i,
    output logic                  [   jice_pkg::SLOT_W-1:0] done_slot_o,
    output jice_pkg::status_e                               done_status_o,
    output jice_pkg::phase_e                                done_phase_o,
    output logic                  [                   31:0] done_bytes_o,
    // completion write responses
    output logic                                            cpl_rsp_valid_o,
    output logic                  [  jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_o,
    output jice_pkg::status_e                               cpl_rsp_err_o
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned NID = (1 << AXI_ID_W) - 1;  // data burst IDs
  localparam int unsigned IW = 4;
  localparam logic [IW-1:0] CPL_ID = IW'(NID);
  localparam int unsigned CPL_OUT = 4;  // completion writes outstanding
  localparam int unsigned OUTW = 5;  // outstanding bursts per slot, 0..15
  localparam int unsigned SRC_INORD = 0;  // done report sources: in-order jobs
  localparam int unsigned SRC_DET = 1;  // detached chain jobs

  `JICE_STATIC_ASSERT(g_id_chk, (AXI_ID_W >= 2) && (AXI_ID_W <= 4),
                      "jice_wdma_resp: AXI_ID_W must be 2..4")
  `JICE_STATIC_ASSERT(g_slot_chk, (JOB_SLOTS >= 1) && (JOB_SLOTS <= MAX_SLOTS),
                      "jice_wdma_resp: JOB_SLOTS out of range")

  // write IDs
  logic    [      NID-1:0] idfree_q;
  logic    [      NID-1:0] idfree_d;
  logic    [       IW-1:0] idnxt_q;
  logic                    idnxt_vld_q;
  logic    [   SLOT_W-1:0] id_slot_q                                       [      NID];
  logic    [          8:0] id_bytes_q                                      [      NID];
  phase_e                  id_ph_q                                         [      NID];
  // per-slot table
  logic    [     OUTW-1:0] out_q                                           [JOB_SLOTS];
  logic    [         31:0] bytes_q                                         [JOB_SLOTS];
  status_e                 werr_q                                          [JOB_SLOTS];
  phase_e                  wph_q                                           [JOB_SLOTS];
  // completion responses
  logic                    cr_vld;
  logic    [  QUEUE_W-1:0] cr_qid;
  // B
  logic                    b_vld_q;
  logic    [       IW-1:0] b_id_q;
  logic    [          1:0] b_resp_q;
  logic                    b1_vld_q;
  logic    [   SLOT_W-1:0] b1_slot_q;
  logic    [          8:0] b1_bytes_q;
  phase_e                  b1_ph_q;
  logic    [          1:0] b1_resp_q;
  logic                    b_cpl;
  logic                    b_data;
  // done
  logic                    dq_push;
  logic                    dq_vld;
  logic                    dq_pop;
  fin_t                    dq;
  logic                    dq_in_rdy;
  logic                    done_vld_q;
  logic                    head_idle;
  // detached chain jobs
  logic    [JOB_SLOTS-1:0] det_seen_q;
  logic    [JOB_SLOTS-1:0] det_seen_d;
  logic                    det_fin;  // a detached job's in-order part ends
  logic                    ddq_in_rdy;
  logic                    ddq_vld;
  logic                    ddq_pop;
  ddone_t                  ddq;
  logic                    ddq_idle;
  // done report: round robin of the two FIFO heads
  logic    [          1:0] src_req;
  logic    [          1:0] src_gnt;
  logic                    src_gnt_idx;
  logic                    src_gnt_vld;
  logic                    done_take;
  logic                    done_free;

  // ---------------------------------------------------------------------------------------
  // Write IDs: free list with a registered next-free index; records written at the last beat
  // ---------------------------------------------------------------------------------------
  always_comb begin
    idfree_d = idfree_q;
    if (id_take_i) idfree_d[idnxt_q] = 1'b0;
    if (b_vld_q && b_data) idfree_d[b_id_q] = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idfree_q    <= '1;
      idnxt_q     <= '0;
      idnxt_vld_q <= 1'b1;
    end else begin
      idfree_q    <= idfree_d;
      idnxt_vld_q <= (idfree_d != '0);
      idnxt_q     <= '0;
      for (int i = NID - 1; i >= 0; i--) begin
        if (idfree_d[i]) idnxt_q <= IW'(i);
      end
    end
  end

  assign id_valid_o = idnxt_vld_q;
  assign id_o       = idnxt_q;

  // Two writers, of different IDs: the beat engine's bursts and the MAC writer's.
  always_ff @(posedge clk_i) begin
    if (rec_we_i) begin
      id_slot_q[rec_id_i]  <= rec_slot_i;
      id_bytes_q[rec_id_i] <= rec_bytes_i;
      id_ph_q[rec_id_i]    <= rec_phase_i;
    end
    if (mrec_we_i) begin
      id_slot_q[mrec_id_i]  <= mrec_slot_i;
      id_bytes_q[mrec_id_i] <= mrec_bytes_i;
      id_ph_q[mrec_id_i]    <= PH_TAG_WR;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion responses: the queue of each completion write taken, in request order
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(CPL_OUT),
      .RAM  (1'b0)
  ) u_crq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_req_i),
      .in_ready_o (cpl_req_ready_o),
      .in_data_i  (cpl_req_qid_i),
      .out_valid_o(cr_vld),
      .out_ready_i(b_vld_q && b_cpl),
      .out_data_o (cr_qid),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // B: registered; data IDs update the slot table one cycle later
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_vld_q  <= 1'b0;
      b1_vld_q <= 1'b0;
    end else begin
      b_vld_q  <= m_axi_bvalid_i;
      b1_vld_q <= b_vld_q && b_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_bvalid_i) begin
      b_id_q   <= IW'(m_axi_bid_i);
      b_resp_q <= m_axi_bresp_i;
    end
    if (b_vld_q && b_data) begin
      b1_slot_q  <= id_slot_q[b_id_q];
      b1_bytes_q <= id_bytes_q[b_id_q];
      b1_ph_q    <= id_ph_q[b_id_q];
      b1_resp_q  <= b_resp_q;
    end
  end

  // BREADY is constant: every write response is counted. It is high in reset too (no AW is
  // outstanding then).
  assign m_axi_bready_o  = 1'b1;
  assign b_cpl           = (b_id_q == CPL_ID);
  assign b_data          = !b_cpl;
  assign cpl_rsp_valid_o = b_vld_q && b_cpl;
  assign cpl_rsp_qid_o   = cr_qid;
  assign cpl_rsp_err_o   = !b_resp_q[1] ? ST_OK : (b_resp_q[0] ? ST_WR_DECERR : ST_WR_SLVERR);

  // Slot table: cleared at intake; counts at AW, B updates, first write error.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        out_q[s]   <= '0;
        bytes_q[s] <= '0;
        werr_q[s]  <= ST_OK;
        wph_q[s]   <= PH_NONE;
      end
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (job_take_i && (job_slot_i == SLOT_W'(s))) begin
          out_q[s]   <= '0;
          bytes_q[s] <= '0;
          werr_q[s]  <= ST_OK;
          wph_q[s]   <= PH_NONE;
        end else begin
          out_q[s] <= out_q[s] + OUTW'(aw_valid_i && (aw_slot_i == SLOT_W'(s))) +
                      OUTW'(mrec_we_i && (mrec_slot_i == SLOT_W'(s))) -
                      OUTW'(b1_vld_q && (b1_slot_q == SLOT_W'(s)));
          if (b1_vld_q && (b1_slot_q == SLOT_W'(s))) begin
            if (!b1_resp_q[1]) begin
              bytes_q[s] <= bytes_q[s] + 32'(b1_bytes_q);
            end else if (werr_q[s] == ST_OK) begin
              werr_q[s] <= b1_resp_q[0] ? ST_WR_DECERR : ST_WR_SLVERR;
              wph_q[s]  <= b1_ph_q;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Done of the in-order jobs, in dispatch order, after the job's B responses. A detached
  // chain job's finish enters no FIFO: it sets the slot's det_seen flag.
  // ---------------------------------------------------------------------------------------
  assign det_fin = fin_valid_i && fin_i.det;
  assign dq_push = fin_valid_i && !fin_i.det;

  jice_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(JOB_SLOTS),
      .RAM  (1'b0)
  ) u_dq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dq_push),
      .in_ready_o (dq_in_rdy),
      .in_data_i  (fin_i),
      .out_valid_o(dq_vld),
      .out_ready_i(dq_pop),
      .out_data_o (dq),
      .count_o    ()
  );

  assign fin_ready_o = fin_i.det || dq_in_rdy;

  // ---------------------------------------------------------------------------------------
  // Detached chain jobs: det_seen from the job-end entry until the result is taken (or the
  // slot's next job intake); the job waits in the detached-done FIFO for its done
  // report. One entry per slot at most, so the FIFO never fills.
  // ---------------------------------------------------------------------------------------

  always_comb begin : p_det_seen
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      det_seen_d[s] = det_seen_q[s];
      if (det_fin && (fin_i.slot == SLOT_W'(s))) begin
        det_seen_d[s] = 1'b1;
      end else if ((rtake_i && (rtake_slot_i == SLOT_W'(s))) ||
                   (job_take_i && (job_slot_i == SLOT_W'(s)))) begin
        det_seen_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin : p_det_regs
    if (!rst_ni) begin
      det_seen_q <= '0;
    end else begin
      det_seen_q <= det_seen_d;
    end
  end

  assign det_seen_o = MAX_SLOTS'(det_seen_q);

  jice_fifo #(
      .WIDTH($bits(ddone_t)),
      .DEPTH(JOB_SLOTS),
      .RAM  (1'b0)
  ) u_ddq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (dd_valid_i),
      .in_ready_o (ddq_in_rdy),
      .in_data_i  (dd_i),
      .out_valid_o(ddq_vld),
      .out_ready_i(ddq_pop),
      .out_data_o (ddq),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // Done report: a FIFO head requests once its slot has no write outstanding; a registered
  // round-robin grant picks between the two heads, one done per cycle. A B update in
  // flight (b1_vld_q) holds the take, not the request, so the grant is kept.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    head_idle = 1'b0;
    ddq_idle  = 1'b0;
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (dq.slot == SLOT_W'(s)) head_idle = (out_q[s] == '0);
      if (ddq.slot == SLOT_W'(s)) ddq_idle = (out_q[s] == '0);
    end
  end

  assign src_req[SRC_INORD] = dq_vld && head_idle;
  assign src_req[SRC_DET]   = ddq_vld && ddq_idle;

  jice_rr_arb #(
      .N(2)
  ) u_done_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req),
      .take_i     (done_take),
      .gnt_o      (src_gnt),
      .gnt_idx_o  (src_gnt_idx),
      .gnt_valid_o(src_gnt_vld)
  );

  assign done_free = !done_vld_q || done_ready_i;
  assign done_take = src_gnt_vld && |(src_gnt & src_req) && !b1_vld_q && done_free;
  assign dq_pop    = done_take && (src_gnt_idx == 1'(SRC_INORD));
  assign ddq_pop   = done_take && (src_gnt_idx == 1'(SRC_DET));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_vld_q <= 1'b0;
    end else if (done_free) begin
      done_vld_q <= done_take;
    end
  end

  // Status of an in-order job: a read error or abort of the job first, then a destination
  // list error, then the first write error, then the end record's status. Of a detached
  // job: the result's error first, then the first write error, then the result's status.
  always_ff @(posedge clk_i) begin
    if (dq_pop) begin
      done_slot_o <= dq.slot;
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (dq.slot == SLOT_W'(s)) begin
          done_bytes_o <= bytes_q[s];
          if ((dq.end_status != ST_OK) && (dq.end_status != ST_AUTH_FAIL)) begin
            done_status_o <= dq.end_status;
            done_phase_o  <= dq.end_phase;
          end else if (dq.dst_err != ST_OK) begin
            done_status_o <= dq.dst_err;
            done_phase_o  <= (dq.dst_err == ST_ABORTED) ? PH_NONE : PH_SG;
          end else if (werr_q[s] != ST_OK) begin
            done_status_o <= werr_q[s];
            done_phase_o  <= wph_q[s];
          end else begin
            done_status_o <= dq.end_status;
            done_phase_o  <= dq.end_phase;
          end
        end
      end
    end else if (ddq_pop) begin
      done_slot_o <= ddq.slot;
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (ddq.slot == SLOT_W'(s)) begin
          done_bytes_o <= bytes_q[s];
          if ((ddq.status != ST_OK) && (ddq.status != ST_AUTH_FAIL)) begin
            done_status_o <= ddq.status;
            done_phase_o  <= ddq.phase;
          end else if (werr_q[s] != ST_OK) begin
            done_status_o <= werr_q[s];
            done_phase_o  <= wph_q[s];
          end else begin
            done_status_o <= ddq.status;
            done_phase_o  <= ddq.phase;
          end
        end
      end
    end
  end

  assign done_valid_o = done_vld_q;

  // Read only by the assertions; the in-order FIFO holds no detached job.
  logic unused_chk;
  assign unused_chk = ^{cr_vld, dq.det, ddq_in_rdy};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(done_hs_a, done_valid_o, done_ready_i, {done_slot_o, done_status_o, done_phase_o,
                                                          done_bytes_o})
  // B only for IDs in use; completion B only with a completion outstanding.
  `JICE_ASSERT(b_id_busy_a, b_vld_q && b_data |-> !idfree_q[b_id_q])
  `JICE_ASSERT(b_cpl_a, b_vld_q && b_cpl |-> cr_vld)
  `JICE_ASSERT(id_take_a, id_take_i |-> idnxt_vld_q && idfree_q[idnxt_q])
  `JICE_ASSERT_KNOWN(bready_known_a, m_axi_bready_o)

`ifndef SYNTHESIS
  // Jobs taken and not yet reported done, per slot (assertions only).
  logic [MAX_SLOTS-1:0] due_q;  // JOB_SLOTS used

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= '0;
    end else begin
      for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
        if (job_take_i && (job_slot_i == SLOT_W'(s))) begin
          due_q[s] <= 1'b1;
        end else if (done_valid_o && done_ready_i && (done_slot_o == SLOT_W'(s))) begin
          due_q[s] <= 1'b0;
        end
      end
    end
  end
`endif

  `JICE_ASSERT_ONEHOT0(src_gnt_a, src_gnt)
  // det_seen: set only at a detached job's end entry, only for a slot without it; a
  // detached result taken only for a slot with it; the detached-done FIFO never full.
  `JICE_ASSERT(det_set_a, det_fin |-> !det_seen_o[fin_i.slot] && due_q[fin_i.slot])
  `JICE_ASSERT(rtake_seen_a, rtake_i |-> det_seen_o[rtake_slot_i])
  `JICE_ASSERT(ddq_room_a, dd_valid_i |-> ddq_in_rdy)
  `JICE_ASSERT(dd_due_a, dd_valid_i |-> due_q[dd_i.slot])
  // The two ID record writers never write one ID; a MAC burst takes a free ID of a job due.
  `JICE_ASSERT(rec_two_a, rec_we_i && mrec_we_i |-> rec_id_i != mrec_id_i)
  `JICE_ASSERT(mrec_due_a, mrec_we_i |-> due_q[mrec_slot_i] && !idfree_d[mrec_id_i])
  `JICE_ASSERT(dq_room_a, dq_push |-> dq_in_rdy)
  // One done per job: due from the job intake to its done, never taken again meanwhile.
  `JICE_ASSERT(done_due_a, done_valid_o && done_ready_i |-> due_q[done_slot_o])
  `JICE_ASSERT(take_not_due_a, job_take_i |-> !due_q[job_slot_i] && !det_seen_o[job_slot_i])


  for (genvar gs = 0; gs < JOB_SLOTS; gs++) begin : g_slot_a
    `JICE_ASSERT(out_range_a, int'(out_q[gs]) <= NID)
    `JICE_ASSERT(out_under_a, b1_vld_q && (b1_slot_q == SLOT_W'(gs)) |-> out_q[gs] != '0)
  end

endmodule : jice_wdma_resp
