// jice_apb_sva: APB4 protocol assertions on jice_top's register port (bound by
//               jice_sva_bind.sv), pclk domain.
// Function: master side (the bench): PENABLE only with PSEL and only after a setup cycle;
//           address, direction, write data and strobes stable through the access phase;
//           PENABLE low after the completing cycle. Slave side (the engine): PREADY and
//           PSLVERR known in the access phase, PRDATA known on a completed read without
//           error, and every access phase completed within MAX_WAIT pclk cycles.
module jice_apb_sva #(
    parameter int unsigned MAX_WAIT = 1000
) (
    input logic        pclk_i,
    input logic        presetn_i,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);
  `include "jice_assert.svh"

  logic access;
  logic [10:0] wait_cnt;
  assign access = psel && penable;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) wait_cnt <= '0;
    else if (access && !pready) wait_cnt <= wait_cnt + 11'd1;
    else wait_cnt <= '0;
  end

  `JICE_ASSERT(a_penable_psel, penable |-> psel, pclk_i, presetn_i)
  `JICE_ASSERT(a_setup_first, $rose(penable) |-> $past(psel && !penable), pclk_i, presetn_i)
  `JICE_ASSERT(a_hold, access && !pready |=> access && $stable({pwrite, paddr, pwdata, pstrb}),
               pclk_i, presetn_i)
  `JICE_ASSERT(a_end, access && pready |=> !penable, pclk_i, presetn_i)
  `JICE_ASSERT(a_ready_known, access |-> !$isunknown(pready), pclk_i, presetn_i)
  `JICE_ASSERT(a_err_known, access && pready |-> !$isunknown(pslverr), pclk_i, presetn_i)
  `JICE_ASSERT(a_rdata_known, access && pready && !pwrite && !pslverr |-> !$isunknown(prdata),
               pclk_i, presetn_i)
  `JICE_ASSERT(a_wait_bound, wait_cnt < 11'(MAX_WAIT), pclk_i, presetn_i)

endmodule : jice_apb_sva
