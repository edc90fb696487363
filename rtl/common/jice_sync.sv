// jice_sync: multi-flop synchronizer for a level signal entering the clk_i domain.
// Function: STAGES flip-flops in series, reset to 0. Every bit is synchronized on its own, so
//           a WIDTH above 1 is only for bits that are independent, Gray coded or held stable
//           while a synchronized control bit says so (as in jice_hs_cdc); never for a binary
//           count or a data word that changes while it is sampled.
// Latency:  STAGES clk_i cycles, plus up to one cycle of metastability resolution.
// Handshakes: none. The source must hold a level for longer than one clk_i period (plus the
//           setup and hold window) to be seen; a shorter pulse may be lost.
// Timing:   the first stage is the only flop with an asynchronous input; synthesis keeps the
//           chain in one place (set_max_delay or a synchronizer cell in the flow settings).
`include "jice_assert.svh"

module jice_sync #(
    parameter int unsigned WIDTH  = 1,
    parameter int unsigned STAGES = 2
) (
    // Destination clock and reset
    input  logic             clk_i,
    input  logic             rst_ni,
    // Asynchronous input and its synchronized copy
    input  logic [WIDTH-1:0] d_i,
    output logic [WIDTH-1:0] q_o
);

  `JICE_STATIC_ASSERT(g_width_chk, WIDTH >= 1, "jice_sync: WIDTH must be at least 1")
  `JICE_STATIC_ASSERT(g_stages_chk, STAGES >= 2, "jice_sync: STAGES must be at least 2")

  logic [WIDTH-1:0] sync_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < STAGES; s++) begin
        sync_q[s] <= '0;
      end
    end else begin
      sync_q[0] <= d_i;
      for (int unsigned s = 1; s < STAGES; s++) begin
        sync_q[s] <= sync_q[s-1];
      end
    end
  end

  assign q_o = sync_q[STAGES-1];

  // The last stage never shows X out of reset (the input domain drives a known level).
  `JICE_ASSERT_KNOWN(q_known_a, q_o)

endmodule : jice_sync
