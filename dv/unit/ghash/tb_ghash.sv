// tb_ghash: unit testbench of the GHASH unit jice_ghash.
// Function: the bench plays the route stage (gh_in_t tokens on in_i), the formatter (H-power
//           RAM writes, IV-hash requests), the H-power unit (side-port requests) and the tag
//           unit (collects the sums), and checks every sum, J0 and product against the
//           reference model (jice_ghash_ref, jice_gf128_ref) with the latencies and bounds of
//           the specification. One test per run, chosen by +test=<name>: basic, b2b,
//           ivh_side, reset (classes gh_test_*). Plusargs: +jobs=N (random jobs per phase),
//           +max_cycles=N (watchdog: TEST FAILED and $fatal past N cycles).
// Parameters: those of jice_top (cfg/*.cfg); the unit takes LANES = GHASH_LANES,
//           MUL_STAGES = GF_MUL_STAGES and NUM_SLOTS = JOB_SLOTS + INLINE_FRAMES.
// Time unit 1 ns (the runner's --timescale 1ns/1ps); 500 MHz clock.
module tb_ghash #(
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
  import tb_ghash_pkg::*;

  localparam int unsigned NUM_SLOTS = JOB_SLOTS + INLINE_FRAMES;

  logic        clk;
  int unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tb_ghash_if u_if (.clk(clk));

  jice_ghash #(
      .LANES     (GHASH_LANES),
      .MUL_STAGES(GF_MUL_STAGES),
      .NUM_SLOTS (NUM_SLOTS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (u_if.rst_n),
      .in_valid_i     (u_if.in_valid),
      .in_i           (u_if.in_tok),
      .hp_we_i        (u_if.hp_we),
      .hp_slot_i      (u_if.hp_slot),
      .hp_data_i      (u_if.hp_data),
      .ivh_valid_i    (u_if.ivh_valid),
      .ivh_ready_o    (u_if.ivh_ready),
      .ivh_slot_i     (u_if.ivh_slot),
      .ivh_data_i     (u_if.ivh_data),
      .ivh_last_i     (u_if.ivh_last),
      .ivh_done_o     (u_if.ivh_done),
      .ivh_j0_o       (u_if.ivh_j0),
      .mul_valid_i    (u_if.mul_valid),
      .mul_ready_o    (u_if.mul_ready),
      .mul_a_i        (u_if.mul_a),
      .mul_b_i        (u_if.mul_b),
      .mul_rsp_valid_o(u_if.mul_rsp_valid),
      .mul_rsp_o      (u_if.mul_rsp),
      .sum_valid_o    (u_if.sum_valid),
      .sum_o          (u_if.sum),
      .scrub_req_i    (1'b0),
      .scrub_done_o   ()
  );

  initial begin
    gh_cfg  cfg;
    gh_test t;
    cfg = new(GHASH_LANES, GF_MUL_STAGES, JOB_SLOTS, NUM_SLOTS);
    max_cycles = cfg.max_cycles;
    case (cfg.test)
      "basic": begin
        gh_test_basic tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "b2b": begin
        gh_test_b2b tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "ivh_side": begin
        gh_test_ivh_side tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "reset": begin
        gh_test_reset tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      default: begin
        $display("TEST FAILED: unknown test '%s'", cfg.test);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
    $finish;
  end

  // Cycle watchdog: TEST FAILED past +max_cycles cycles.
  jice_unit_watchdog u_watchdog (
      .clk_i       (clk),
      .max_cycles_i(max_cycles)
  );

endmodule : tb_ghash
