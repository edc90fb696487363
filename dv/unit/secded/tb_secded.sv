// tb_secded: unit testbench of the SECDED code cells jice_secded_enc and jice_secded_dec
// (specification, "Common cells", "SECDED code cells"). One tb_secded_width per data width
// that the project uses, all side by side; expected values come from the bench's own model
// of the code (secded_model, built from the specification's matrix rule).
// Test by +test=<name>: encode, single, double (the phases of tb_secded_width), ram (the RAM
// wrappers' ECC option, tb_secded_ram: both wrappers, 64 and 130 bits, OUT_REG 0 and 1) or
// all. Plusargs: +words=N (random code words per phase), +pairs=N (random double errors per
// width beyond 72 data bits), +rounds=N (write, inject and read rounds of the ram test),
// +max_cycles=N (watchdog: TEST FAILED and $fatal past N cycles).
// Parameters: those of jice_top (cfg/*.cfg); the widths of the configuration's arrays (the
// read reorder storage AXI_DATA_W + 2, the H powers, the companion FIFO, the output buffer
// and the context state words of jice_pkg) are among the widths.
// Time unit 1 ns (the runner's --timescale 1ns/1ps).
module tb_secded #(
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
  import tb_secded_pkg::*;

  // Widths: those of the SECDED code cells' specification and the configuration's own.
  localparam int unsigned N_W = 19;
  localparam int unsigned WIDTHS[N_W] = '{
      1,
      2,
      8,
      57,
      58,
      65,
      32,
      64,
      72,
      128,
      130,
      145,
      256,
      512,
      AXI_DATA_W + 2,
      GHASH_LANES * 128,
      jice_pkg::COMP_W,
      $bits(jice_pkg::obuf_t),
      $bits(jice_pkg::ctx_state_t)
  };

  logic                  clk;
  string                 test;
  logic        [    2:0] phases;
  int unsigned           words;
  int unsigned           pairs;
  int unsigned           rounds;
  logic                  ram_run;
  int unsigned           max_cycles;
  logic        [N_W-1:0] done;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;  // 500 MHz
  end

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("words=%d", words)) words = 8;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 2000;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 6;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1000000;
    ram_run = (test == "ram") || (test == "all");
    case (test)
      "encode": phases = 3'b001;
      "single": phases = 3'b010;
      "double": phases = 3'b100;
      "ram":    phases = 3'b000;
      "all":    phases = 3'b111;
      default: begin
        phases = 3'b000;
        $display("TEST FAILED: unknown test '%s'", test);
        $fatal(1, "unknown test");
      end
    endcase
    tb_report::info($sformatf("tb_secded: test %s, %0d widths", test, N_W));
    secded_spec_check::run();
  end

  jice_unit_watchdog u_wd (
      .clk_i       (clk),
      .max_cycles_i(max_cycles)
  );

  for (genvar k = 0; k < N_W; k++) begin : g_w
    tb_secded_width #(
        .DATA_W(WIDTHS[k])
    ) u_w (
        .clk_i   (clk),
        .phases_i(phases),
        .words_i (words),
        .pairs_i (pairs),
        .done_o  (done[k])
    );
  end

  // RAM wrappers with the ECC option: 1r1w and 1p, one and three code words, OUT_REG 0 and 1.
  localparam int unsigned N_RAM = 8;
  logic [N_RAM-1:0] ram_done;
  for (genvar k = 0; k < N_RAM; k++) begin : g_ram
    tb_secded_ram #(
        .WIDTH   ((k % 2 == 0) ? 64 : 130),
        .OUT_REG (((k / 2) % 2) == 1),
        .ONE_PORT((k / 4) == 1)
    ) u_ram (
        .clk_i   (clk),
        .run_i   (ram_run),
        .rounds_i(rounds),
        .done_o  (ram_done[k])
    );
  end

  always @(posedge clk) begin
    if (&done && &ram_done) begin
      if (phases[0]) begin
        tb_report::check(secded_vector_file::n_used() == secded_vector_file::width_q.size(),
                         $sformatf(
                         "vector file: %0d of %0d words compared",
                         secded_vector_file::n_used(),
                         secded_vector_file::width_q.size()
                         ));
        tb_report::check(secded_vector_file::n_used() > 0, "vector file: no word");
      end
      if (tb_report::n_errors == 0 && tb_report::n_checks > 0) begin
        tb_report::info($sformatf("tb_secded: %0d checks", tb_report::n_checks));
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors in %0d checks", tb_report::n_errors, tb_report::n_checks);
      end
      $finish;
    end
  end

endmodule : tb_secded
