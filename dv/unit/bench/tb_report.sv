// tb_report: error counting and messages of the AES and GHASH unit testbenches.
// Every check of a bench reports through check() or error(); a run with an error ends in
// TEST FAILED. After max_errors errors the run stops at once with TEST FAILED and $fatal.
// Included into each bench's package, so every bench has its own counters.
class tb_report;

  static int unsigned n_errors   = 0;
  static int unsigned n_checks   = 0;
  static int unsigned max_errors = 20;

  static function void check(bit ok, string msg);
    n_checks++;
    if (!ok) error(msg);
  endfunction

  static function void error(string msg);
    n_errors++;
    $display("[%0t] ERROR: %s", $time, msg);
    if (n_errors >= max_errors) begin
      $display("TEST FAILED: %0d errors, stopping", n_errors);
      $fatal(1, "too many errors");
    end
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

endclass : tb_report
