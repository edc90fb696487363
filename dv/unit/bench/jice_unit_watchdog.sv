// jice_unit_watchdog: cycle watchdog of the AES and GHASH unit testbenches.
// Counts rising edges of clk_i; past max_cycles_i cycles (0: no limit) the run ends with
// TEST FAILED and $fatal. max_cycles_i may be set after time 0 (the bench reads it from
// its plusargs); the count starts at time 0.
module jice_unit_watchdog (
    input logic        clk_i,
    input int unsigned max_cycles_i
);
  longint n_cycles = 0;

  always @(posedge clk_i) begin
    n_cycles <= n_cycles + 1;
    if ((max_cycles_i != 0) && (n_cycles >= longint'(max_cycles_i))) begin
      $display("TEST FAILED: watchdog, not finished after %0d cycles", max_cycles_i);
      $fatal(1, "watchdog");
    end
  end

endmodule : jice_unit_watchdog
