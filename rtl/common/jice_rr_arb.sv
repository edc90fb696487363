// jice_rr_arb: round-robin arbiter with a registered grant.
// Function: jice_wrr_arb with every weight 1: gnt_o is a register, loaded each cycle with the
//           first requester of req_i at or after the priority pointer (wrapping around).
//           take_i consumes the current grant and moves the pointer past gnt_idx_o; the grant
//           loaded at the end of that cycle already uses the moved pointer, so a requester
//           that keeps requesting is granted again only after every other requester has had
//           a turn. Without take_i the pointer stays and the grant may change.
// Latency:  a request is visible in gnt_o one cycle after it is raised.
// Handshakes: take_i may be asserted only in a cycle where gnt_valid_o is high and the granted
//           requester still requests (req_i[gnt_idx_o] high). A request may fall at any time;
//           a grant to a request that has fallen is simply not taken.
// Fairness: a requester whose request stays high sees at most N-1 takes of other requesters
//           before its own (the weighted bound with every weight 1); the assertions are those
//           of jice_wrr_arb.
`include "jice_assert.svh"

module jice_rr_arb #(
    parameter  int unsigned N  = 4,
    localparam int unsigned IW = (N > 1) ? $clog2(N) : 1
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Requests
    input  logic [ N-1:0] req_i,
    // Consume the current grant
    input  logic          take_i,
    // Registered grant: one-hot, its index, and any-grant flag
    output logic [ N-1:0] gnt_o,
    output logic [IW-1:0] gnt_idx_o,
    output logic          gnt_valid_o
);

  `JICE_STATIC_ASSERT(g_n_chk, N >= 1, "jice_rr_arb: N must be at least 1")

  // A one-bit weight of 1: every take ends its run, so the pointer always moves past the
  // grant, and the run counter and pointer holder of the weighted arbiter stay zero.
  localparam int unsigned RR_WEIGHT_W = 1;
  localparam logic [N-1:0][RR_WEIGHT_W-1:0] RR_WEIGHTS = '1;

  jice_wrr_arb #(
      .N       (N),
      .WEIGHT_W(RR_WEIGHT_W)
  ) u_wrr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .weight_i   (RR_WEIGHTS),
      .take_i     (take_i),
      .gnt_o      (gnt_o),
      .gnt_idx_o  (gnt_idx_o),
      .gnt_valid_o(gnt_valid_o)
  );

  // take_i only for a valid grant whose requester still requests (also checked inside).
  `JICE_ASSERT(take_valid_a, take_i |-> gnt_valid_o && ((gnt_o & req_i) != '0))

endmodule : jice_rr_arb
