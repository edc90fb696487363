// jice_tb_key_scan_imp: reads the storage of jice_top added with key import that can hold
//                       key-derived bits, for jice_key_scan (as jice_tb_key_scan does).
// Function: on each new scan request of jice_tb_pkg::jice_key_scan, hands every word of
//           these structures to jice_key_scan::look(), through hierarchical references
//           into tb_top.u_dut (no port or switch of the design):
//             ctx    the inverse-cipher key array and its output register, the formatter
//                    response register's inverse-cipher key, the H-power unit's
//                    inverse-cipher key register (the command key and salt registers,
//                    which an import's install also loads, are read by jice_tb_key_scan);
//             route  the inverse-cipher key register of the HKEY pass;
//             chain  the chain key and value arrays, the R array, the return register and
//                    the import attribute register and the A register of the chain unit.
//           Names follow "Context store, key-load port and H-power unit" ("Inverse-cipher
//           key", the key-material rows) and "Chain unit and return path" ("Chain table").
// Timing: scans at the first core clock edge after the request; the engine should be idle.
module jice_tb_key_scan_imp (
    input logic clk_i
);
  import jice_tb_pkg::jice_key_scan;

  localparam int unsigned SW = jice_key_scan::MAX_W;

  `define JICE_SCAN(NAME, EXPR) jice_key_scan::look(NAME, SW'(EXPR), $bits(EXPR))

  int unsigned seen = 0;

  always @(posedge clk_i) begin
    if (jice_key_scan::req_cnt != seen) begin
      seen = jice_key_scan::req_cnt;
      // Context store
      for (int i = 0; i < $size(tb_top.u_dut.u_ctx.u_store.u_ikey_ram.g_flop.mem_q); i++) begin
        `JICE_SCAN($sformatf("ctx.ikey_ram[%0d]", i),
                   tb_top.u_dut.u_ctx.u_store.u_ikey_ram.g_flop.mem_q[i]);
      end
      `JICE_SCAN("ctx.ikey_ram.rdata_q", tb_top.u_dut.u_ctx.u_store.u_ikey_ram.g_flop.rdata_q);
      `JICE_SCAN("ctx.store.rsp_ikey_q", tb_top.u_dut.u_ctx.u_store.rsp_ikey_q);
      `JICE_SCAN("ctx.hpow.ikey_q", tb_top.u_dut.u_ctx.u_hpow.ikey_q);
      // Route stage
      `JICE_SCAN("route.h_ikey_q", tb_top.u_dut.u_route.h_ikey_q);
      // Chain unit
      for (int c = 0; c < $size(tb_top.u_dut.u_fmt.g_chain.u_chain.ckey_q); c++) begin
        `JICE_SCAN($sformatf("chain.ckey_q[%0d]", c), tb_top.u_dut.u_fmt.g_chain.u_chain.ckey_q[c]);
        `JICE_SCAN($sformatf("chain.cval_q[%0d]", c), tb_top.u_dut.u_fmt.g_chain.u_chain.cval_q[c]);
      end
      for (int i = 0; i < $size(tb_top.u_dut.u_fmt.g_chain.u_chain.g_kw.u_kw.kw_r_q); i++) begin
        `JICE_SCAN($sformatf("chain.kw_r_q[%0d]", i),
                   tb_top.u_dut.u_fmt.g_chain.u_chain.g_kw.u_kw.kw_r_q[i]);
      end
      `JICE_SCAN("chain.rret_q", tb_top.u_dut.u_fmt.g_chain.u_chain.rret_q);
      `JICE_SCAN("chain.kw_attr_q", tb_top.u_dut.u_fmt.g_chain.u_chain.g_kw.u_kw.kw_attr_q);
      `JICE_SCAN("chain.kw_a_q", tb_top.u_dut.u_fmt.g_chain.u_chain.g_kw.u_kw.kw_a_q);
    end
  end

  `undef JICE_SCAN

endmodule : jice_tb_key_scan_imp
