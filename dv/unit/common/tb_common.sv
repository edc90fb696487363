// tb_common: self-checking testbench of the common cells (rtl/common).
// One test per run, chosen by +test=<name>: fifo (flop FIFOs of depth 1 and 5, a RAM FIFO of
// depth 8, random push/pop with backpressure and flushes, and a skid buffer), arb (jice_rr_arb
// and jice_wrr_arb with NUM_QUEUES requesters), credit, cdc (jice_hs_cdc between a 500 MHz
// and a 100 MHz clock, both directions), misc (jice_sync, jice_rst_sync, jice_clk_gate).
// Plusargs: +words=N +in_rate=P +out_rate=P +flush_rate=PM +takes=N +max_cycles=N.
// A watchdog ends a run that passes +max_cycles core cycles with TEST FAILED. Time unit 1 ns
// (the runner's --timescale 1ns/1ps).
module tb_common #(
    // Configuration parameters of jice_top (cfg/*.cfg); the bench uses the ones below.
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned AXI_ADDR_W         = 40,
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 128,
    parameter bit          AES_UNROLLED       = 1'b1,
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

  localparam int unsigned W = AXI_DATA_W;
  localparam int unsigned NQ = NUM_QUEUES;
  localparam int unsigned IW = (NQ > 1) ? $clog2(NQ) : 1;
  localparam int unsigned NARB = NQ + 1;  // the queues plus one, a non-power-of-2 case
  localparam int unsigned IWA = $clog2(NARB);
  localparam int unsigned CMAX = RD_MAX_OUTSTANDING;

  logic              clk;
  logic              pclk;
  logic              rst_n;
  logic              prst_n;
  string             test;
  int unsigned       words;
  int unsigned       in_rate;
  int unsigned       out_rate;
  int unsigned       flush_rate;
  int unsigned       takes;
  int unsigned       max_cycles;
  int unsigned       cycle;
  logic              run_fifo;
  logic              run_arb;
  logic              run_credit;
  logic              run_cdc;
  logic              run_misc;
  logic        [8:0] done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;  // 500 MHz core clock
  end

  initial begin
    pclk = 1'b0;
    #0.37;
    forever #5 pclk = !pclk;  // 100 MHz APB clock, asynchronous phase
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "fifo";
    if (!$value$plusargs("words=%d", words)) words = 2000;
    if (!$value$plusargs("in_rate=%d", in_rate)) in_rate = 70;
    if (!$value$plusargs("out_rate=%d", out_rate)) out_rate = 50;
    if (!$value$plusargs("flush_rate=%d", flush_rate)) flush_rate = 0;
    if (!$value$plusargs("takes=%d", takes)) takes = 3000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    run_fifo   = (test == "fifo");
    run_arb    = (test == "arb");
    run_credit = (test == "credit");
    run_cdc    = (test == "cdc");
    run_misc   = (test == "misc");
    if (!(run_fifo || run_arb || run_credit || run_cdc || run_misc)) begin
      $display("TEST FAILED: unknown test '%s'", test);
      $fatal(1, "unknown test");
    end
    $display("tb_common: test %s, data width %0d, %0d queues", test, W, NQ);
    rst_n  = 1'b0;
    prst_n = 1'b0;
    repeat (5) @(posedge pclk);
    @(negedge clk);
    rst_n  = 1'b1;
    prst_n = 1'b1;
  end

  // Watchdog and end of test.
  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles) begin
        $display("TEST FAILED: watchdog, test %s not finished after %0d cycles", test, cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (run_fifo ? &done[3:0] : run_arb ? &done[5:4] : run_credit ? done[6] :
                  run_cdc ? done[7] : done[8])) begin
      $display("tb_common: test %s finished after %0d cycles", test, cycle);
      $display("TEST PASSED");
      $finish;
    end
  end

  // ---------------------------------------------------------------------------------------
  // fifo: flop FIFO of depth 5, flop FIFO of depth 1, RAM FIFO of depth 8, skid buffer
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < 3; k++) begin : g_fifo
    localparam int unsigned DEPTH = (k == 0) ? 5 : (k == 1) ? 1 : 8;
    localparam bit RAM = (k == 2);
    localparam int unsigned CW = $clog2(DEPTH + 1);
    logic          flush;
    logic          in_valid;
    logic          in_ready;
    logic [ W-1:0] in_data;
    logic          out_valid;
    logic          out_ready;
    logic [ W-1:0] out_data;
    logic [CW-1:0] count;

    jice_fifo #(
        .WIDTH(W),
        .DEPTH(DEPTH),
        .RAM  (RAM)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .flush_i    (flush),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data),
        .count_o    (count)
    );

    tb_common_stream #(
        .NAME     ($sformatf("fifo depth %0d%s", DEPTH, RAM ? " RAM" : "")),
        .WIDTH    (W),
        .DEPTH    (DEPTH),
        .HAS_COUNT(1'b1),
        .FULL_RATE(DEPTH > 1),
        .CW       (CW)
    ) u_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .run_i       (run_fifo),
        .words_i     (words),
        .in_rate_i   (in_rate),
        .out_rate_i  (out_rate),
        .flush_rate_i(flush_rate),
        .done_o      (done[k]),
        .flush_o     (flush),
        .in_valid_o  (in_valid),
        .in_ready_i  (in_ready),
        .in_data_o   (in_data),
        .out_valid_i (out_valid),
        .out_ready_o (out_ready),
        .out_data_i  (out_data),
        .count_i     (count)
    );
  end

  if (1) begin : g_skid
    logic         in_valid;
    logic         in_ready;
    logic [W-1:0] in_data;
    logic         out_valid;
    logic         out_ready;
    logic [W-1:0] out_data;
    logic         flush_unused;

    jice_skid #(
        .WIDTH(W)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .in_valid_i (in_valid),
        .in_ready_o (in_ready),
        .in_data_i  (in_data),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready),
        .out_data_o (out_data)
    );

    tb_common_stream #(
        .NAME     ("skid"),
        .WIDTH    (W),
        .DEPTH    (2),
        .HAS_COUNT(1'b0),
        .FULL_RATE(1'b1),
        .CW       (1)
    ) u_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .run_i       (run_fifo),
        .words_i     (words),
        .in_rate_i   (in_rate),
        .out_rate_i  (out_rate),
        .flush_rate_i(0),
        .done_o      (done[3]),
        .flush_o     (flush_unused),
        .in_valid_o  (in_valid),
        .in_ready_i  (in_ready),
        .in_data_o   (in_data),
        .out_valid_i (out_valid),
        .out_ready_o (out_ready),
        .out_data_i  (out_data),
        .count_i     (1'b0)
    );
  end

  // ---------------------------------------------------------------------------------------
  // arb: round robin over NUM_QUEUES requesters, weighted round robin over NUM_QUEUES + 1
  // ---------------------------------------------------------------------------------------
  if (1) begin : g_rr
    logic [NQ-1:0]      req;
    logic               take;
    logic [NQ-1:0][3:0] weight_unused;
    logic [NQ-1:0]      gnt;
    logic [IW-1:0]      gnt_idx;
    logic               gnt_valid;

    jice_rr_arb #(
        .N(NQ)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .req_i      (req),
        .take_i     (take),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    tb_common_arb #(
        .NAME    ("rr_arb"),
        .N       (NQ),
        .WRR     (1'b0),
        .WEIGHT_W(4),
        .IW      (IW)
    ) u_chk (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .run_i      (run_arb),
        .takes_i    (takes),
        .req_rate_i (in_rate),
        .take_rate_i(out_rate),
        .done_o     (done[4]),
        .req_o      (req),
        .take_o     (take),
        .weight_o   (weight_unused),
        .gnt_i      (gnt),
        .gnt_idx_i  (gnt_idx),
        .gnt_valid_i(gnt_valid)
    );
  end

  if (1) begin : g_wrr
    logic [NARB-1:0]      req;
    logic                 take;
    logic [NARB-1:0][3:0] weight;
    logic [NARB-1:0]      gnt;
    logic [ IWA-1:0]      gnt_idx;
    logic                 gnt_valid;

    jice_wrr_arb #(
        .N       (NARB),
        .WEIGHT_W(4)
    ) u_dut (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .req_i      (req),
        .weight_i   (weight),
        .take_i     (take),
        .gnt_o      (gnt),
        .gnt_idx_o  (gnt_idx),
        .gnt_valid_o(gnt_valid)
    );

    tb_common_arb #(
        .NAME    ("wrr_arb"),
        .N       (NARB),
        .WRR     (1'b1),
        .WEIGHT_W(4),
        .IW      (IWA)
    ) u_chk (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .run_i      (run_arb),
        .takes_i    (takes),
        .req_rate_i (in_rate),
        .take_rate_i(out_rate),
        .done_o     (done[5]),
        .req_o      (req),
        .take_o     (take),
        .weight_o   (weight),
        .gnt_i      (gnt),
        .gnt_idx_i  (gnt_idx),
        .gnt_valid_i(gnt_valid)
    );
  end

  // ---------------------------------------------------------------------------------------
  // credit: RD_MAX_OUTSTANDING credits
  // ---------------------------------------------------------------------------------------
  if (1) begin : g_credit
    localparam int unsigned CW = $clog2(CMAX + 1);
    logic          take;
    logic          give;
    logic          avail;
    logic [CW-1:0] count;

    jice_credit #(
        .MAX(CMAX)
    ) u_dut (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .take_i (take),
        .give_i (give),
        .avail_o(avail),
        .count_o(count)
    );

    tb_common_credit #(
        .NAME("credit"),
        .MAX (CMAX),
        .CW  (CW)
    ) u_chk (
        .clk_i      (clk),
        .rst_ni     (rst_n),
        .run_i      (run_credit),
        .takes_i    (takes),
        .take_rate_i(in_rate),
        .give_rate_i(out_rate),
        .done_o     (done[6]),
        .take_o     (take),
        .give_o     (give),
        .avail_i    (avail),
        .count_i    (count)
    );
  end

  // ---------------------------------------------------------------------------------------
  // cdc: APB clock (source) to core clock (destination), and back for the other instance
  // ---------------------------------------------------------------------------------------
  for (genvar k = 0; k < 2; k++) begin : g_cdc
    localparam int unsigned REQ_W = 40;
    localparam int unsigned RSP_W = 33;
    logic             src_clk;
    logic             dst_clk;
    logic             src_rst_n;
    logic             dst_rst_n;
    logic             src_req;
    logic [REQ_W-1:0] src_req_data;
    logic             src_busy;
    logic             src_done;
    logic [RSP_W-1:0] src_rsp_data;
    logic             dst_req;
    logic [REQ_W-1:0] dst_req_data;
    logic             dst_ack;
    logic [RSP_W-1:0] dst_rsp_data;
    logic             chk_done;

    assign src_clk   = (k == 0) ? pclk : clk;
    assign dst_clk   = (k == 0) ? clk : pclk;
    assign src_rst_n = (k == 0) ? prst_n : rst_n;
    assign dst_rst_n = (k == 0) ? rst_n : prst_n;

    jice_hs_cdc #(
        .REQ_W(REQ_W),
        .RSP_W(RSP_W)
    ) u_dut (
        .src_clk_i     (src_clk),
        .src_rst_ni    (src_rst_n),
        .src_req_i     (src_req),
        .src_req_data_i(src_req_data),
        .src_busy_o    (src_busy),
        .src_done_o    (src_done),
        .src_rsp_data_o(src_rsp_data),
        .dst_clk_i     (dst_clk),
        .dst_rst_ni    (dst_rst_n),
        .dst_req_o     (dst_req),
        .dst_req_data_o(dst_req_data),
        .dst_ack_i     (dst_ack),
        .dst_rsp_data_i(dst_rsp_data)
    );

    tb_common_cdc #(
        .NAME (k == 0 ? "cdc pclk to clk" : "cdc clk to pclk"),
        .REQ_W(REQ_W),
        .RSP_W(RSP_W)
    ) u_chk (
        .src_clk_i     (src_clk),
        .src_rst_ni    (src_rst_n),
        .dst_clk_i     (dst_clk),
        .dst_rst_ni    (dst_rst_n),
        .run_i         (run_cdc),
        .reqs_i        (words),
        .gap_rate_i    (100 - in_rate),
        .done_o        (chk_done),
        .src_req_o     (src_req),
        .src_req_data_o(src_req_data),
        .src_busy_i    (src_busy),
        .src_done_i    (src_done),
        .src_rsp_data_i(src_rsp_data),
        .dst_req_i     (dst_req),
        .dst_req_data_i(dst_req_data),
        .dst_ack_o     (dst_ack),
        .dst_rsp_data_o(dst_rsp_data)
    );
  end

  assign done[7] = g_cdc[0].chk_done && g_cdc[1].chk_done;

  // ---------------------------------------------------------------------------------------
  // misc: jice_sync, jice_rst_sync, jice_clk_gate
  // ---------------------------------------------------------------------------------------
  if (1) begin : g_misc
    logic [3:0] sync_d;
    logic [3:0] sync_q;
    logic       rs_raw_n;
    logic       rs_test_en;
    logic       rs_out_n;
    logic       cg_en;
    logic       cg_test_en;
    logic       cg_clk;

    jice_sync #(
        .WIDTH (4),
        .STAGES(2)
    ) u_sync (
        .clk_i (clk),
        .rst_ni(rst_n),
        .d_i   (sync_d),
        .q_o   (sync_q)
    );

    jice_rst_sync u_rst_sync (
        .clk_i    (clk),
        .rst_ni   (rs_raw_n),
        .test_en_i(rs_test_en),
        .rst_no   (rs_out_n)
    );

    jice_clk_gate u_clk_gate (
        .clk_i    (clk),
        .en_i     (cg_en),
        .test_en_i(cg_test_en),
        .clk_o    (cg_clk)
    );

    tb_common_misc #(
        .NAME("misc")
    ) u_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .run_i       (run_misc),
        .cycles_i    (words),
        .done_o      (done[8]),
        .sync_d_o    (sync_d),
        .sync_q_i    (sync_q),
        .rs_rst_no   (rs_raw_n),
        .rs_test_en_o(rs_test_en),
        .rs_rst_ni   (rs_out_n),
        .cg_en_o     (cg_en),
        .cg_test_en_o(cg_test_en),
        .cg_clk_i    (cg_clk)
    );
  end

endmodule : tb_common
