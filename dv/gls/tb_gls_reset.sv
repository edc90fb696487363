// tb_gls_reset: reset check of the synthesized jice_top netlist from an unknown state (Icarus).
// Function: every register, RAM word and net of the netlist starts at X (the simulator's own
//           initial value; no random or zero initialization). Both resets are asserted at
//           time 0 with every input idle and known, held for RESET_CYCLES core cycles, then
//           released. From CHECK_FROM core cycles after assertion to CHECK_CYCLES cycles after
//           release, every control output (valids, readys, PREADY, PSLVERR, irq_o) is checked
//           at each falling edge of its clock: a bit that is X or Z fails the test. Data
//           outputs may stay X while their valid is low; their unknown bits are counted for
//           the log only.
// Latency:  none (a bench).
// Handshakes: none driven: every valid input is held low and every ready input high.
`timescale 1ns / 1ps
module tb_gls_reset #(
    parameter int unsigned AXI_DATA_W         = 64,
    parameter int unsigned AXI_ADDR_W         = 32,
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 64,
    parameter int unsigned AES_UNROLLED       = 0,
    parameter int unsigned AES_KS_MASK        = 5,
    parameter int unsigned GHASH_LANES        = 2,
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 16,
    parameter int unsigned NUM_QUEUES         = 2,
    parameter int unsigned RD_MAX_OUTSTANDING = 4,
    parameter int unsigned JOB_SLOTS          = 4,
    parameter int unsigned INLINE_FRAMES      = 4
);
  localparam int unsigned AXI_BYTES = AXI_DATA_W / 8;
  localparam int unsigned STRM_BYTES = STRM_DATA_W / 8;
  localparam int unsigned TUSER_W = jice_pkg::TUSER_W;
  localparam int unsigned CTX_W = jice_pkg::CTX_W;
  localparam int unsigned KEY_W = jice_pkg::KEY_W;
  localparam realtime CLK_HALF = 1.0;  // 500 MHz
  localparam realtime PCLK_HALF = 5.17;  // about 96.7 MHz, asynchronous to clk
  localparam int unsigned RESET_CYCLES = 24;  // core cycles in reset (four pclk cycles)
  localparam int unsigned CHECK_FROM = 4;  // first checked core cycle after assertion
  localparam int unsigned CHECK_CYCLES = 400;  // checked core cycles after release
  localparam int unsigned WATCHDOG_CYCLES = RESET_CYCLES + CHECK_CYCLES + 100;
  localparam int unsigned NUM_CTL = 10;  // core-domain control outputs

  logic                   clk_i;
  logic                   pclk_i;
  logic                   rst_ni;
  logic                   presetn_i;
  // outputs
  logic [           31:0] prdata_o;
  logic                   pready_o;
  logic                   pslverr_o;
  logic [   AXI_ID_W-1:0] m_axi_awid_o;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr_o;
  logic [            7:0] m_axi_awlen_o;
  logic [            2:0] m_axi_awsize_o;
  logic [            1:0] m_axi_awburst_o;
  logic                   m_axi_awlock_o;
  logic [            3:0] m_axi_awcache_o;
  logic [            2:0] m_axi_awprot_o;
  logic                   m_axi_awvalid_o;
  logic [ AXI_DATA_W-1:0] m_axi_wdata_o;
  logic [  AXI_BYTES-1:0] m_axi_wstrb_o;
  logic                   m_axi_wlast_o;
  logic                   m_axi_wvalid_o;
  logic                   m_axi_bready_o;
  logic [   AXI_ID_W-1:0] m_axi_arid_o;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr_o;
  logic [            7:0] m_axi_arlen_o;
  logic [            2:0] m_axi_arsize_o;
  logic [            1:0] m_axi_arburst_o;
  logic                   m_axi_arlock_o;
  logic [            3:0] m_axi_arcache_o;
  logic [            2:0] m_axi_arprot_o;
  logic                   m_axi_arvalid_o;
  logic                   m_axi_rready_o;
  logic                   s_axis_tready_o;
  logic                   m_axis_tvalid_o;
  logic [STRM_DATA_W-1:0] m_axis_tdata_o;
  logic [ STRM_BYTES-1:0] m_axis_tkeep_o;
  logic                   m_axis_tlast_o;
  logic [    TUSER_W-1:0] m_axis_tuser_o;
  logic                   key_req_ready_o;
  logic                   key_rsp_valid_o;
  logic [            2:0] key_rsp_status_o;
  logic [      CTX_W-1:0] key_rsp_ctx_o;
  logic                   irq_o;

  initial begin
    clk_i = 1'b0;
    forever #(CLK_HALF) clk_i = ~clk_i;
  end

  initial begin
    pclk_i = 1'b0;
    forever #(PCLK_HALF) pclk_i = ~pclk_i;
  end

  // Every input known and idle: valids low, readys high, data zero.
  jice_top #(
      .AXI_DATA_W        (AXI_DATA_W),
      .AXI_ADDR_W        (AXI_ADDR_W),
      .AXI_ID_W          (AXI_ID_W),
      .STRM_DATA_W       (STRM_DATA_W),
      .AES_UNROLLED      (AES_UNROLLED),
      .AES_KS_MASK       (AES_KS_MASK),
      .GHASH_LANES       (GHASH_LANES),
      .GF_MUL_STAGES     (GF_MUL_STAGES),
      .NUM_CTX           (NUM_CTX),
      .NUM_QUEUES        (NUM_QUEUES),
      .RD_MAX_OUTSTANDING(RD_MAX_OUTSTANDING),
      .JOB_SLOTS         (JOB_SLOTS),
      .INLINE_FRAMES     (INLINE_FRAMES)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .test_en_i       (1'b0),
      .pclk_i          (pclk_i),
      .presetn_i       (presetn_i),
      .psel_i          (1'b0),
      .penable_i       (1'b0),
      .pwrite_i        (1'b0),
      .paddr_i         (12'h0),
      .pwdata_i        (32'h0),
      .pstrb_i         (4'h0),
      .pprot_i         (3'h0),
      .prdata_o        (prdata_o),
      .pready_o        (pready_o),
      .pslverr_o       (pslverr_o),
      .m_axi_awid_o    (m_axi_awid_o),
      .m_axi_awaddr_o  (m_axi_awaddr_o),
      .m_axi_awlen_o   (m_axi_awlen_o),
      .m_axi_awsize_o  (m_axi_awsize_o),
      .m_axi_awburst_o (m_axi_awburst_o),
      .m_axi_awlock_o  (m_axi_awlock_o),
      .m_axi_awcache_o (m_axi_awcache_o),
      .m_axi_awprot_o  (m_axi_awprot_o),
      .m_axi_awvalid_o (m_axi_awvalid_o),
      .m_axi_awready_i (1'b1),
      .m_axi_wdata_o   (m_axi_wdata_o),
      .m_axi_wstrb_o   (m_axi_wstrb_o),
      .m_axi_wlast_o   (m_axi_wlast_o),
      .m_axi_wvalid_o  (m_axi_wvalid_o),
      .m_axi_wready_i  (1'b1),
      .m_axi_bid_i     ({AXI_ID_W{1'b0}}),
      .m_axi_bresp_i   (2'b00),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (m_axi_bready_o),
      .m_axi_arid_o    (m_axi_arid_o),
      .m_axi_araddr_o  (m_axi_araddr_o),
      .m_axi_arlen_o   (m_axi_arlen_o),
      .m_axi_arsize_o  (m_axi_arsize_o),
      .m_axi_arburst_o (m_axi_arburst_o),
      .m_axi_arlock_o  (m_axi_arlock_o),
      .m_axi_arcache_o (m_axi_arcache_o),
      .m_axi_arprot_o  (m_axi_arprot_o),
      .m_axi_arvalid_o (m_axi_arvalid_o),
      .m_axi_arready_i (1'b1),
      .m_axi_rid_i     ({AXI_ID_W{1'b0}}),
      .m_axi_rdata_i   ({AXI_DATA_W{1'b0}}),
      .m_axi_rresp_i   (2'b00),
      .m_axi_rlast_i   (1'b0),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (m_axi_rready_o),
      .s_axis_tvalid_i (1'b0),
      .s_axis_tready_o (s_axis_tready_o),
      .s_axis_tdata_i  ({STRM_DATA_W{1'b0}}),
      .s_axis_tkeep_i  ({STRM_BYTES{1'b0}}),
      .s_axis_tlast_i  (1'b0),
      .s_axis_tuser_i  ({TUSER_W{1'b0}}),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tready_i (1'b1),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tkeep_o  (m_axis_tkeep_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .m_axis_tuser_o  (m_axis_tuser_o),
      .key_req_valid_i (1'b0),
      .key_req_ready_o (key_req_ready_o),
      .key_req_cmd_i   (2'b00),
      .key_req_ctx_i   ({CTX_W{1'b0}}),
      .key_req_size_i  (2'b00),
      .key_req_key_i   ({KEY_W{1'b0}}),
      .key_req_policy_i(16'h0),
      .key_req_xpn_i   (1'b0),
      .key_req_ssci_i  ('0),
      .key_req_salt_i  ('0),
      .key_req_usage_i ('0),
      .key_req_key2_i  ('0),
      .key_rsp_valid_o (key_rsp_valid_o),
      .key_rsp_ready_i (1'b1),
      .key_rsp_status_o(key_rsp_status_o),
      .key_rsp_ctx_o   (key_rsp_ctx_o),
      .irq_o           (irq_o)
  );

  // Core-domain control outputs, one bit each, with their names for the log.
  logic [NUM_CTL-1:0] ctl;
  assign ctl = {
    m_axi_awvalid_o,
    m_axi_wvalid_o,
    m_axi_bready_o,
    m_axi_arvalid_o,
    m_axi_rready_o,
    s_axis_tready_o,
    m_axis_tvalid_o,
    key_req_ready_o,
    key_rsp_valid_o,
    irq_o
  };

  function automatic string ctl_name(int unsigned i);
    case (i)
      9: return "m_axi_awvalid_o";
      8: return "m_axi_wvalid_o";
      7: return "m_axi_bready_o";
      6: return "m_axi_arvalid_o";
      5: return "m_axi_rready_o";
      4: return "s_axis_tready_o";
      3: return "m_axis_tvalid_o";
      2: return "key_req_ready_o";
      1: return "key_rsp_valid_o";
      default: return "irq_o";
    endcase
  endfunction

  // Unknown bits of a data bus (X or Z), for the log.
  function automatic int unsigned count_x(logic [1023:0] v, int unsigned w);
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < w; i++) begin
      if ((v[i] !== 1'b0) && (v[i] !== 1'b1)) n++;
    end
    return n;
  endfunction

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  int unsigned pchecks;
  bit          checking;
  bit          in_reset;

  // Core-domain checks at each falling edge.
  always @(negedge clk_i) begin
    if (checking) begin
      checks++;
      for (int unsigned i = 0; i < NUM_CTL; i++) begin
        if ((ctl[i] !== 1'b0) && (ctl[i] !== 1'b1)) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR: cycle %0d (%s): %s is %b", cycle,
                     in_reset ? "in reset" : "after release", ctl_name(i), ctl[i]);
          end
        end
      end
    end
  end

  // APB-domain checks at each falling edge of pclk.
  always @(negedge pclk_i) begin
    if (checking) begin
      pchecks++;
      if (((pready_o !== 1'b0) && (pready_o !== 1'b1)) ||
          ((pslverr_o !== 1'b0) && (pslverr_o !== 1'b1))) begin
        errors++;
        if (errors <= 20) begin
          $display("ERROR: cycle %0d (%s): pready_o %b pslverr_o %b", cycle,
                   in_reset ? "in reset" : "after release", pready_o, pslverr_o);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog: %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    cycle     = 0;
    errors    = 0;
    checks    = 0;
    pchecks   = 0;
    checking  = 1'b0;
    in_reset  = 1'b1;
    rst_ni    = 1'b0;
    presetn_i = 1'b0;
    repeat (CHECK_FROM) @(posedge clk_i);
    checking = 1'b1;
    repeat (RESET_CYCLES - CHECK_FROM) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni    = 1'b1;
    presetn_i = 1'b1;
    in_reset  = 1'b0;
    repeat (CHECK_CYCLES) @(posedge clk_i);
    @(negedge clk_i);
    #0.1;
    checking = 1'b0;
    $display("info: unknown data bits after release: awaddr %0d, wdata %0d, araddr %0d,", count_x(
             1024'(m_axi_awaddr_o), AXI_ADDR_W), count_x(1024'(m_axi_wdata_o), AXI_DATA_W),
             count_x(1024'(m_axi_araddr_o), AXI_ADDR_W));
    $display("info: m_axis_tdata %0d, m_axis_tuser %0d, prdata %0d, key_rsp_status %0d", count_x(
             1024'(m_axis_tdata_o), STRM_DATA_W), count_x(1024'(m_axis_tuser_o), TUSER_W), count_x(
             1024'(prdata_o), 32), count_x(1024'(key_rsp_status_o), 3));
    $display("info: %0d core-cycle checks of %0d control outputs, %0d pclk-cycle checks", checks,
             NUM_CTL, pchecks);
    if ((errors == 0) && (checks > CHECK_CYCLES) && (pchecks > 0)) begin
      $display("TEST PASSED: control outputs known from reset cycle %0d to release + %0d",
               CHECK_FROM, CHECK_CYCLES);
    end else begin
      $display("TEST FAILED: %0d unknown control output values", errors);
      $fatal(1, "reset check failed");
    end
    $finish;
  end

endmodule : tb_gls_reset
