// jice_clk_gate: integrated clock gate wrapper.
// Function: clk_o = clk_i while the enable is on. The enable (en_i OR test_en_i) is held in a
//           latch that is transparent while clk_i is low, so a change of en_i during the high
//           phase never cuts or stretches a pulse. test_en_i forces the clock on for scan.
//           With JICE_ASAP7 defined the ASAP7 integrated clock gate cell is instantiated;
//           otherwise a behavioral latch and AND model the same cell (the only latch in the
//           RTL, waived in the elaboration check). No module instantiates this wrapper.
// Latency:  none: an en_i change that meets setup to the rising edge of clk_i takes effect
//           on that edge's pulse.
// Handshakes: none. en_i comes from a flop of the clk_i domain.
`include "jice_assert.svh"

module jice_clk_gate (
    // Free-running clock
    input  logic clk_i,
    // Clock enable, sampled through the latch
    input  logic en_i,
    // Scan test mode: clock always on
    input  logic test_en_i,
    // Gated clock
    output logic clk_o
);

`ifdef JICE_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );
`else
  logic en_latch;

  always_latch begin
    if (!clk_i) begin
      en_latch = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && en_latch;
`endif

  // test_en_i is a static pin and never unknown, reset or not.
  `JICE_ASSERT_KNOWN(test_en_known_a, test_en_i, clk_i, 1'b1)

endmodule : jice_clk_gate
