// jice_sva_bind: binds the protocol assertion modules of dv/sva into every jice_top instance,
//                connected to its ports only (no internal signal), with its parameters.
bind jice_top jice_axi_sva #(
    .DATA_W(AXI_DATA_W),
    .ADDR_W(AXI_ADDR_W),
    .ID_W  (AXI_ID_W)
) u_axi_sva (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (m_axi_awid_o),
    .awaddr (m_axi_awaddr_o),
    .awlen  (m_axi_awlen_o),
    .awsize (m_axi_awsize_o),
    .awburst(m_axi_awburst_o),
    .awvalid(m_axi_awvalid_o),
    .awready(m_axi_awready_i),
    .wdata  (m_axi_wdata_o),
    .wstrb  (m_axi_wstrb_o),
    .wlast  (m_axi_wlast_o),
    .wvalid (m_axi_wvalid_o),
    .wready (m_axi_wready_i),
    .bvalid (m_axi_bvalid_i),
    .bready (m_axi_bready_o),
    .arid   (m_axi_arid_o),
    .araddr (m_axi_araddr_o),
    .arlen  (m_axi_arlen_o),
    .arsize (m_axi_arsize_o),
    .arburst(m_axi_arburst_o),
    .arvalid(m_axi_arvalid_o),
    .arready(m_axi_arready_i),
    .rvalid (m_axi_rvalid_i),
    .rready (m_axi_rready_o)
);

bind jice_top jice_apb_sva u_apb_sva (
    .pclk_i   (pclk_i),
    .presetn_i(presetn_i),
    .psel     (psel_i),
    .penable  (penable_i),
    .pwrite   (pwrite_i),
    .paddr    (paddr_i),
    .pwdata   (pwdata_i),
    .pstrb    (pstrb_i),
    .prdata   (prdata_o),
    .pready   (pready_o),
    .pslverr  (pslverr_o)
);

bind jice_top jice_axis_sva #(
    .DATA_W(STRM_DATA_W),
    .USER_W(jice_pkg::TUSER_W),
    .LINK  (1)
) u_axis_in_sva (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tvalid(s_axis_tvalid_i),
    .tready(s_axis_tready_o),
    .tdata (s_axis_tdata_i),
    .tkeep (s_axis_tkeep_i),
    .tlast (s_axis_tlast_i),
    .tuser (s_axis_tuser_i)
);

bind jice_top jice_axis_sva #(
    .DATA_W(STRM_DATA_W),
    .USER_W(jice_pkg::TUSER_W),
    .LINK  (2)
) u_axis_out_sva (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .tvalid(m_axis_tvalid_o),
    .tready(m_axis_tready_i),
    .tdata (m_axis_tdata_o),
    .tkeep (m_axis_tkeep_o),
    .tlast (m_axis_tlast_o),
    .tuser (m_axis_tuser_o)
);

bind jice_top jice_keyport_sva #(
    .CTX_W(jice_pkg::CTX_W)
) u_keyport_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .req_valid (key_req_valid_i),
    .req_ready (key_req_ready_o),
    .req_cmd   (key_req_cmd_i),
    .req_ctx   (key_req_ctx_i),
    .req_size  (key_req_size_i),
    .req_key   (key_req_key_i),
    .req_policy(key_req_policy_i),
    .rsp_valid (key_rsp_valid_o),
    .rsp_ready (key_rsp_ready_i),
    .rsp_status(key_rsp_status_o),
    .rsp_ctx   (key_rsp_ctx_o)
);
