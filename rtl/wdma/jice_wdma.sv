// jice_wdma: AXI4 write DMA of Jerez-ICE.
// Function: scatters each look-aside job's output stream (data blocks, then the tag of an
//           encryption with ST_OK) to its destination segments with WSTRB: the packer makes a
//           dense block stream, the splitter cuts the segments into bursts of up to 16 beats
//           inside 4 KB, the beat engine rotates the bytes to the lanes, the issue side
//           (jice_wdma_issue) puts the data and completion writes on AW and W. Data bursts
//           use IDs 0 .. 2^AXI_ID_W-2 (one per outstanding burst), completion writes the last
//           ID, so their B responses keep request order. The response side (jice_wdma_resp)
//           counts each job's B responses in its slot table (outstanding count, bytes
//           written, first write error) and reports a job done once its B responses are
//           all in: in-order jobs in dispatch order; a detached chain job (end record with
//           det) ends its in-order part at its job-end entry (det_seen_o) and is reported
//           once its result has been taken (jice_wdma_macw: the tag unit's CMAC results on
//           mres_i first, the chain unit's on cres_i) and, for a CMAC generate, its MAC
//           written at DSTPTR, round robin with the in-order jobs.
// Latency:  block to W beat about three cycles; last B of a job to done_valid_o five cycles
//           (B register, ID record, slot count, grant, done register).
// Handshakes: every unit port valid/ready as in the interfaces section; AW and W from
//           registers; BREADY high out of reset; cpl_rsp_valid_o a pulse per completion B.
`include "jice_assert.svh"

module jice_wdma #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40,
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned JOB_SLOTS  = 16,
    parameter bit          CMAC_EN    = 1'b1
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    // AXI4 write channels (master)
    output logic                 [           AXI_ID_W-1:0] m_axi_awid_o,
    output logic                 [         AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic                 [                    7:0] m_axi_awlen_o,
    output logic                 [                    2:0] m_axi_awsize_o,
    output logic                 [                    1:0] m_axi_awburst_o,
    output logic                                           m_axi_awlock_o,
    output logic                 [                    3:0] m_axi_awcache_o,
    output logic                 [                    2:0] m_axi_awprot_o,
    output logic                                           m_axi_awvalid_o,
    input  logic                                           m_axi_awready_i,
    output logic                 [         AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic                 [       AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                                           m_axi_wlast_o,
    output logic                                           m_axi_wvalid_o,
    input  logic                                           m_axi_wready_i,
    input  logic                 [           AXI_ID_W-1:0] m_axi_bid_i,
    input  logic                 [                    1:0] m_axi_bresp_i,
    input  logic                                           m_axi_bvalid_i,
    output logic                                           m_axi_bready_o,
    // jobs, destination segments, output items
    input  logic                                           job_valid_i,
    output logic                                           job_ready_o,
    input  jice_pkg::job_t                                 job_i,
    input  logic                                           dst_valid_i,
    output logic                                           dst_ready_o,
    input  jice_pkg::dst_seg_t                             dst_i,
    input  logic                                           out_valid_i,
    output logic                                           out_ready_o,
    input  jice_pkg::out_item_t                            out_i,
    // job done
    output logic                                           done_valid_o,
    input  logic                                           done_ready_i,
    output logic                 [   jice_pkg::SLOT_W-1:0] done_slot_o,
    output jice_pkg::status_e                              done_status_o,
    output jice_pkg::phase_e                               done_phase_o,
    output logic                 [                   31:0] done_bytes_o,
    // CMAC results of the tag unit (normal end of a CMAC job), MAC order
    input  logic                                           mres_valid_i,
    output logic                                           mres_ready_o,
    input  jice_pkg::chain_res_t                           mres_i,
    // results of detached chain jobs (chain unit), any order; det_seen per slot
    input  logic                                           cres_valid_i,
    output logic                                           cres_ready_o,
    input  jice_pkg::chain_res_t                           cres_i,
    output logic                 [jice_pkg::MAX_SLOTS-1:0] det_seen_o,
    // completion record writes
    input  logic                                           cpl_valid_i,
    output logic                                           cpl_ready_o,
    input  logic                 [    jice_pkg::PTR_W-1:0] cpl_addr_i,
    input  jice_pkg::cpl_t                                 cpl_i,
    input  logic                 [  jice_pkg::QUEUE_W-1:0] cpl_qid_i,
    input  logic                 [                    2:0] cpl_axprot_i,
    input  logic                 [                    3:0] cpl_axcache_i,
    output logic                                           cpl_rsp_valid_o,
    output logic                 [  jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_o,
    output jice_pkg::status_e                              cpl_rsp_err_o
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned IW = 4;
  localparam int unsigned WDEPTH = 4;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_wdma: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_id_chk, (AXI_ID_W >= 2) && (AXI_ID_W <= 4),
                      "jice_wdma: AXI_ID_W must be 2..4")
  `JICE_STATIC_ASSERT(g_slot_chk, (JOB_SLOTS >= 1) && (JOB_SLOTS <= MAX_SLOTS),
                      "jice_wdma: JOB_SLOTS out of range")

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              ok;
    logic [2:0]        prot;
    logic [3:0]        cache;
  } sjob_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BB-1:0]         strb;
    logic                  last;
  } wbeat_t;

  // intake
  logic                    sj_in_rdy;
  logic                    dj_in_rdy;
  logic                    sj_vld;
  logic                    sj_rdy;
  sjob_t                   sj;
  logic                    dj_vld;
  logic                    dj_rdy;
  logic                    dj;
  logic                    job_take;
  // streams
  logic                    blk_in_vld;
  logic                    blk_in_rdy;
  blk_t                    blk_in;
  logic                    blk_vld;
  logic                    blk_rdy;
  blk_t                    blk;
  logic                    bent_in_vld;
  logic                    bent_in_rdy;
  bent_t                   bent_in;
  logic                    bent_vld;
  logic                    bent_rdy;
  bent_t                   bent;
  // beat engine
  logic                    id_take;
  logic                    awf_in_vld;
  logic                    awf_in_rdy;
  aw_t                     awf_in;
  logic   [    SLOT_W-1:0] aw_slot;
  logic                    rec_we;
  logic   [           3:0] rec_id;
  logic   [    SLOT_W-1:0] rec_slot;
  logic   [           8:0] rec_bytes;
  phase_e                  rec_phase;
  logic                    w_pipe;
  logic                    wf_in_vld;
  wbeat_t                  wf_in;
  logic                    wf_in_rdy;
  logic   [           2:0] wf_cnt;
  logic                    wf_vld;
  logic                    wf_pop;
  wbeat_t                  wf;
  logic                    fin_vld;
  logic                    fin_rdy;
  fin_t                    fin;
  // write IDs
  logic   [        IW-1:0] idnxt;
  logic                    idnxt_vld;
  // AW and W FIFO heads, completion writes taken
  logic                    awf_vld;
  logic                    awf_pop;
  aw_t                     awf;
  logic                    cpl_take;
  logic   [   QUEUE_W-1:0] cpl_take_qid;
  logic                    cr_in_rdy;
  // detached intake and MAC writer
  logic                    wg_id_take;
  logic                    mw_id_req;
  logic                    mw_id_take;
  logic                    mw_take;
  logic   [    SLOT_W-1:0] mw_take_slot;
  logic                    dd_vld;
  ddone_t                  dd;
  logic                    mrec_we;
  logic   [           3:0] mrec_id;
  logic   [    SLOT_W-1:0] mrec_slot;
  logic   [           8:0] mrec_bytes;
  logic                    mb_vld;
  logic                    mb_take;
  aw_t                     mb_aw;
  logic   [AXI_DATA_W-1:0] mb_data;
  logic   [        BB-1:0] mb_strb;
  logic   [ MAX_SLOTS-1:0] det_seen;

  // ---------------------------------------------------------------------------------------
  // Job intake: splitter and packer queues; the slot's table is cleared
  // ---------------------------------------------------------------------------------------
  assign job_ready_o = sj_in_rdy && dj_in_rdy;
  assign job_take    = job_valid_i && job_ready_o;

  jice_fifo #(
      .WIDTH($bits(sjob_t)),
      .DEPTH(4),
      .RAM  (1'b0)
  ) u_sjq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_take),
      .in_ready_o (sj_in_rdy),
      .in_data_i  ({job_i.slot, job_i.status == ST_OK, job_i.axprot, job_i.axcache}),
      .out_valid_o(sj_vld),
      .out_ready_i(sj_rdy),
      .out_data_o (sj),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH(1),
      .DEPTH(JOB_SLOTS + 1),
      .RAM  (1'b0)
  ) u_djq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (job_take),
      .in_ready_o (dj_in_rdy),
      .in_data_i  (job_i.dir),
      .out_valid_o(dj_vld),
      .out_ready_i(dj_rdy),
      .out_data_o (dj),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // Packer, splitter, beat engine
  // ---------------------------------------------------------------------------------------
  jice_wdma_pack u_pack (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dir_valid_i(dj_vld),
      .dir_ready_o(dj_rdy),
      .dir_i      (dir_e'(dj)),
      .out_valid_i(out_valid_i),
      .out_ready_o(out_ready_o),
      .out_i      (out_i),
      .blk_valid_o(blk_in_vld),
      .blk_ready_i(blk_in_rdy),
      .blk_o      (blk_in)
  );

  jice_fifo #(
      .WIDTH($bits(blk_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_blkq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (blk_in_vld),
      .in_ready_o (blk_in_rdy),
      .in_data_i  (blk_in),
      .out_valid_o(blk_vld),
      .out_ready_i(blk_rdy),
      .out_data_o (blk),
      .count_o    ()
  );

  jice_wdma_split #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W)
  ) u_split (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_valid_i (sj_vld),
      .job_ready_o (sj_rdy),
      .job_slot_i  (sj.slot),
      .job_ok_i    (sj.ok),
      .job_prot_i  (sj.prot),
      .job_cache_i (sj.cache),
      .dst_valid_i (dst_valid_i),
      .dst_ready_o (dst_ready_o),
      .dst_i       (dst_i),
      .bent_valid_o(bent_in_vld),
      .bent_ready_i(bent_in_rdy),
      .bent_o      (bent_in)
  );

  jice_fifo #(
      .WIDTH($bits(bent_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_bentq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (bent_in_vld),
      .in_ready_o (bent_in_rdy),
      .in_data_i  (bent_in),
      .out_valid_o(bent_vld),
      .out_ready_i(bent_rdy),
      .out_data_o (bent),
      .count_o    ()
  );

  jice_wdma_wgen #(
      .AXI_DATA_W(AXI_DATA_W)
  ) u_wgen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bent_valid_i(bent_vld),
      .bent_ready_o(bent_rdy),
      .bent_i      (bent),
      .blk_valid_i (blk_vld),
      .blk_ready_o (blk_rdy),
      .blk_i       (blk),
      .id_valid_i  (idnxt_vld && !mw_id_req),
      .id_i        (idnxt),
      .id_take_o   (wg_id_take),
      .aw_valid_o  (awf_in_vld),
      .aw_ready_i  (awf_in_rdy),
      .aw_o        (awf_in),
      .aw_slot_o   (aw_slot),
      .rec_we_o    (rec_we),
      .rec_id_o    (rec_id),
      .rec_slot_o  (rec_slot),
      .rec_bytes_o (rec_bytes),
      .rec_phase_o (rec_phase),
      .w_space_i   ((4'(wf_cnt) + 4'(w_pipe)) < 4'(WDEPTH)),
      .w_pipe_o    (w_pipe),
      .w_valid_o   (wf_in_vld),
      .w_data_o    (wf_in.data),
      .w_strb_o    (wf_in.strb),
      .w_last_o    (wf_in.last),
      .fin_valid_o (fin_vld),
      .fin_ready_i (fin_rdy),
      .fin_o       (fin)
  );

  jice_fifo #(
      .WIDTH($bits(aw_t)),
      .DEPTH(4),
      .RAM  (1'b0)
  ) u_awq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (awf_in_vld),
      .in_ready_o (awf_in_rdy),
      .in_data_i  (awf_in),
      .out_valid_o(awf_vld),
      .out_ready_i(awf_pop),
      .out_data_o (awf),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WDEPTH),
      .RAM  (1'b0)
  ) u_wq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (wf_in_vld),
      .in_ready_o (wf_in_rdy),
      .in_data_i  (wf_in),
      .out_valid_o(wf_vld),
      .out_ready_i(wf_pop),
      .out_data_o (wf),
      .count_o    (wf_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Response side: write IDs, B, slot table, done reports, detached results, completion B
  // ---------------------------------------------------------------------------------------
  jice_wdma_resp #(
      .AXI_ID_W (AXI_ID_W),
      .JOB_SLOTS(JOB_SLOTS)
  ) u_resp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .job_take_i     (job_take),
      .job_slot_i     (job_i.slot),
      .id_valid_o     (idnxt_vld),
      .id_o           (idnxt),
      .id_take_i      (id_take),
      .rec_we_i       (rec_we),
      .rec_id_i       (rec_id),
      .rec_slot_i     (rec_slot),
      .rec_bytes_i    (rec_bytes),
      .rec_phase_i    (rec_phase),
      .mrec_we_i      (mrec_we),
      .mrec_id_i      (mrec_id),
      .mrec_slot_i    (mrec_slot),
      .mrec_bytes_i   (mrec_bytes),
      .aw_valid_i     (awf_in_vld),
      .aw_slot_i      (aw_slot),
      .cpl_req_i      (cpl_take),
      .cpl_req_ready_o(cr_in_rdy),
      .cpl_req_qid_i  (cpl_take_qid),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .fin_valid_i    (fin_vld),
      .fin_ready_o    (fin_rdy),
      .fin_i          (fin),
      .rtake_i        (mw_take),
      .rtake_slot_i   (mw_take_slot),
      .dd_valid_i     (dd_vld),
      .dd_i           (dd),
      .det_seen_o     (det_seen),
      .done_valid_o   (done_valid_o),
      .done_ready_i   (done_ready_i),
      .done_slot_o    (done_slot_o),
      .done_status_o  (done_status_o),
      .done_phase_o   (done_phase_o),
      .done_bytes_o   (done_bytes_o),
      .cpl_rsp_valid_o(cpl_rsp_valid_o),
      .cpl_rsp_qid_o  (cpl_rsp_qid_o),
      .cpl_rsp_err_o  (cpl_rsp_err_o)
  );

  // ---------------------------------------------------------------------------------------
  // Detached intake and MAC writer: a free write ID goes to the MAC writer first while it
  // asks for one (a state flop), else to the beat engine
  // ---------------------------------------------------------------------------------------
  assign id_take    = wg_id_take || mw_id_take;
  assign det_seen_o = det_seen;

  jice_wdma_macw #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .JOB_SLOTS (JOB_SLOTS),
      .CMAC_EN   (CMAC_EN)
  ) u_macw (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_take_i  (job_take),
      .job_slot_i  (job_i.slot),
      .job_dptr_i  (job_i.dst_ptr),
      .job_prot_i  (job_i.axprot),
      .job_cache_i (job_i.axcache),
      .det_seen_i  (det_seen[JOB_SLOTS-1:0]),
      .mres_valid_i(mres_valid_i),
      .mres_ready_o(mres_ready_o),
      .mres_i      (mres_i),
      .cres_valid_i(cres_valid_i),
      .cres_ready_o(cres_ready_o),
      .cres_i      (cres_i),
      .take_o      (mw_take),
      .take_slot_o (mw_take_slot),
      .dd_valid_o  (dd_vld),
      .dd_o        (dd),
      .id_req_o    (mw_id_req),
      .id_valid_i  (idnxt_vld),
      .id_i        (idnxt),
      .id_take_o   (mw_id_take),
      .rec_we_o    (mrec_we),
      .rec_id_o    (mrec_id),
      .rec_slot_o  (mrec_slot),
      .rec_bytes_o (mrec_bytes),
      .bst_valid_o (mb_vld),
      .bst_take_i  (mb_take),
      .bst_aw_o    (mb_aw),
      .bst_data_o  (mb_data),
      .bst_strb_o  (mb_strb)
  );

  // ---------------------------------------------------------------------------------------
  // Issue side: AW arbitration, W order, completion writes, AW and W registers
  // ---------------------------------------------------------------------------------------
  jice_wdma_issue #(
      .AXI_DATA_W(AXI_DATA_W),
      .AXI_ADDR_W(AXI_ADDR_W),
      .AXI_ID_W  (AXI_ID_W)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .aw_valid_i     (awf_vld),
      .aw_pop_o       (awf_pop),
      .aw_i           (awf),
      .w_valid_i      (wf_vld),
      .w_pop_o        (wf_pop),
      .w_data_i       (wf.data),
      .w_strb_i       (wf.strb),
      .w_last_i       (wf.last),
      .mac_valid_i    (mb_vld),
      .mac_take_o     (mb_take),
      .mac_aw_i       (mb_aw),
      .mac_data_i     (mb_data),
      .mac_strb_i     (mb_strb),
      .cpl_valid_i    (cpl_valid_i),
      .cpl_ready_o    (cpl_ready_o),
      .cpl_addr_i     (cpl_addr_i),
      .cpl_i          (cpl_i),
      .cpl_qid_i      (cpl_qid_i),
      .cpl_axprot_i   (cpl_axprot_i),
      .cpl_axcache_i  (cpl_axcache_i),
      .cpl_take_o     (cpl_take),
      .cpl_take_qid_o (cpl_take_qid),
      .cpl_rsp_ready_i(cr_in_rdy),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o (m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i)
  );

  logic unused_chk;
  assign unused_chk = ^{wf_in_rdy, job_i};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, job_i)
  `JICE_ASSERT_HS(dst_hs_a, dst_valid_i, dst_ready_o, dst_i)
  `JICE_ASSERT_HS(out_hs_a, out_valid_i, out_ready_o, out_i)
  `JICE_ASSERT(w_push_a, wf_in_vld |-> wf_in_rdy)
  `JICE_ASSERT(job_slot_a, job_valid_i |-> int'(job_i.slot) < JOB_SLOTS)
  `JICE_ASSERT(cres_slot_a, cres_valid_i |-> int'(cres_i.slot) < JOB_SLOTS)
  // One taker of a write ID per cycle.
  `JICE_ASSERT(id_one_taker_a, !(wg_id_take && mw_id_take))

endmodule : jice_wdma
