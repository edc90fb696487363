// jice_credit: credit counter for flow control toward a buffer of MAX entries.
// Function: count_o credits are available; it starts at MAX out of reset. take_i spends one
//           credit (a word is sent toward the buffer), give_i returns one (a word left the
//           buffer); both in one cycle leave the count unchanged.
// Latency:  a credit returned by give_i can be spent from the next cycle; avail_o depends only
//           on the count register (no path from give_i or take_i to avail_o).
// Handshakes: take_i only while avail_o is high; give_i only for a credit that was taken
//           (never above MAX).
`include "jice_assert.svh"

module jice_credit #(
    parameter  int unsigned MAX = 4,
    localparam int unsigned CW  = $clog2(MAX + 1)
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    // Spend one credit
    input  logic          take_i,
    // Return one credit
    input  logic          give_i,
    // A credit is available; credits available
    output logic          avail_o,
    output logic [CW-1:0] count_o
);

  `JICE_STATIC_ASSERT(g_max_chk, MAX >= 1, "jice_credit: MAX must be at least 1")

  localparam logic [CW-1:0] COUNT_MAX = CW'(MAX);

  logic [CW-1:0] count_q;
  logic [CW-1:0] count_d;

  always_comb begin
    count_d = count_q;
    if (take_i && !give_i) begin
      count_d = count_q - 1'b1;
    end else if (give_i && !take_i) begin
      count_d = count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= COUNT_MAX;
    end else begin
      count_q <= count_d;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

  `JICE_ASSERT_KNOWN(take_known_a, take_i)
  `JICE_ASSERT_KNOWN(give_known_a, give_i)
  // No underflow: a credit is spent only when one is available.
  `JICE_ASSERT(no_underflow_a, take_i |-> avail_o)
  // No overflow: a credit is returned only below MAX (or with a take in the same cycle).
  `JICE_ASSERT(no_overflow_a, give_i && !take_i |-> count_q != COUNT_MAX)
  `JICE_ASSERT(count_max_a, int'(count_q) <= MAX)
  `JICE_ASSERT(avail_a, avail_o == (count_q != '0))
`ifndef SYNTHESIS
  // The count starts at MAX: checked in the first cycle out of reset.
  logic started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end
  `JICE_ASSERT(count_start_a, !started_q |-> (count_q == COUNT_MAX))
  // The count follows takes and returns: last count less the take plus the return.
  logic [CW-1:0] count_plus;
  assign count_plus = count_q - CW'(take_i) + CW'(give_i);
  `JICE_ASSERT(count_track_a, 1'b1 |=> count_q == $past(count_plus))
`endif

endmodule : jice_credit
