// jice_regs: APB4 register file of Jerez-ICE. The APB clock domain holds only the APB4
//           protocol (jice_apb_if) and the requesting half of one request/acknowledge
//           crossing (jice_hs_cdc); every register is in the core clock domain
//           (jice_regfile: decode, storage, queues, interrupts and coalescing).
// Latency:  one access takes about 9 APB cycles at 100 MHz APB and 500 MHz core (an estimate
//           from the RTL, not measured by a make target): capture, request, two
//           synchronizer stages each way, four core cycles, completion; a CTX_CMD access adds
//           the context store's attribute access or the inline unit's raise.
// Handshakes: APB4 (PREADY low in the access phase until the response). The crossing carries
//           one request word (address, write data, strobes, write flag) and one response
//           word (read data, PSLVERR); nothing else crosses.
// Reset:    presetn_i is synchronized here (jice_rst_sync); rst_ni is already synchronized
//           to clk_i by the top level; test_en_i bypasses the synchronizer for scan.
`include "jice_assert.svh"

module jice_regs #(
    parameter int unsigned NUM_QUEUES = 8,
    parameter logic [31:0] CFG0_VALUE = '0,  // configuration readback, built in jice_top
    parameter logic [31:0] CFG1_VALUE = '0,
    parameter logic [31:0] CFG2_VALUE = '0,
    // Contexts of the configuration; CFG1_VALUE must report the same number (jice_regfile)
    parameter int unsigned NUM_CTX = int'(CFG1_VALUE[jice_reg_pkg::CFG1_CTX_LSB+:16])
) (
    // scan: bypass of the APB reset synchronizer
    input logic test_en_i,
    // APB4 slave, pclk domain
    input logic pclk_i,
    input logic presetn_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [11:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    // core domain
    input logic clk_i,
    input logic rst_ni,
    output logic eng_enable_o,
    output logic il_enable_o,
    output jice_pkg::q_cfg_t q_cfg_o[NUM_QUEUES],
    output logic [NUM_QUEUES-1:0] q_flush_o,
    input jice_pkg::q_stat_t q_stat_i[NUM_QUEUES],
    input logic [NUM_QUEUES-1:0] q_cpl_evt_i,
    input logic [NUM_QUEUES-1:0] q_flush_done_i,
    input logic idle_i,
    input logic key_busy_i,
    input logic key_done_evt_i,
    // context attribute window master (to jice_ctx attr_*)
    output logic attr_valid_o,
    input logic attr_ready_i,
    output logic attr_write_o,
    output logic [jice_pkg::CTX_W-1:0] attr_idx_o,
    output logic [5:0] attr_wmask_o,
    output jice_pkg::ctx_state_t attr_wdata_o,
    input logic attr_rsp_valid_i,
    input jice_pkg::ctx_state_t attr_rsp_i,
    input logic attr_rsp_ctx_valid_i,
    input logic attr_rsp_pending_i,
    // receive next-PN raise (to the inline unit)
    output logic raise_valid_o,
    input logic raise_ready_i,
    output logic [jice_pkg::CTX_W-1:0] raise_ctx_o,
    output logic [jice_pkg::PN_W-1:0] raise_pn_o,
    input logic raise_done_i,
    input logic [jice_pkg::PN_W-1:0] raise_next_i,
    // inline unit events
    input logic pn_evt_valid_i,
    input logic [jice_pkg::CTX_W-1:0] pn_evt_ctx_i,
    input logic [6:0] il_stat_inc_i,  // one bit per statistics counter
    output logic irq_o
);

  // Request word: [11:0] address, [43:12] write data, [47:44] strobes, [48] write.
  localparam int unsigned RQ_ADDR_LSB = 0;
  localparam int unsigned RQ_WDATA_LSB = 12;
  localparam int unsigned RQ_STRB_LSB = 44;
  localparam int unsigned RQ_WRITE_BIT = 48;
  localparam int unsigned REQ_W = 49;
  // Response word: [31:0] read data, [32] PSLVERR.
  localparam int unsigned RS_RDATA_LSB = 0;
  localparam int unsigned RS_ERR_BIT = 32;
  localparam int unsigned RSP_W = 33;

  `JICE_STATIC_ASSERT(g_queues_chk, (NUM_QUEUES >= 1) && (NUM_QUEUES <= jice_pkg::MAX_QUEUES),
                      "jice_regs: NUM_QUEUES must be 1..8")

  logic             prst_n;
  logic             apb_req;
  logic [     11:0] apb_addr;
  logic [     31:0] apb_wdata;
  logic [      3:0] apb_strb;
  logic             apb_write;
  logic [REQ_W-1:0] src_req_word;
  logic             src_busy;
  logic             src_done;
  logic [RSP_W-1:0] src_rsp_word;
  logic             dst_req;
  logic [REQ_W-1:0] dst_req_word;
  logic             dst_ack;
  logic [RSP_W-1:0] dst_rsp_word;
  logic [     31:0] core_rdata;
  logic             core_err;
  logic             unused_pprot;

  // APB protection attributes are not used by this register map.
  assign unused_pprot = ^pprot_i;

  jice_rst_sync u_prst_sync (
      .clk_i    (pclk_i),
      .rst_ni   (presetn_i),
      .test_en_i(test_en_i),
      .rst_no   (prst_n)
  );

  jice_apb_if u_apb_if (
      .pclk_i     (pclk_i),
      .prst_ni    (prst_n),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .req_valid_o(apb_req),
      .req_addr_o (apb_addr),
      .req_wdata_o(apb_wdata),
      .req_strb_o (apb_strb),
      .req_write_o(apb_write),
      .src_busy_i (src_busy),
      .src_done_i (src_done),
      .rsp_rdata_i(src_rsp_word[RS_RDATA_LSB+:32]),
      .rsp_err_i  (src_rsp_word[RS_ERR_BIT])
  );

  assign src_req_word = {apb_write, apb_strb, apb_wdata, apb_addr};

  jice_hs_cdc #(
      .REQ_W(REQ_W),
      .RSP_W(RSP_W)
  ) u_cdc (
      .src_clk_i     (pclk_i),
      .src_rst_ni    (prst_n),
      .src_req_i     (apb_req),
      .src_req_data_i(src_req_word),
      .src_busy_o    (src_busy),
      .src_done_o    (src_done),
      .src_rsp_data_o(src_rsp_word),
      .dst_clk_i     (clk_i),
      .dst_rst_ni    (rst_ni),
      .dst_req_o     (dst_req),
      .dst_req_data_o(dst_req_word),
      .dst_ack_i     (dst_ack),
      .dst_rsp_data_i(dst_rsp_word)
  );

  assign dst_rsp_word = {core_err, core_rdata};

  jice_regfile #(
      .NUM_QUEUES(NUM_QUEUES),
      .CFG0_VALUE(CFG0_VALUE),
      .CFG1_VALUE(CFG1_VALUE),
      .CFG2_VALUE(CFG2_VALUE),
      .NUM_CTX   (NUM_CTX)
  ) u_regfile (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_i               (dst_req),
      .req_addr_i          (dst_req_word[RQ_ADDR_LSB+:12]),
      .req_wdata_i         (dst_req_word[RQ_WDATA_LSB+:32]),
      .req_strb_i          (dst_req_word[RQ_STRB_LSB+:4]),
      .req_write_i         (dst_req_word[RQ_WRITE_BIT]),
      .ack_o               (dst_ack),
      .rsp_rdata_o         (core_rdata),
      .rsp_err_o           (core_err),
      .eng_enable_o        (eng_enable_o),
      .il_enable_o         (il_enable_o),
      .q_cfg_o             (q_cfg_o),
      .q_flush_o           (q_flush_o),
      .q_stat_i            (q_stat_i),
      .q_cpl_evt_i         (q_cpl_evt_i),
      .q_flush_done_i      (q_flush_done_i),
      .idle_i              (idle_i),
      .key_busy_i          (key_busy_i),
      .key_done_evt_i      (key_done_evt_i),
      .attr_valid_o        (attr_valid_o),
      .attr_ready_i        (attr_ready_i),
      .attr_write_o        (attr_write_o),
      .attr_idx_o          (attr_idx_o),
      .attr_wmask_o        (attr_wmask_o),
      .attr_wdata_o        (attr_wdata_o),
      .attr_rsp_valid_i    (attr_rsp_valid_i),
      .attr_rsp_i          (attr_rsp_i),
      .attr_rsp_ctx_valid_i(attr_rsp_ctx_valid_i),
      .attr_rsp_pending_i  (attr_rsp_pending_i),
      .raise_valid_o       (raise_valid_o),
      .raise_ready_i       (raise_ready_i),
      .raise_ctx_o         (raise_ctx_o),
      .raise_pn_o          (raise_pn_o),
      .raise_done_i        (raise_done_i),
      .raise_next_i        (raise_next_i),
      .pn_evt_valid_i      (pn_evt_valid_i),
      .pn_evt_ctx_i        (pn_evt_ctx_i),
      .il_stat_inc_i       (il_stat_inc_i),
      .irq_o               (irq_o)
  );

  `JICE_ASSERT(word_layout_a, src_req_word[RQ_WRITE_BIT] == apb_write, pclk_i, prst_n)
  `JICE_ASSERT_KNOWN(ack_known_a, dst_ack)

endmodule : jice_regs
