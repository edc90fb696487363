// tb_top: top-level testbench of Jerez-ICE.
// Function: clocks (clk_i 500 MHz, pclk_i 100 MHz, asynchronous), resets driven by the
//           environment (both asserted at time 0), the bench interfaces and the jice_top
//           instance with the configuration's parameters (the runner sets them with -G from
//           cfg/<config>.cfg). The test named by +TEST=<name> is built by
//           jice_test_pkg::create() and run; it ends by printing TEST PASSED or TEST FAILED.
//           Protocol assertions are bound into jice_top by dv/sva/jice_sva_bind.sv.
// Time unit 1 ns (the runner's --timescale 1ns/1ps).
module tb_top #(
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned AXI_ADDR_W         = 40,
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 128,
    parameter int unsigned AES_UNROLLED       = 1,
    parameter int unsigned AES_KS_MASK        = 7,
    parameter int unsigned AES_INV_EN         = 1,
    parameter int unsigned KWRAP_EN           = 1,
    parameter int unsigned CMAC_EN            = 1,
    parameter int unsigned XTS_EN             = 0,
    parameter int unsigned CHAINS             = 16,
    parameter int unsigned GHASH_LANES        = 4,
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 256,
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned RD_MAX_OUTSTANDING = 16,
    parameter int unsigned JOB_SLOTS          = 16,
    parameter int unsigned INLINE_FRAMES      = 8
);
  import jice_pkg::*;

  localparam int unsigned AXI_BYTES = AXI_DATA_W / 8;
  localparam int unsigned STRM_BYTES = STRM_DATA_W / 8;
  localparam realtime CLK_HALF = 1.0;  // 500 MHz
  localparam realtime PCLK_HALF = 5.17;  // about 96.7 MHz, asynchronous to clk
  localparam realtime PCLK_OFFSET = 0.37;
  localparam realtime RESET_EDGE = 0.1;

  logic clk;
  logic pclk;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  initial begin
    pclk = 1'b0;
    #(PCLK_OFFSET);
    forever #(PCLK_HALF) pclk = ~pclk;
  end

  jice_tb_ctl_if ctl (
      .clk (clk),
      .pclk(pclk)
  );
  jice_tb_axi_if axi (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  jice_tb_apb_if apb (
      .pclk   (pclk),
      .presetn(ctl.presetn)
  );
  jice_tb_key_if key (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  jice_tb_axis_if axis_in (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  jice_tb_axis_if axis_out (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // Resets are asserted at time 0 (a falling edge 0.1 ns in, so that the asynchronous resets
  // act before the first clock edge whatever the random initial state) and held until the
  // environment releases them.
  initial begin
    ctl.rst_n   = 1'b1;
    ctl.presetn = 1'b1;
    ctl.test_en = 1'b0;
    ctl.cycle   = 0;
    #(RESET_EDGE);
    ctl.rst_n   = 1'b0;
    ctl.presetn = 1'b0;
  end

  always @(posedge clk) ctl.cycle <= ctl.cycle + 1;

  // Outputs of jice_top at the configuration's widths, zero-extended into the interfaces.
  logic [   AXI_ID_W-1:0] awid;
  logic [ AXI_ADDR_W-1:0] awaddr;
  logic [ AXI_DATA_W-1:0] wdata;
  logic [  AXI_BYTES-1:0] wstrb;
  logic [   AXI_ID_W-1:0] arid;
  logic [ AXI_ADDR_W-1:0] araddr;
  logic [STRM_DATA_W-1:0] m_tdata;
  logic [ STRM_BYTES-1:0] m_tkeep;
  logic [    TUSER_W-1:0] m_tuser;
  logic [      KEY_W-1:0] key_bus;

  assign axi.awid       = 8'(awid);
  assign axi.awaddr     = 64'(awaddr);
  assign axi.wdata      = 128'(wdata);
  assign axi.wstrb      = 16'(wstrb);
  assign axi.arid       = 8'(arid);
  assign axi.araddr     = 64'(araddr);
  assign axis_out.tdata = 128'(m_tdata);
  assign axis_out.tkeep = 16'(m_tkeep);
  assign axis_out.tuser = m_tuser;
  assign key_bus        = key.req_key;

  jice_top #(
      .AXI_DATA_W        (AXI_DATA_W),
      .AXI_ADDR_W        (AXI_ADDR_W),
      .AXI_ID_W          (AXI_ID_W),
      .STRM_DATA_W       (STRM_DATA_W),
      .AES_UNROLLED      (AES_UNROLLED),
      .AES_KS_MASK       (AES_KS_MASK),
      .AES_INV_EN        (AES_INV_EN),
      .KWRAP_EN          (KWRAP_EN),
      .CMAC_EN           (CMAC_EN),
      .XTS_EN            (XTS_EN),
      .CHAINS            (CHAINS),
      .GHASH_LANES       (GHASH_LANES),
      .GF_MUL_STAGES     (GF_MUL_STAGES),
      .NUM_CTX           (NUM_CTX),
      .NUM_QUEUES        (NUM_QUEUES),
      .RD_MAX_OUTSTANDING(RD_MAX_OUTSTANDING),
      .JOB_SLOTS         (JOB_SLOTS),
      .INLINE_FRAMES     (INLINE_FRAMES)
  ) u_dut (
      // core clock domain
      .clk_i           (clk),
      .rst_ni          (ctl.rst_n),
      .test_en_i       (ctl.test_en),
      // APB4 slave
      .pclk_i          (pclk),
      .presetn_i       (ctl.presetn),
      .psel_i          (apb.psel),
      .penable_i       (apb.penable),
      .pwrite_i        (apb.pwrite),
      .paddr_i         (apb.paddr),
      .pwdata_i        (apb.pwdata),
      .pstrb_i         (apb.pstrb),
      .pprot_i         (apb.pprot),
      .prdata_o        (apb.prdata),
      .pready_o        (apb.pready),
      .pslverr_o       (apb.pslverr),
      // AXI4 master: write address
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (axi.awlen),
      .m_axi_awsize_o  (axi.awsize),
      .m_axi_awburst_o (axi.awburst),
      .m_axi_awlock_o  (axi.awlock),
      .m_axi_awcache_o (axi.awcache),
      .m_axi_awprot_o  (axi.awprot),
      .m_axi_awvalid_o (axi.awvalid),
      .m_axi_awready_i (axi.awready),
      // AXI4 master: write data
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (axi.wlast),
      .m_axi_wvalid_o  (axi.wvalid),
      .m_axi_wready_i  (axi.wready),
      // AXI4 master: write response
      .m_axi_bid_i     (axi.bid[AXI_ID_W-1:0]),
      .m_axi_bresp_i   (axi.bresp),
      .m_axi_bvalid_i  (axi.bvalid),
      .m_axi_bready_o  (axi.bready),
      // AXI4 master: read address
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (axi.arlen),
      .m_axi_arsize_o  (axi.arsize),
      .m_axi_arburst_o (axi.arburst),
      .m_axi_arlock_o  (axi.arlock),
      .m_axi_arcache_o (axi.arcache),
      .m_axi_arprot_o  (axi.arprot),
      .m_axi_arvalid_o (axi.arvalid),
      .m_axi_arready_i (axi.arready),
      // AXI4 master: read data
      .m_axi_rid_i     (axi.rid[AXI_ID_W-1:0]),
      .m_axi_rdata_i   (axi.rdata[AXI_DATA_W-1:0]),
      .m_axi_rresp_i   (axi.rresp),
      .m_axi_rlast_i   (axi.rlast),
      .m_axi_rvalid_i  (axi.rvalid),
      .m_axi_rready_o  (axi.rready),
      // AXI4-Stream ingress
      .s_axis_tvalid_i (axis_in.tvalid),
      .s_axis_tready_o (axis_in.tready),
      .s_axis_tdata_i  (axis_in.tdata[STRM_DATA_W-1:0]),
      .s_axis_tkeep_i  (axis_in.tkeep[STRM_BYTES-1:0]),
      .s_axis_tlast_i  (axis_in.tlast),
      .s_axis_tuser_i  (axis_in.tuser),
      // AXI4-Stream egress
      .m_axis_tvalid_o (axis_out.tvalid),
      .m_axis_tready_i (axis_out.tready),
      .m_axis_tdata_o  (m_tdata),
      .m_axis_tkeep_o  (m_tkeep),
      .m_axis_tlast_o  (axis_out.tlast),
      .m_axis_tuser_o  (m_tuser),
      // key-load port
      .key_req_valid_i (key.req_valid),
      .key_req_ready_o (key.req_ready),
      .key_req_cmd_i   (key.req_cmd),
      .key_req_ctx_i   (key.req_ctx[CTX_W-1:0]),
      .key_req_size_i  (key.req_size),
      .key_req_key_i   (key_bus),
      .key_req_policy_i(key.req_policy),
      .key_req_xpn_i   (key.req_xpn),
      .key_req_ssci_i  (key.req_ssci),
      .key_req_salt_i  (key.req_salt),
      .key_req_usage_i (key.req_usage),
      .key_req_key2_i  (key.req_key2),
      .key_rsp_valid_o (key.rsp_valid),
      .key_rsp_ready_i (key.rsp_ready),
      .key_rsp_status_o(key.rsp_status),
      .key_rsp_ctx_o   (key.rsp_ctx[CTX_W-1:0]),
      // interrupt
      .irq_o           (ctl.irq)
  );

  // Bench reader of the storage that can hold key-derived bits (tests of zeroize).
  jice_tb_key_scan #(
      .AES_UNROLLED(AES_UNROLLED),
      .GHASH_LANES (GHASH_LANES)
  ) u_key_scan (
      .clk_i(clk)
  );

  jice_tb_key_scan_imp u_key_scan_imp (.clk_i(clk));

  // Bench monitor of internal interfaces (timing claims of some tests, cover conditions).
  jice_tb_probe u_probe (.clk_i(clk));

  // Bench presets of registers of jice_top (simulation only; tests of counter wrap).
  jice_tb_deposit u_deposit (.clk_i(clk));

  // The test: built from +TEST=<name>, run to its end.
  initial begin : run_test
    jice_tb_pkg::jice_tb_cfg      cfg;
    jice_tb_pkg::jice_env         env;
    jice_test_pkg::jice_test_base test;
    string                        name;
    cfg = new();
    cfg.set_params(AXI_DATA_W, AXI_ADDR_W, AXI_ID_W, STRM_DATA_W, AES_UNROLLED, AES_KS_MASK,
                   GHASH_LANES, GF_MUL_STAGES, NUM_CTX, NUM_QUEUES, RD_MAX_OUTSTANDING, JOB_SLOTS,
                   INLINE_FRAMES);
    cfg.set_algs(KWRAP_EN, CHAINS, XTS_EN);
    cfg.cmac_en = (CMAC_EN != 0);
    cfg.read_plusargs();
    env = new(cfg, ctl, axi, apb, key, axis_in, axis_out);
    if (!$value$plusargs("TEST=%s", name)) name = "";
    test = jice_test_pkg::create(name, env);
    if (test == null) begin
      $display("TEST FAILED: unknown or missing test name '%s' (+TEST=<name>)", name);
      $fatal(1, "unknown test");
    end
    test.run();
    $finish;
  end

endmodule : tb_top
