// jice_apb_sva: APB4 protocol assertions on jice_top's register port (bound by
//               jice_sva_bind.sv), pclk domain.
// Function: master side (the bench), the APB4 transfer rules: PSEL and PENABLE known;
//           PENABLE only with PSEL and only after a setup cycle; a setup cycle always
//           followed by the access phase with address, direction, write data and strobes
//           unchanged, and those stable through the access phase; PENABLE low after the
//           completing cycle; PSTRB zero on reads; address and direction known in a transfer,
//           write data and strobes known on a write. Slave side (the engine): PREADY known in
//           the access phase and high only there ("APB4 register file", APB side: PREADY high
//           for the one completing cycle), PSLVERR known when PREADY completes a transfer,
//           PRDATA known on a completed read without error, every access phase completed
//           within MAX_WAIT pclk cycles.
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

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 1) + 1;

  logic              access;
  logic              setup;
  logic [WAIT_W-1:0] wait_cnt;
  assign access = psel && penable;
  assign setup  = psel && !penable;

  always_ff @(posedge pclk_i or negedge presetn_i) begin
    if (!presetn_i) wait_cnt <= '0;
    else if (access && !pready) wait_cnt <= wait_cnt + WAIT_W'(1);
    else wait_cnt <= '0;
  end

  `JICE_ASSERT_KNOWN(a_ctl_known, {psel, penable}, pclk_i, presetn_i)
  `JICE_ASSERT(a_penable_psel, penable |-> psel, pclk_i, presetn_i)
  `JICE_ASSERT(a_setup_first, $rose(penable) |-> $past(setup), pclk_i, presetn_i)
  `JICE_ASSERT(a_setup_access, setup |=> access, pclk_i, presetn_i)
  `JICE_ASSERT(a_setup_stable, setup |=> $stable({pwrite, paddr, pwdata, pstrb}), pclk_i, presetn_i)
  `JICE_ASSERT(a_hold, access && !pready |=> access && $stable({pwrite, paddr, pwdata, pstrb}),
               pclk_i, presetn_i)
  `JICE_ASSERT(a_end, access && pready |=> !penable, pclk_i, presetn_i)
  `JICE_ASSERT(a_read_strb, psel && !pwrite |-> pstrb == 4'b0000, pclk_i, presetn_i)
  `JICE_ASSERT(a_addr_known, psel |-> !$isunknown({pwrite, paddr}), pclk_i, presetn_i)
  `JICE_ASSERT(a_wdata_known, psel && pwrite |-> !$isunknown({pwdata, pstrb}), pclk_i, presetn_i)
  `JICE_ASSERT(a_ready_known, access |-> !$isunknown(pready), pclk_i, presetn_i)
  `JICE_ASSERT(a_ready_access, pready |-> access, pclk_i, presetn_i)
  `JICE_ASSERT(a_err_known, access && pready |-> !$isunknown(pslverr), pclk_i, presetn_i)
  `JICE_ASSERT(a_rdata_known, access && pready && !pwrite && !pslverr |-> !$isunknown(prdata),
               pclk_i, presetn_i)
  `JICE_ASSERT(a_wait_bound, wait_cnt < WAIT_W'(MAX_WAIT), pclk_i, presetn_i)

endmodule : jice_apb_sva
