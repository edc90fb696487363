// jice_wdma: AXI4 write DMA of Jerez-ICE.
// Function: scatters each look-aside job's output stream (data blocks, then the tag of an
//           encryption with ST_OK) to its destination segments with WSTRB: the packer makes a
//           dense block stream, the splitter cuts the segments into bursts of up to 16 beats
//           inside 4 KB, the beat engine rotates the bytes to the lanes. Data bursts use IDs
//           0 .. 2^AXI_ID_W-2 (one per outstanding burst), completion writes the last ID, so
//           their B responses keep request order. B responses update the job's slot table
//           (outstanding count, bytes written, first write error); a job is reported done in
//           dispatch order once its B responses are all in.
// Latency:  block to W beat about three cycles; last B of a job to done_valid_o four cycles
//           (B register, ID record, slot count, done register).
// Handshakes: every unit port valid/ready as in the interfaces section; AW and W from
//           registers; BREADY high out of reset; cpl_rsp_valid_o a pulse per completion B.
`include "jice_assert.svh"

module jice_wdma #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40,
    parameter int unsigned AXI_ID_W   = 4,
    parameter int unsigned JOB_SLOTS  = 16
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // AXI4 write channels (master)
    output logic                [         AXI_ID_W-1:0] m_axi_awid_o,
    output logic                [       AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic                [                  7:0] m_axi_awlen_o,
    output logic                [                  2:0] m_axi_awsize_o,
    output logic                [                  1:0] m_axi_awburst_o,
    output logic                                        m_axi_awlock_o,
    output logic                [                  3:0] m_axi_awcache_o,
    output logic                [                  2:0] m_axi_awprot_o,
    output logic                                        m_axi_awvalid_o,
    input  logic                                        m_axi_awready_i,
    output logic                [       AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic                [     AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                                        m_axi_wlast_o,
    output logic                                        m_axi_wvalid_o,
    input  logic                                        m_axi_wready_i,
    input  logic                [         AXI_ID_W-1:0] m_axi_bid_i,
    input  logic                [                  1:0] m_axi_bresp_i,
    input  logic                                        m_axi_bvalid_i,
    output logic                                        m_axi_bready_o,
    // jobs, destination segments, output items
    input  logic                                        job_valid_i,
    output logic                                        job_ready_o,
    input  jice_pkg::job_t                              job_i,
    input  logic                                        dst_valid_i,
    output logic                                        dst_ready_o,
    input  jice_pkg::dst_seg_t                          dst_i,
    input  logic                                        out_valid_i,
    output logic                                        out_ready_o,
    input  jice_pkg::out_item_t                         out_i,
    // job done
    output logic                                        done_valid_o,
    input  logic                                        done_ready_i,
    output logic                [ jice_pkg::SLOT_W-1:0] done_slot_o,
    output jice_pkg::status_e                           done_status_o,
    output jice_pkg::phase_e                            done_phase_o,
    output logic                [                 31:0] done_bytes_o,
    // completion record writes
    input  logic                                        cpl_valid_i,
    output logic                                        cpl_ready_o,
    input  logic                [  jice_pkg::PTR_W-1:0] cpl_addr_i,
    input  jice_pkg::cpl_t                              cpl_i,
    input  logic                [jice_pkg::QUEUE_W-1:0] cpl_qid_i,
    input  logic                [                  2:0] cpl_axprot_i,
    input  logic                [                  3:0] cpl_axcache_i,
    output logic                                        cpl_rsp_valid_o,
    output logic                [jice_pkg::QUEUE_W-1:0] cpl_rsp_qid_o,
    output jice_pkg::status_e                           cpl_rsp_err_o
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned NID = (1 << AXI_ID_W) - 1;  // data burst IDs
  localparam int unsigned IW = 4;
  localparam logic [IW-1:0] CPL_ID = IW'(NID);
  localparam int unsigned CPL_BEATS = BLK_W / AXI_DATA_W;
  localparam int unsigned WDEPTH = 4;
  localparam int unsigned ODEPTH = 8;
  localparam int unsigned CPL_OUT = 4;  // completion writes outstanding
  localparam int unsigned OUTW = 5;  // outstanding bursts per slot, 0..15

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
    logic [PTR_W-1:0]   addr;
    cpl_t               rec;
    logic [QUEUE_W-1:0] qid;
    logic [2:0]         prot;
    logic [3:0]         cache;
  } creq_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [BB-1:0]         strb;
    logic                  last;
  } wbeat_t;

  // intake
  logic                  sj_in_rdy;
  logic                  dj_in_rdy;
  logic                  sj_vld;
  logic                  sj_rdy;
  sjob_t                 sj;
  logic                  dj_vld;
  logic                  dj_rdy;
  logic                  dj;
  logic                  job_take;
  // streams
  logic                  blk_in_vld;
  logic                  blk_in_rdy;
  blk_t                  blk_in;
  logic                  blk_vld;
  logic                  blk_rdy;
  blk_t                  blk;
  logic                  bent_in_vld;
  logic                  bent_in_rdy;
  bent_t                 bent_in;
  logic                  bent_vld;
  logic                  bent_rdy;
  bent_t                 bent;
  // beat engine
  logic                  id_take;
  logic                  awf_in_vld;
  logic                  awf_in_rdy;
  aw_t                   awf_in;
  logic    [ SLOT_W-1:0] aw_slot;
  logic                  rec_we;
  logic    [        3:0] rec_id;
  logic    [ SLOT_W-1:0] rec_slot;
  logic    [        8:0] rec_bytes;
  phase_e                rec_phase;
  logic                  w_pipe;
  logic                  wf_in_vld;
  wbeat_t                wf_in;
  logic                  wf_in_rdy;
  logic    [        2:0] wf_cnt;
  logic                  wf_vld;
  logic                  wf_pop;
  wbeat_t                wf;
  logic                  fin_vld;
  logic                  fin_rdy;
  fin_t                  fin;
  // write IDs
  logic    [    NID-1:0] idfree_q;
  logic    [    NID-1:0] idfree_d;
  logic    [     IW-1:0] idnxt_q;
  logic                  idnxt_vld_q;
  logic    [ SLOT_W-1:0] id_slot_q     [      NID];
  logic    [        8:0] id_bytes_q    [      NID];
  phase_e                id_ph_q       [      NID];
  // per-slot table
  logic    [   OUTW-1:0] out_q         [JOB_SLOTS];
  logic    [       31:0] bytes_q       [JOB_SLOTS];
  status_e               werr_q        [JOB_SLOTS];
  phase_e                wph_q         [JOB_SLOTS];
  // AW and W
  logic                  awf_vld;
  logic                  awf_pop;
  aw_t                   awf;
  logic                  cq_vld;
  logic                  cq_pop;
  creq_t                 cq;
  logic                  cw_in_rdy;
  logic                  cw_vld;
  logic                  cw_pop;
  creq_t                 cw;
  logic                  cr_in_rdy;
  logic                  cr_vld;
  logic    [QUEUE_W-1:0] cr_qid;
  logic                  ord_in_rdy;
  logic                  ord_vld;
  logic                  ord_pop;
  logic                  ord_cpl;
  logic    [        1:0] aw_req;
  logic    [        1:0] aw_gnt;
  logic                  aw_gnt_idx;
  logic                  aw_gnt_vld;
  logic                  aw_take;
  logic                  aw_free;
  logic                  aw_skid_ready;
  logic                  w_skid_ready;
  aw_t                   aw_d;
  aw_t                   aw_out;
  logic                  w_free;
  wbeat_t                w_out;
  logic                  cbeat_q;
  wbeat_t                w_d;
  logic                  w_load;
  // B
  logic                  b_vld_q;
  logic    [     IW-1:0] b_id_q;
  logic    [        1:0] b_resp_q;
  logic                  b1_vld_q;
  logic    [ SLOT_W-1:0] b1_slot_q;
  logic    [        8:0] b1_bytes_q;
  phase_e                b1_ph_q;
  logic    [        1:0] b1_resp_q;
  logic                  b_cpl;
  logic                  b_data;
  // done
  logic                  dq_vld;
  logic                  dq_pop;
  fin_t                  dq;
  logic                  dq_in_rdy;
  logic                  done_vld_q;
  logic                  head_idle;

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
      .id_valid_i  (idnxt_vld_q),
      .id_i        (idnxt_q),
      .id_take_o   (id_take),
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
  // Write IDs: free list with a registered next-free index; records written at the last beat
  // ---------------------------------------------------------------------------------------
  always_comb begin
    idfree_d = idfree_q;
    if (id_take) idfree_d[idnxt_q] = 1'b0;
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

  always_ff @(posedge clk_i) begin
    if (rec_we) begin
      id_slot_q[rec_id]  <= rec_slot;
      id_bytes_q[rec_id] <= rec_bytes;
      id_ph_q[rec_id]    <= rec_phase;
    end
  end

  // ---------------------------------------------------------------------------------------
  // AW: registered round robin between data bursts and completion writes
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH($bits(creq_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_cq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cpl_valid_i),
      .in_ready_o (cpl_ready_o),
      .in_data_i  ({cpl_addr_i, cpl_i, cpl_qid_i, cpl_axprot_i, cpl_axcache_i}),
      .out_valid_o(cq_vld),
      .out_ready_i(cq_pop),
      .out_data_o (cq),
      .count_o    ()
  );

  // The AW and W registers are skid buffers: aw_free and w_free are their registered input
  // readies, so AWREADY and WREADY end there and never reach the AW arbiter, the FIFO pops
  // or the W order in the same cycle.
  assign aw_free   = aw_skid_ready;
  assign aw_req[0] = awf_vld && aw_free && ord_in_rdy;
  assign aw_req[1] = cq_vld && aw_free && ord_in_rdy && cw_in_rdy && cr_in_rdy;

  jice_rr_arb #(
      .N(2)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_req),
      .take_i     (aw_take),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_vld)
  );

  assign aw_take = aw_gnt_vld && aw_req[aw_gnt_idx];
  assign awf_pop = aw_take && !aw_gnt_idx;
  assign cq_pop  = aw_take && aw_gnt_idx;

  always_comb begin
    aw_d = awf;
    if (cq_pop) begin
      aw_d       = '0;
      aw_d.id    = CPL_ID;
      aw_d.addr  = ADDR_W'({cq.addr[AXI_ADDR_W-1:4], 4'b0});
      aw_d.len   = 4'(CPL_BEATS - 1);
      aw_d.prot  = cq.prot;
      aw_d.cache = cq.cache;
    end
  end

  jice_skid #(
      .WIDTH($bits(aw_t))
  ) u_aw_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_take),
      .in_ready_o (aw_skid_ready),
      .in_data_i  (aw_d),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_out)
  );

  assign m_axi_awid_o    = AXI_ID_W'(aw_out.id);
  assign m_axi_awaddr_o  = aw_out.addr[AXI_ADDR_W-1:0];
  assign m_axi_awlen_o   = 8'(aw_out.len);
  assign m_axi_awsize_o  = 3'($clog2(BB));
  assign m_axi_awburst_o = 2'b01;
  assign m_axi_awlock_o  = 1'b0;
  assign m_axi_awcache_o = aw_out.cache;
  assign m_axi_awprot_o  = aw_out.prot;

  // W order: one entry per registered AW; completion data and responses in request order.
  jice_fifo #(
      .WIDTH(1),
      .DEPTH(ODEPTH),
      .RAM  (1'b0)
  ) u_ordq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (aw_take),
      .in_ready_o (ord_in_rdy),
      .in_data_i  (aw_gnt_idx),
      .out_valid_o(ord_vld),
      .out_ready_i(ord_pop),
      .out_data_o (ord_cpl),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH($bits(creq_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_cwq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cq_pop),
      .in_ready_o (cw_in_rdy),
      .in_data_i  (cq),
      .out_valid_o(cw_vld),
      .out_ready_i(cw_pop),
      .out_data_o (cw),
      .count_o    ()
  );

  jice_fifo #(
      .WIDTH(QUEUE_W),
      .DEPTH(CPL_OUT),
      .RAM  (1'b0)
  ) u_crq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cq_pop),
      .in_ready_o (cr_in_rdy),
      .in_data_i  (cq.qid),
      .out_valid_o(cr_vld),
      .out_ready_i(b_vld_q && b_cpl),
      .out_data_o (cr_qid),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // W: bursts in AW order from the data W FIFO or the completion record
  // ---------------------------------------------------------------------------------------
  assign w_free = w_skid_ready;

  always_comb begin
    w_d    = '0;
    w_load = 1'b0;
    wf_pop = 1'b0;
    cw_pop = 1'b0;
    if (ord_vld && w_free) begin
      if (!ord_cpl) begin
        w_d    = wf;
        w_load = wf_vld;
        wf_pop = wf_vld;
      end else if (cw_vld) begin
        w_load   = 1'b1;
        w_d.strb = '1;
        w_d.last = (32'(cbeat_q) == CPL_BEATS - 1);
        w_d.data = cbeat_q ? cw.rec[BLK_W-1-:AXI_DATA_W] : cw.rec[AXI_DATA_W-1:0];
        cw_pop   = w_d.last;
      end
    end
  end

  assign ord_pop = w_load && w_d.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbeat_q <= 1'b0;
    end else begin
      if (w_load && ord_cpl) cbeat_q <= !w_d.last;
    end
  end

  jice_skid #(
      .WIDTH($bits(wbeat_t))
  ) u_w_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (w_load),
      .in_ready_o (w_skid_ready),
      .in_data_i  (w_d),
      .out_valid_o(m_axi_wvalid_o),
      .out_ready_i(m_axi_wready_i),
      .out_data_o (w_out)
  );

  assign m_axi_wdata_o = w_out.data;
  assign m_axi_wstrb_o = w_out.strb;
  assign m_axi_wlast_o = w_out.last;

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
        if (job_take && (job_i.slot == SLOT_W'(s))) begin
          out_q[s]   <= '0;
          bytes_q[s] <= '0;
          werr_q[s]  <= ST_OK;
          wph_q[s]   <= PH_NONE;
        end else begin
          out_q[s] <= out_q[s] + OUTW'(awf_in_vld && (aw_slot == SLOT_W'(s))) -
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
  // Done in dispatch order, after the job's B responses
  // ---------------------------------------------------------------------------------------
  jice_fifo #(
      .WIDTH($bits(fin_t)),
      .DEPTH(JOB_SLOTS),
      .RAM  (1'b0)
  ) u_dq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (fin_vld),
      .in_ready_o (dq_in_rdy),
      .in_data_i  (fin),
      .out_valid_o(dq_vld),
      .out_ready_i(dq_pop),
      .out_data_o (dq),
      .count_o    ()
  );

  assign fin_rdy = dq_in_rdy;

  always_comb begin
    head_idle = 1'b0;
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      if (dq.slot == SLOT_W'(s)) head_idle = (out_q[s] == '0);
    end
  end

  assign dq_pop = dq_vld && head_idle && !b1_vld_q && (!done_vld_q || done_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_vld_q <= 1'b0;
    end else if (!done_vld_q || done_ready_i) begin
      done_vld_q <= dq_pop;
    end
  end

  // Status: a read error or abort of the job first, then a destination list error, then the
  // first write error, then the end record's status.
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
    end
  end

  assign done_valid_o = done_vld_q;

  logic unused_chk;
  assign unused_chk = ^{aw_gnt, wf_in_rdy, cr_vld, cw.addr, cw.qid, cw.prot, cw.cache,
                        cq.addr[3:0], job_i};

  // A burst from this page offset with this length stays inside its 4 KB page.
  function automatic logic in_page(logic [11:0] ofs, logic [7:0] len);
    return (13'(ofs) + 13'((32'(len) + 1) * BB)) <= 13'd4096;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  `JICE_ASSERT_HS(job_hs_a, job_valid_i, job_ready_o, job_i)
  `JICE_ASSERT_HS(dst_hs_a, dst_valid_i, dst_ready_o, dst_i)
  `JICE_ASSERT_HS(out_hs_a, out_valid_i, out_ready_o, out_i)
  `JICE_ASSERT_HS(done_hs_a, done_valid_o, done_ready_i, {done_slot_o, done_status_o, done_phase_o,
                                                          done_bytes_o})
  `JICE_ASSERT_HS(cpl_hs_a, cpl_valid_i, cpl_ready_o, {cpl_addr_i, cpl_i, cpl_qid_i, cpl_axprot_i,
                                                       cpl_axcache_i})
  `JICE_ASSERT_HS(aw_hs_a, m_axi_awvalid_o, m_axi_awready_i, {
                  m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awcache_o, m_axi_awprot_o})
  `JICE_ASSERT_HS(w_hs_a, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wstrb_o,
                                                           m_axi_wlast_o})
  // AXI rules: at most 16 beats, beat aligned, never across 4 KB.
  `JICE_ASSERT(aw_len_a, m_axi_awvalid_o |-> m_axi_awlen_o <= 8'd15)
  `JICE_ASSERT(aw_align_a, m_axi_awvalid_o |-> m_axi_awaddr_o[$clog2(BB)-1:0] == '0)
  `JICE_ASSERT(aw_4k_a, m_axi_awvalid_o |-> in_page(m_axi_awaddr_o[11:0], m_axi_awlen_o))
  // B only for IDs in use; completion B only with a completion outstanding.
  `JICE_ASSERT(b_id_busy_a, b_vld_q && b_data |-> !idfree_q[b_id_q])
  `JICE_ASSERT(b_cpl_a, b_vld_q && b_cpl |-> cr_vld)
  `JICE_ASSERT(id_take_a, id_take |-> idnxt_vld_q && idfree_q[idnxt_q])
  `JICE_ASSERT(w_push_a, wf_in_vld |-> wf_in_rdy)
  `JICE_ASSERT(w_order_a, w_load |-> ord_vld)
  `JICE_ASSERT(job_slot_a, job_valid_i |-> int'(job_i.slot) < JOB_SLOTS)
  `JICE_ASSERT_KNOWN(bready_known_a, m_axi_bready_o)

  for (genvar gs = 0; gs < JOB_SLOTS; gs++) begin : g_slot_a
    `JICE_ASSERT(out_range_a, int'(out_q[gs]) <= NID)
    `JICE_ASSERT(out_under_a, b1_vld_q && (b1_slot_q == SLOT_W'(gs)) |-> out_q[gs] != '0)
  end

endmodule : jice_wdma
