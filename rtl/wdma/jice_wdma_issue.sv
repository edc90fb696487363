// jice_wdma_issue: AW and W issue side of the write DMA.
// Function: a registered round robin (jice_rr_arb) between the data AW FIFO's head, the
//           completion write FIFO and the MAC writer's burst offer, at burst granularity,
//           into the AW register; the W-order FIFO (one entry per registered AW) steers the
//           W multiplexer between the data W FIFO's head, the completion record's beats (one
//           at 128 bits, two at 64 bits) and the MAC bursts' beats (one each, kept in a
//           two-entry FIFO from the AW take), into the W register; a taken completion
//           write's queue goes to the response side.
//           The AW and W registers are jice_skid buffers.
// Latency:  a FIFO head to AWVALID or WVALID one cycle (the registers); a completion write
//           waits for its AW to be registered before its W beats.
// Handshakes: cpl_valid_i/cpl_ready_o and the AXI AW and W channels valid/ready (AW and W
//           from registers; AWREADY and WREADY end at the skid buffers); the data AW and W
//           FIFO heads are popped with aw_pop_o and w_pop_o, the MAC burst offer taken with
//           mac_take_o; cpl_take_o a pulse, only with cpl_rsp_ready_i.
`include "jice_assert.svh"

module jice_wdma_issue #(
    parameter int unsigned AXI_DATA_W = 128,
    parameter int unsigned AXI_ADDR_W = 40,
    parameter int unsigned AXI_ID_W   = 4
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // data AW FIFO head (entries of the beat engine)
    input  logic                                       aw_valid_i,
    output logic                                       aw_pop_o,
    input  jice_wdma_pkg::aw_t                         aw_i,
    // data W FIFO head
    input  logic                                       w_valid_i,
    output logic                                       w_pop_o,
    input  logic               [       AXI_DATA_W-1:0] w_data_i,
    input  logic               [     AXI_DATA_W/8-1:0] w_strb_i,
    input  logic                                       w_last_i,
    // MAC writer's burst offer: one single-beat burst with its beat
    input  logic                                       mac_valid_i,
    output logic                                       mac_take_o,
    input  jice_wdma_pkg::aw_t                         mac_aw_i,
    input  logic               [       AXI_DATA_W-1:0] mac_data_i,
    input  logic               [     AXI_DATA_W/8-1:0] mac_strb_i,
    // completion record writes
    input  logic                                       cpl_valid_i,
    output logic                                       cpl_ready_o,
    input  logic               [  jice_pkg::PTR_W-1:0] cpl_addr_i,
    input  jice_pkg::cpl_t                             cpl_i,
    input  logic               [jice_pkg::QUEUE_W-1:0] cpl_qid_i,
    input  logic               [                  2:0] cpl_axprot_i,
    input  logic               [                  3:0] cpl_axcache_i,
    // completion write taken: its queue to the response side (room in cpl_rsp_ready_i)
    output logic                                       cpl_take_o,
    output logic               [jice_pkg::QUEUE_W-1:0] cpl_take_qid_o,
    input  logic                                       cpl_rsp_ready_i,
    // AXI4 write address and data channels (master)
    output logic               [         AXI_ID_W-1:0] m_axi_awid_o,
    output logic               [       AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic               [                  7:0] m_axi_awlen_o,
    output logic               [                  2:0] m_axi_awsize_o,
    output logic               [                  1:0] m_axi_awburst_o,
    output logic                                       m_axi_awlock_o,
    output logic               [                  3:0] m_axi_awcache_o,
    output logic               [                  2:0] m_axi_awprot_o,
    output logic                                       m_axi_awvalid_o,
    input  logic                                       m_axi_awready_i,
    output logic               [       AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic               [     AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                                       m_axi_wlast_o,
    output logic                                       m_axi_wvalid_o,
    input  logic                                       m_axi_wready_i
);

  import jice_pkg::*;
  import jice_wdma_pkg::*;

  localparam int unsigned BB = AXI_DATA_W / 8;
  localparam int unsigned NID = (1 << AXI_ID_W) - 1;  // data burst IDs
  localparam int unsigned IW = 4;
  localparam logic [IW-1:0] CPL_ID = IW'(NID);
  localparam int unsigned CPL_BEATS = BLK_W / AXI_DATA_W;
  localparam int unsigned ODEPTH = 8;
  localparam int unsigned NSRC = 3;  // AW sources
  localparam logic [1:0] SRC_DATA = 2'd0;
  localparam logic [1:0] SRC_CPL = 2'd1;
  localparam logic [1:0] SRC_MAC = 2'd2;

  `JICE_STATIC_ASSERT(g_width_chk, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "jice_wdma_issue: AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_id_chk, (AXI_ID_W >= 2) && (AXI_ID_W <= 4),
                      "jice_wdma_issue: AXI_ID_W must be 2..4")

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

  // data FIFO heads
  logic              awf_vld;
  logic              awf_pop;
  aw_t               awf;
  logic              wf_vld;
  logic              wf_pop;
  wbeat_t            wf;
  // AW and W
  logic              cq_vld;
  logic              cq_pop;
  creq_t             cq;
  logic              cw_in_rdy;
  logic              cw_vld;
  logic              cw_pop;
  creq_t             cw;
  logic              cr_in_rdy;
  logic              ord_in_rdy;
  logic              ord_vld;
  logic              ord_pop;
  logic   [     1:0] ord_src;
  logic              mw_in_rdy;
  logic              mw_vld;
  logic              mw_pop;
  wbeat_t            mw;
  wbeat_t            mw_in;
  logic   [NSRC-1:0] aw_req;
  logic   [NSRC-1:0] aw_gnt;
  logic   [     1:0] aw_gnt_idx;
  logic              aw_gnt_vld;
  logic              aw_take;
  logic              aw_free;
  logic              aw_skid_ready;
  logic              w_skid_ready;
  aw_t               aw_d;
  aw_t               aw_out;
  logic              w_free;
  wbeat_t            w_out;
  logic              cbeat_q;
  wbeat_t            w_d;
  logic              w_load;

  // ---------------------------------------------------------------------------------------
  // AW: registered round robin between data bursts, completion writes and MAC writes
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
  assign aw_req[2] = mac_valid_i && aw_free && ord_in_rdy && mw_in_rdy;

  jice_rr_arb #(
      .N(NSRC)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_req),
      .take_i     (aw_take),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_vld)
  );

  assign aw_take    = aw_gnt_vld && aw_req[aw_gnt_idx];
  assign awf_pop    = aw_take && (aw_gnt_idx == SRC_DATA);
  assign cq_pop     = aw_take && (aw_gnt_idx == SRC_CPL);
  assign mac_take_o = aw_take && (aw_gnt_idx == SRC_MAC);

  always_comb begin
    aw_d = awf;
    if (mac_take_o) begin
      aw_d = mac_aw_i;
    end else if (cq_pop) begin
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
      .WIDTH(2),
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
      .out_data_o (ord_src),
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

  // The beat of each MAC burst, from its AW take until the W order reaches it.
  assign mw_in.data = mac_data_i;
  assign mw_in.strb = mac_strb_i;
  assign mw_in.last = 1'b1;

  jice_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_mwq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (mac_take_o),
      .in_ready_o (mw_in_rdy),
      .in_data_i  (mw_in),
      .out_valid_o(mw_vld),
      .out_ready_i(mw_pop),
      .out_data_o (mw),
      .count_o    ()
  );

  // ---------------------------------------------------------------------------------------
  // W: bursts in AW order from the data W FIFO, the completion record or a MAC beat
  // ---------------------------------------------------------------------------------------
  assign w_free = w_skid_ready;

  always_comb begin
    w_d    = '0;
    w_load = 1'b0;
    wf_pop = 1'b0;
    cw_pop = 1'b0;
    mw_pop = 1'b0;
    if (ord_vld && w_free) begin
      if (ord_src == SRC_DATA) begin
        w_d    = wf;
        w_load = wf_vld;
        wf_pop = wf_vld;
      end else if (ord_src == SRC_MAC) begin
        w_d    = mw;
        w_load = mw_vld;
        mw_pop = mw_vld;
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
      if (w_load && (ord_src == SRC_CPL)) cbeat_q <= !w_d.last;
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

  assign m_axi_wdata_o  = w_out.data;
  assign m_axi_wstrb_o  = w_out.strb;
  assign m_axi_wlast_o  = w_out.last;


  assign awf_vld        = aw_valid_i;
  assign awf            = aw_i;
  assign aw_pop_o       = awf_pop;
  assign wf_vld         = w_valid_i;
  assign wf.data        = w_data_i;
  assign wf.strb        = w_strb_i;
  assign wf.last        = w_last_i;
  assign w_pop_o        = wf_pop;
  assign cr_in_rdy      = cpl_rsp_ready_i;
  assign cpl_take_o     = cq_pop;
  assign cpl_take_qid_o = cq.qid;

  logic unused_chk;
  assign unused_chk = ^{aw_gnt, cw.addr, cw.qid, cw.prot, cw.cache, cq.addr[3:0]};

  // A burst from this page offset with this length stays inside its 4 KB page.
  function automatic logic in_page(logic [11:0] ofs, logic [7:0] len);
    return (13'(ofs) + 13'((32'(len) + 1) * BB)) <= 13'd4096;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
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
  `JICE_ASSERT(w_order_a, w_load |-> ord_vld)
  `JICE_ASSERT(mac_take_a, mac_take_o |-> mac_valid_i && (mac_aw_i.len == '0))
  `JICE_ASSERT(ord_src_a, ord_vld |-> ord_src != 2'd3)
  `JICE_ASSERT(mw_room_a, mac_take_o |-> mw_in_rdy)
  `JICE_ASSERT_ONEHOT0(aw_gnt_a, aw_gnt)
  `JICE_COVER(mac_aw_c, mac_take_o)

endmodule : jice_wdma_issue
