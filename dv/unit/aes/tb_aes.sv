// tb_aes: unit testbench of the AES unit jice_aes.
// Function: the bench plays the formatter's token arbiter (tokens with valid/ready) and the
//           route stage (takes every output), and checks every output block against the
//           reference model (jice_aes_ref::encrypt and decrypt_inv) or published FIPS-197
//           vectors, the inverse-cipher key of every forward cipher token (out_ikey_o, against
//           jice_aes_ref::inv_key), every companion field, the order, and the latency and
//           throughput of the specification. One test per run, chosen by +test=<name>: fips,
//           random, reset, fips_inv, random_inv, reset_inv (classes aes_test_*). Plusargs:
//           +tokens=N (random tokens per phase), +max_cycles=N (watchdog: TEST FAILED and
//           $fatal past N cycles).
// Parameters: those of jice_top (cfg/*.cfg); the unit takes UNROLLED = AES_UNROLLED, KS_MASK
//           = AES_KS_MASK and INV_EN = AES_INV_EN (1 in both shipped configurations). With
//           AES_INV_EN = 0 the inverse tests fail at their start and the others check the
//           forward cipher only.
// Time unit 1 ns (the runner's --timescale 1ns/1ps); 500 MHz clock.
module tb_aes #(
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
  import tb_aes_pkg::*;

  localparam bit UNROLLED = (AES_UNROLLED != 0);
  localparam logic [2:0] KS_MASK = AES_KS_MASK[2:0];
  localparam bit INV_EN = (AES_INV_EN != 0);

  logic        clk;
  int unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tb_aes_if u_if (.clk(clk));

  jice_aes #(
      .UNROLLED(UNROLLED),
      .KS_MASK (KS_MASK),
      .INV_EN  (INV_EN),
      .COMP_W  (COMP_W)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (u_if.rst_n),
      .in_valid_i   (u_if.in_valid),
      .in_ready_o   (u_if.in_ready),
      .in_cipher_i  (u_if.in_cipher),
      .in_inv_i     (u_if.in_inv),
      .in_block_i   (u_if.in_block),
      .in_key_i     (u_if.in_key),
      .in_key_size_i(u_if.in_key_size),
      .in_comp_i    (u_if.in_comp),
      .out_valid_o  (u_if.out_valid),
      .out_block_o  (u_if.out_block),
      .out_ikey_o   (u_if.out_ikey),
      .out_comp_o   (u_if.out_comp)
  );

  initial begin
    aes_cfg  cfg;
    aes_test t;
    cfg = new(UNROLLED, KS_MASK, INV_EN);
    max_cycles = cfg.max_cycles;
    case (cfg.test)
      "fips": begin
        aes_test_fips tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "random": begin
        aes_test_random tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "reset": begin
        aes_test_reset tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "fips_inv": begin
        aes_test_fips_inv tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "random_inv": begin
        aes_test_random_inv tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "reset_inv": begin
        aes_test_reset_inv tt;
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

endmodule : tb_aes
