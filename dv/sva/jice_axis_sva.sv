// jice_axis_sva: AXI4-Stream protocol assertions on one link of jice_top's inline port
//                (bound by jice_sva_bind.sv once for ingress, once for egress).
// Function: TVALID known out of reset; TVALID held and TDATA, TKEEP, TLAST, TUSER stable
//           until TREADY; TKEEP and TLAST known on a valid beat.
module jice_axis_sva #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned USER_W = 64
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                tvalid,
    input logic                tready,
    input logic [  DATA_W-1:0] tdata,
    input logic [DATA_W/8-1:0] tkeep,
    input logic                tlast,
    input logic [  USER_W-1:0] tuser
);
  `include "jice_assert.svh"

  `JICE_ASSERT_KNOWN(a_tvalid_known, tvalid)
  `JICE_ASSERT_HS(a_hs, tvalid, tready, {tdata, tkeep, tlast, tuser})
  `JICE_ASSERT(a_ctl_known, tvalid |-> !$isunknown({tkeep, tlast}))

endmodule : jice_axis_sva
