// jice_axis_sva: AXI4-Stream protocol assertions on one link of jice_top's inline port
//                (bound by jice_sva_bind.sv once for ingress, once for egress).
// Function: TVALID known out of reset; TVALID held and TDATA, TKEEP, TLAST, TUSER stable
//           until TREADY; TKEEP and TLAST known on a valid beat; TKEEP all ones before the
//           last beat and contiguous from lane 0 on the last beat (the specification's
//           "Stream formats"). LINK selects the rules of one side: LINK_INGRESS: the last
//           beat has at least one lane; LINK_EGRESS: the last beat may have none (a frame
//           with no byte), TUSER is zero on every beat but the last, and on the last beat
//           its reserved bits [TUSER_W-1:16] are zero (il_egress_t); LINK_ANY (default):
//           only the rules common to both.
module jice_axis_sva #(
    parameter int unsigned DATA_W = 128,
    parameter int unsigned USER_W = 96,
    parameter int unsigned LINK   = 0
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

  localparam int unsigned LINK_ANY = 0;
  localparam int unsigned LINK_INGRESS = 1;
  localparam int unsigned LINK_EGRESS = 2;
  localparam int unsigned KEEP_W = DATA_W / 8;
  localparam int unsigned EG_STATUS_CTX_W = 16;  // il_egress_t: status [7:0], context [15:8]

  // A contiguous TKEEP from lane 0 is 2^n - 1: adding one leaves no bit in common with it.
  logic [KEEP_W:0] keep_inc;
  logic            keep_contig;
  assign keep_inc    = {1'b0, tkeep} + 1'b1;
  assign keep_contig = (({1'b0, tkeep} & keep_inc) == '0);

  `JICE_ASSERT_KNOWN(a_tvalid_known, tvalid)
  `JICE_ASSERT_HS(a_hs, tvalid, tready, {tdata, tkeep, tlast, tuser})
  `JICE_ASSERT(a_ctl_known, tvalid |-> !$isunknown({tkeep, tlast}))
  `JICE_ASSERT(a_keep_full, tvalid && !tlast |-> (&tkeep))
  `JICE_ASSERT(a_keep_contig, tvalid && tlast |-> keep_contig)

  if (LINK == LINK_EGRESS) begin : g_egress
    `JICE_ASSERT(a_user_zero, tvalid && !tlast |-> (tuser == '0))
    `JICE_ASSERT(a_user_rsvd, tvalid && tlast |-> (tuser[USER_W-1:EG_STATUS_CTX_W] == '0))
  end
  if (LINK == LINK_INGRESS) begin : g_ingress
    `JICE_ASSERT(a_keep_last, tvalid && tlast |-> (|tkeep))
  end
  `JICE_STATIC_ASSERT(g_link_chk, LINK <= LINK_EGRESS, "LINK is 0, 1 or 2")
  `JICE_STATIC_ASSERT(g_user_chk, USER_W > EG_STATUS_CTX_W, "USER_W above 16")

endmodule : jice_axis_sva
