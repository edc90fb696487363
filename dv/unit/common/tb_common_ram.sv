// tb_common_ram: self-checking testbench of the RAM wrappers as mapped to ASAP7 macros.
// Built with JICE_ASAP7 defined and the macro models of rtl/common/asap7: each array of the
// specification's memory table, sized from the configuration parameters, is a jice_ram_1p or
// jice_ram_1r1w (tiled from fakeram7_* or fakeregfile_* macros above 4,096 bits, flops
// below), plus an array of odd depth, tiled in depth, of each kind and a RAM FIFO of the AES
// companion FIFO's size. Each runs random traffic against its own model (+ops=N cycles).
// The macro each array maps to is printed. A watchdog ends a hung run with TEST FAILED.
module tb_common_ram #(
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

  localparam int unsigned NARR = 11;
  localparam int unsigned HPOW = GHASH_LANES * jice_pkg::BLK_W;
  localparam int unsigned OBUF_DEPTH = (NUM_CTX > 16) ? 64 : 16;
  // Arrays: depth, width, kind (1: one read and one write port).
  localparam int unsigned ARR_DEPTH[NARR] = '{
      NUM_CTX,
      NUM_CTX,
      NUM_CTX,
      NUM_CTX,
      RD_MAX_OUTSTANDING * jice_pkg::BURST_MAX,
      NUM_QUEUES * 4,
      64,
      OBUF_DEPTH,
      JOB_SLOTS + INLINE_FRAMES,
      300,
      200
  };
  localparam int unsigned ARR_WIDTH[NARR] = '{
      jice_pkg::KEY_W,
      HPOW,
      $bits(jice_pkg::ctx_state_t),
      $bits(jice_pkg::ctx_salt_t),
      AXI_DATA_W + 2,
      jice_pkg::DESC_W,
      jice_pkg::COMP_W,
      $bits(jice_pkg::obuf_t),
      HPOW,
      40,
      70
  };
  localparam bit ARR_DUAL[NARR] = '{0, 0, 0, 0, 1, 1, 1, 1, 1, 0, 1};
  localparam string ARR_NAME[NARR] = '{
      "context key",
      "context H powers",
      "context state",
      "context salt",
      "read reorder buffer",
      "descriptor prefetch buffer",
      "AES companion FIFO",
      "output buffer",
      "job-slot H powers",
      "odd-depth 1p",
      "odd-depth 1r1w"
  };

  logic                 clk;
  logic                 rst_n;
  int unsigned          ops;
  int unsigned          max_cycles;
  int unsigned          cycle;
  logic        [NARR:0] done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("ops=%d", ops)) ops = 20000;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10 * ops + 1000;
    for (int unsigned i = 0; i < NARR; i++) begin
      int unsigned m;
      bit          rf;
      rf = ARR_DUAL[i];
      if (ARR_DEPTH[i] * ARR_WIDTH[i] <= jice_ram_macro_pkg::flop_max_bits()) begin
        $display("tb_common_ram: %-26s %4d x %3d %s: flops", ARR_NAME[i], ARR_DEPTH[i],
                 ARR_WIDTH[i], rf ? "1r1w" : "1p  ");
      end else begin
        int unsigned md;
        int unsigned mw;
        m  = jice_ram_macro_pkg::pick_macro(ARR_DEPTH[i], ARR_WIDTH[i], rf);
        md = rf ? jice_ram_macro_pkg::rf_depth(m) : jice_ram_macro_pkg::sp_depth(m);
        mw = rf ? jice_ram_macro_pkg::rf_width(m) : jice_ram_macro_pkg::sp_width(m);
        $display("tb_common_ram: %-26s %4d x %3d %s: %s_%0dx%0d, %0d x %0d tiles", ARR_NAME[i],
                 ARR_DEPTH[i], ARR_WIDTH[i], rf ? "1r1w" : "1p  ", rf ? "fakeregfile" : "fakeram7",
                 md, mw, (ARR_DEPTH[i] + md - 1) / md, (ARR_WIDTH[i] + mw - 1) / mw);
      end
    end
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > max_cycles) begin
        $display("TEST FAILED: watchdog, not finished after %0d cycles", cycle);
        $fatal(1, "watchdog");
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && (&done)) begin
      $display("TEST PASSED");
      $finish;
    end
  end

  for (genvar i = 0; i < NARR; i++) begin : g_arr
    localparam int unsigned D = ARR_DEPTH[i];
    localparam int unsigned WD = ARR_WIDTH[i];
    localparam int unsigned AW = $clog2(D);
    logic          req;
    logic          we;
    logic [AW-1:0] waddr;
    logic [WD-1:0] wdata;
    logic          re;
    logic [AW-1:0] raddr;
    logic [WD-1:0] rdata;

    if (ARR_DUAL[i]) begin : g_1r1w
      jice_ram_1r1w #(
          .DEPTH(D),
          .WIDTH(WD)
      ) u_dut (
          .clk_i  (clk),
          .we_i   (we),
          .waddr_i(waddr),
          .wdata_i(wdata),
          .re_i   (re),
          .raddr_i(raddr),
          .rdata_o(rdata),
          .ecc_ce_o(),
          .ecc_ue_o(),
          .ecc_syndrome_o()
      );
    end else begin : g_1p
      jice_ram_1p #(
          .DEPTH(D),
          .WIDTH(WD)
      ) u_dut (
          .clk_i  (clk),
          .req_i  (req),
          .we_i   (we),
          .addr_i (waddr),
          .wdata_i(wdata),
          .rdata_o(rdata),
          .ecc_ce_o(),
          .ecc_ue_o(),
          .ecc_syndrome_o()
      );
    end

    tb_common_ram_check #(
        .NAME (ARR_NAME[i]),
        .DEPTH(D),
        .WIDTH(WD),
        .DUAL (ARR_DUAL[i]),
        .AW   (AW)
    ) u_chk (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .run_i  (1'b1),
        .ops_i  (ops),
        .done_o (done[i]),
        .req_o  (req),
        .we_o   (we),
        .waddr_o(waddr),
        .wdata_o(wdata),
        .re_o   (re),
        .raddr_o(raddr),
        .rdata_i(rdata)
    );
  end

  // RAM FIFO of the companion FIFO's size, through the tiled register-file macros.
  if (1) begin : g_fifo
    localparam int unsigned WD = jice_pkg::COMP_W;
    localparam int unsigned CW = $clog2(64 + 1);
    logic          flush;
    logic          in_valid;
    logic          in_ready;
    logic [WD-1:0] in_data;
    logic          out_valid;
    logic          out_ready;
    logic [WD-1:0] out_data;
    logic [CW-1:0] count;

    jice_fifo #(
        .WIDTH(WD),
        .DEPTH(64),
        .RAM  (1'b1)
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
        .NAME     ("RAM FIFO 64 deep"),
        .WIDTH    (WD),
        .DEPTH    (64),
        .HAS_COUNT(1'b1),
        .FULL_RATE(1'b1),
        .CW       (CW)
    ) u_chk (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .run_i       (1'b1),
        .words_i     (ops / 4),
        .in_rate_i   (80),
        .out_rate_i  (60),
        .flush_rate_i(2),
        .done_o      (done[NARR]),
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

endmodule : tb_common_ram
