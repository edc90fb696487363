// jice_fmt_gap: GHASH spacing tracker of one channel of the token stream.
// Function: counts the tokens issued (any kind, either channel) since the last token of the
//           channel's previous job (count a) and since the last token of the job before it
//           (count b), both saturating at GAP. On the channel's last token b takes a + 1 and
//           a restarts at 0; every other issued token increments both. gap_ok_o: at least
//           GAP tokens lie between the last token of job k and now, so the first GHASH-bound
//           token of job k+2 may be issued. Out of reset both counts are saturated.
// Latency:  gap_ok_o is a function of the count registers only.
// Handshakes: none; issue_i marks a token loaded into the formatter's output register.
`include "jice_assert.svh"

module jice_fmt_gap #(
    parameter int unsigned GAP = jice_pkg::GH_JOB_GAP
) (
    input  logic clk_i,
    input  logic rst_ni,
    // issued token of the stream
    input  logic issue_i,  // a token is issued this cycle
    input  logic last_i,   // it is the last token of a job of this channel
    input  logic first_i,  // it is the first GHASH-bound token of a job of this channel
    // the spacing rule allows a first token of this channel now
    output logic gap_ok_o
);

  `JICE_STATIC_ASSERT(g_gap_chk, GAP >= 1, "jice_fmt_gap: GAP must be at least 1")

  localparam int unsigned CW = $clog2(GAP + 1);
  localparam logic [CW-1:0] COUNT_SAT = CW'(GAP);

  logic [CW-1:0] cnt_a_q;
  logic [CW-1:0] cnt_a_d;
  logic [CW-1:0] cnt_b_q;
  logic [CW-1:0] cnt_b_d;
  logic [CW-1:0] cnt_a_inc;
  logic [CW-1:0] cnt_b_inc;

  assign cnt_a_inc = (cnt_a_q == COUNT_SAT) ? COUNT_SAT : cnt_a_q + 1'b1;
  assign cnt_b_inc = (cnt_b_q == COUNT_SAT) ? COUNT_SAT : cnt_b_q + 1'b1;

  always_comb begin
    cnt_a_d = cnt_a_q;
    cnt_b_d = cnt_b_q;
    if (issue_i && last_i) begin
      cnt_a_d = '0;
      cnt_b_d = cnt_a_inc;
    end else if (issue_i) begin
      cnt_a_d = cnt_a_inc;
      cnt_b_d = cnt_b_inc;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_a_q <= COUNT_SAT;
      cnt_b_q <= COUNT_SAT;
    end else begin
      cnt_a_q <= cnt_a_d;
      cnt_b_q <= cnt_b_d;
    end
  end

  assign gap_ok_o = (cnt_b_q == COUNT_SAT);

  // Signals that only the assertions read.
  logic unused_chk;
  assign unused_chk = first_i;

  `JICE_ASSERT_KNOWN(issue_known_a, issue_i)
  `JICE_ASSERT(count_range_a, (cnt_a_q <= COUNT_SAT) && (cnt_b_q <= COUNT_SAT))
  // Since the older job ended at least as many tokens were issued as since the newer one.
  `JICE_ASSERT(count_order_a, cnt_b_q >= cnt_a_q)
  // The rule on the issued stream: no first token of this channel before the gap is met.
  `JICE_ASSERT(gap_kept_a, issue_i && first_i |-> gap_ok_o)

endmodule : jice_fmt_gap
