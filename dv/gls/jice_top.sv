// jice_top (netlist check): shell of the synthesized jice_top netlist for the netlist benches.
// Function: the same parameters and ports as the RTL jice_top, so that the benches of
//           dv/gls (tb_gls_reset, tb_gls_jobs) instantiate the netlist as they would the RTL.
//           The netlist's module is renamed jice_top_netlist by dv/gls/gls.sh and has no
//           parameters: its port widths are those of the synthesized configuration, and a
//           bench built with other parameters fails on the port widths. Read only by make
//           gls, in place of rtl/top/jice_top.sv.
// Latency:  none (ports connected straight through).
// Handshakes: those of jice_top.
module jice_top
  import jice_pkg::*;
#(
    parameter int unsigned AXI_DATA_W         = 128,  // 64 or 128
    parameter int unsigned AXI_ADDR_W         = 40,   // 32..64
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 128,  // 64 or 128
    parameter int unsigned AES_UNROLLED       = 1,    // 1 unrolled, 0 iterative round unit
    parameter int unsigned AES_KS_MASK        = 7,    // bit 0 AES-128, 1 AES-192, 2 AES-256
    parameter int unsigned GHASH_LANES        = 4,    // q
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 256,
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned RD_MAX_OUTSTANDING = 16,
    parameter int unsigned JOB_SLOTS          = 16,
    parameter int unsigned INLINE_FRAMES      = 8
) (
    // core clock domain
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     test_en_i,
    // APB4 slave (pclk_i domain)
    input  logic                     pclk_i,
    input  logic                     presetn_i,
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [             11:0] paddr_i,
    input  logic [             31:0] pwdata_i,
    input  logic [              3:0] pstrb_i,
    input  logic [              2:0] pprot_i,
    output logic [             31:0] prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    // AXI4 master: write address
    output logic [     AXI_ID_W-1:0] m_axi_awid_o,
    output logic [   AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [              7:0] m_axi_awlen_o,
    output logic [              2:0] m_axi_awsize_o,
    output logic [              1:0] m_axi_awburst_o,
    output logic                     m_axi_awlock_o,
    output logic [              3:0] m_axi_awcache_o,
    output logic [              2:0] m_axi_awprot_o,
    output logic                     m_axi_awvalid_o,
    input  logic                     m_axi_awready_i,
    // AXI4 master: write data
    output logic [   AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic [ AXI_DATA_W/8-1:0] m_axi_wstrb_o,
    output logic                     m_axi_wlast_o,
    output logic                     m_axi_wvalid_o,
    input  logic                     m_axi_wready_i,
    // AXI4 master: write response
    input  logic [     AXI_ID_W-1:0] m_axi_bid_i,
    input  logic [              1:0] m_axi_bresp_i,
    input  logic                     m_axi_bvalid_i,
    output logic                     m_axi_bready_o,
    // AXI4 master: read address
    output logic [     AXI_ID_W-1:0] m_axi_arid_o,
    output logic [   AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [              7:0] m_axi_arlen_o,
    output logic [              2:0] m_axi_arsize_o,
    output logic [              1:0] m_axi_arburst_o,
    output logic                     m_axi_arlock_o,
    output logic [              3:0] m_axi_arcache_o,
    output logic [              2:0] m_axi_arprot_o,
    output logic                     m_axi_arvalid_o,
    input  logic                     m_axi_arready_i,
    // AXI4 master: read data
    input  logic [     AXI_ID_W-1:0] m_axi_rid_i,
    input  logic [   AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic [              1:0] m_axi_rresp_i,
    input  logic                     m_axi_rlast_i,
    input  logic                     m_axi_rvalid_i,
    output logic                     m_axi_rready_o,
    // AXI4-Stream ingress (slave): frames, sideband on tuser of the first beat
    input  logic                     s_axis_tvalid_i,
    output logic                     s_axis_tready_o,
    input  logic [  STRM_DATA_W-1:0] s_axis_tdata_i,
    input  logic [STRM_DATA_W/8-1:0] s_axis_tkeep_i,
    input  logic                     s_axis_tlast_i,
    input  logic [      TUSER_W-1:0] s_axis_tuser_i,
    // AXI4-Stream egress (master): status on tuser of the last beat
    output logic                     m_axis_tvalid_o,
    input  logic                     m_axis_tready_i,
    output logic [  STRM_DATA_W-1:0] m_axis_tdata_o,
    output logic [STRM_DATA_W/8-1:0] m_axis_tkeep_o,
    output logic                     m_axis_tlast_o,
    output logic [      TUSER_W-1:0] m_axis_tuser_o,
    // key-load port (from the HSM)
    input  logic                     key_req_valid_i,
    output logic                     key_req_ready_o,
    input  logic [              1:0] key_req_cmd_i,     // kcmd_e
    input  logic [        CTX_W-1:0] key_req_ctx_i,
    input  logic [              1:0] key_req_size_i,    // key_size_e
    input  logic [        KEY_W-1:0] key_req_key_i,
    input  logic [             15:0] key_req_policy_i,  // policy_t
    input  logic                     key_req_xpn_i,     // install with extended PNs
    input  logic [       SSCI_W-1:0] key_req_ssci_i,    // XPN install: SSCI
    input  logic [       SALT_W-1:0] key_req_salt_i,    // XPN install: salt
    input  logic [              1:0] key_req_usage_i,   // install: usage_e (0 GCM)
    input  logic [        KEY_W-1:0] key_req_key2_i,    // XTS install: Key2
    output logic                     key_rsp_valid_o,
    input  logic                     key_rsp_ready_i,
    output logic [              2:0] key_rsp_status_o,  // krsp_e
    output logic [        CTX_W-1:0] key_rsp_ctx_o,
    // interrupt (core clock domain level)
    output logic                     irq_o
);

  `include "jice_assert.svh"

  // The netlist fixes every parameter; these are the checks of the RTL top that hold for any
  // netlist, the rest is checked by the port widths.
  `JICE_STATIC_ASSERT(g_chk_axi_w, (AXI_DATA_W == 64) || (AXI_DATA_W == 128),
                      "AXI_DATA_W must be 64 or 128")
  `JICE_STATIC_ASSERT(g_chk_strm_w, (STRM_DATA_W == 64) || (STRM_DATA_W == 128),
                      "STRM_DATA_W must be 64 or 128")

  jice_top_netlist u_netlist (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .test_en_i(test_en_i),
      .pclk_i(pclk_i),
      .presetn_i(presetn_i),
      .psel_i(psel_i),
      .penable_i(penable_i),
      .pwrite_i(pwrite_i),
      .paddr_i(paddr_i),
      .pwdata_i(pwdata_i),
      .pstrb_i(pstrb_i),
      .pprot_i(pprot_i),
      .prdata_o(prdata_o),
      .pready_o(pready_o),
      .pslverr_o(pslverr_o),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o(m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i(s_axis_tdata_i),
      .s_axis_tkeep_i(s_axis_tkeep_i),
      .s_axis_tlast_i(s_axis_tlast_i),
      .s_axis_tuser_i(s_axis_tuser_i),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tready_i(m_axis_tready_i),
      .m_axis_tdata_o(m_axis_tdata_o),
      .m_axis_tkeep_o(m_axis_tkeep_o),
      .m_axis_tlast_o(m_axis_tlast_o),
      .m_axis_tuser_o(m_axis_tuser_o),
      .key_req_valid_i(key_req_valid_i),
      .key_req_ready_o(key_req_ready_o),
      .key_req_cmd_i(key_req_cmd_i),
      .key_req_ctx_i(key_req_ctx_i),
      .key_req_size_i(key_req_size_i),
      .key_req_key_i(key_req_key_i),
      .key_req_policy_i(key_req_policy_i),
      .key_req_xpn_i(key_req_xpn_i),
      .key_req_ssci_i(key_req_ssci_i),
      .key_req_salt_i(key_req_salt_i),
      .key_req_usage_i(key_req_usage_i),
      .key_req_key2_i(key_req_key2_i),
      .key_rsp_valid_o(key_rsp_valid_o),
      .key_rsp_ready_i(key_rsp_ready_i),
      .key_rsp_status_o(key_rsp_status_o),
      .key_rsp_ctx_o(key_rsp_ctx_o),
      .irq_o(irq_o)
  );

  // Control outputs leave reset known (X-propagating simulators; two-state ones pass).
  `JICE_ASSERT_KNOWN(ctl_known_a, {m_axi_awvalid_o, m_axi_wvalid_o, m_axi_bready_o,
                                   m_axi_arvalid_o, m_axi_rready_o, s_axis_tready_o,
                                   m_axis_tvalid_o, key_req_ready_o, key_rsp_valid_o, irq_o})

endmodule : jice_top
