// ICGx1_ASAP7_75t_R: simulation model of the ASAP7 integrated clock gate cell of this name.
// Function: the cell's Liberty function: a latch IQ, transparent while CLK is low, holds
//           ENA OR SE; GCLK = CLK AND IQ. Port names are those of the cell. Simulation only;
//           synthesis maps the cell from the platform library.
// Latency:  none.
// Handshakes: none.
`include "jice_assert.svh"

module ICGx1_ASAP7_75t_R (
    input  logic CLK,
    input  logic ENA,
    input  logic SE,
    output logic GCLK
);

  logic iq;

  always_latch begin
    if (!CLK) begin
      iq = ENA || SE;
    end
  end

  assign GCLK = CLK && iq;

  `JICE_ASSERT_KNOWN(se_known_a, SE, CLK, 1'b1)

endmodule : ICGx1_ASAP7_75t_R
