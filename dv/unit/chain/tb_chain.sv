// tb_chain: unit testbench of the chain unit jice_fmt_chain (key import: KW and KWP unwrap).
// Function: the bench plays the look-aside token generator, the token arbiter, the AES and
//           route stage, the read DMA's chain path, the key-load sequencer, the zeroize kill
//           and the write DMA around the unit, and checks the unit's ports against the
//           specification ("Chain unit and return path") with expected values from the
//           reference model (jice_aes_ref, jice_keywrap_ref) and the bench's indexed unwrap.
//           One test per run, chosen by +test=<name>: import, fail, err, stall, reset,
//           and the XTS chain tests xts, xts_rel, xts_carry, xts_cts (classes
//           chain_test_*; the XTS ones need XTS_EN = 1). Plusargs: +imports=N, +max_cycles=N (watchdog: TEST
//           FAILED and $fatal past N cycles), +xts_usage=0|1, ready rates (chain_cfg).
// Parameters: those of jice_top (cfg/*.cfg); the unit takes CHAINS, KWRAP_EN and XTS_EN
//           (1 where the configuration has XTS); XTS_EN also sets the default of
//           +xts_usage. The XTS ports (xopen, xtw, xrel) are driven idle by the import
//           tests; the CMAC port of the unit is not part of this bench.
// Time unit 1 ns (the runner's --timescale 1ns/1ps); 500 MHz clock.
module tb_chain #(
    parameter int unsigned AXI_DATA_W         = 128,
    parameter int unsigned AXI_ADDR_W         = 40,
    parameter int unsigned AXI_ID_W           = 4,
    parameter int unsigned STRM_DATA_W        = 128,
    parameter int unsigned AES_UNROLLED       = 1,
    parameter int unsigned AES_KS_MASK        = 7,
    parameter int unsigned AES_INV_EN         = 1,
    parameter int unsigned KWRAP_EN           = 1,
    parameter int unsigned CMAC_EN            = 1,
    parameter int unsigned CHAINS             = 16,
    parameter int unsigned XTS_EN             = 0,
    parameter int unsigned GHASH_LANES        = 4,
    parameter int unsigned GF_MUL_STAGES      = 2,
    parameter int unsigned NUM_CTX            = 256,
    parameter int unsigned NUM_QUEUES         = 8,
    parameter int unsigned RD_MAX_OUTSTANDING = 16,
    parameter int unsigned JOB_SLOTS          = 16,
    parameter int unsigned INLINE_FRAMES      = 8
);
  import tb_chain_pkg::*;

  logic        clk;
  int unsigned max_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  tb_chain_if u_if (.clk(clk));

  jice_fmt_chain #(
      .CHAINS  (CHAINS),
      .KWRAP_EN(KWRAP_EN != 0),
      .XTS_EN  (XTS_EN != 0)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (u_if.rst_n),
      .copen_ready_o   (u_if.copen_ready),
      .copen_chain_o   (u_if.copen_chain),
      .copen_valid_i   (u_if.copen_valid),
      .copen_i         (u_if.copen),
      .imp_nochain_i   (u_if.imp_nochain),
      .abort_slot_i    (u_if.abort_slot),
      .cand_valid_o    (u_if.cand_valid),
      .cand_ready_i    (u_if.cand_ready_eff),
      .cand_o          (u_if.cand),
      .ret_valid_i     (u_if.ret_valid),
      .ret_i           (u_if.ret),
      .crd_req_valid_o (u_if.crd_req_valid),
      .crd_req_ready_i (u_if.crd_req_ready),
      .crd_req_o       (u_if.crd_req),
      .crd_valid_i     (u_if.crd_valid),
      .crd_i           (u_if.crd),
      .imp_res_valid_o (u_if.imp_res_valid),
      .imp_res_ready_i (u_if.imp_res_ready),
      .imp_res_o       (u_if.imp_res),
      .imp_done_i      (u_if.imp_done),
      .imp_refused_i   (u_if.imp_refused),
      .kill_valid_i    (u_if.kill_valid),
      .kill_all_i      (u_if.kill_all),
      .kill_ctx_i      (u_if.kill_ctx),
      .det_seen_i      (u_if.det_seen),
      .cres_valid_o    (u_if.cres_valid),
      .cres_ready_i    (u_if.cres_ready),
      .cres_o          (u_if.cres),
      // the CMAC port to the tag unit: the bench runs imports only, which never drive it
      .cmac_set_valid_o(),
      .cmac_set_o      (),
      // XTS: open from the J0 stage, tweak buffers, release (idle unless an XTS test runs)
      .xopen_ready_o   (u_if.xopen_ready),
      .xopen_chain_o   (u_if.xopen_chain),
      .xopen_buf_o     (u_if.xopen_buf),
      .xopen_valid_i   (u_if.xopen_valid),
      .xopen_i         (u_if.xopen),
      .xtw_valid_o     (u_if.xtw_valid),
      .xtw_o           (u_if.xtw),
      .xtw_pop_i       (u_if.xtw_pop),
      .xrel_valid_i    (u_if.xrel_valid),
      .xrel_buf_i      (u_if.xrel_buf)
  );

  initial begin
    chain_cfg cfg;
    int unsigned gate;
    cfg = new(CHAINS, AES_UNROLLED != 0, AES_KS_MASK[2:0], NUM_CTX, JOB_SLOTS, XTS_EN != 0);
    max_cycles = cfg.max_cycles;
    if (!$value$plusargs("cand_ready_gated=%d", gate)) gate = 0;
    u_if.cand_gate = (gate != 0);
    if (cfg.test.substr(0, 2) == "xts") begin
      chain_xts_test xt;
      if (XTS_EN == 0) begin
        $display("TEST FAILED: XTS_EN is 0 in this configuration: no XTS chain to test");
        $fatal(1, "XTS_EN = 0");
      end
      case (cfg.test)
        "xts": begin
          chain_test_xts tt;
          tt = new(cfg, u_if);
          xt = tt;
        end
        "xts_rel": begin
          chain_test_xts_rel tt;
          tt = new(cfg, u_if);
          xt = tt;
        end
        "xts_carry": begin
          chain_test_xts_carry tt;
          tt = new(cfg, u_if);
          xt = tt;
        end
        "xts_cts": begin
          chain_test_xts_cts tt;
          tt = new(cfg, u_if);
          xt = tt;
        end
        default: begin
          $display("TEST FAILED: unknown test '%s'", cfg.test);
          $fatal(1, "unknown test");
        end
      endcase
      xt.run();
    end else begin
      run_import_test(cfg);
    end
    $finish;
  end

  // The key import tests (KWRAP_EN = 1).
  task automatic run_import_test(chain_cfg cfg);
    chain_test t;
    if (KWRAP_EN == 0) begin
      $display("TEST FAILED: KWRAP_EN is 0 in this configuration: no key import to test");
      $fatal(1, "KWRAP_EN = 0");
    end
    case (cfg.test)
      "import": begin
        chain_test_import tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "fail": begin
        chain_test_fail tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "err": begin
        chain_test_err tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "stall": begin
        chain_test_stall tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      "reset": begin
        chain_test_reset tt;
        tt = new(cfg, u_if);
        t  = tt;
      end
      default: begin
        $display("TEST FAILED: unknown test '%s'", cfg.test);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
  endtask

  // Cycle watchdog: TEST FAILED past +max_cycles cycles.
  jice_unit_watchdog u_watchdog (
      .clk_i       (clk),
      .max_cycles_i(max_cycles)
  );

endmodule : tb_chain
