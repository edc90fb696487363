// jice_tb_log: error count and messages of the top-level bench.
// Function: every check of the bench reports a failure through error(); the count decides
//           TEST PASSED or TEST FAILED at the end of the test. The first message is kept for
//           the closing line; at most max_print messages are printed.
class jice_tb_log;

  static int unsigned errors = 0;
  static int unsigned max_print = 40;
  static int unsigned verbosity = 0;
  static string first_error = "";

  static function void error(string msg);
    errors++;
    if (first_error == "") first_error = msg;
    if (errors <= max_print) $display("[%0t] ERROR: %s", $time, msg);
    if (errors == max_print + 1) $display("[%0t] ERROR: further messages not printed", $time);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  static function void debug(int unsigned level, string msg);
    if (verbosity >= level) $display("[%0t] %s", $time, msg);
  endfunction

  // Checks cond; reports msg when it is false. Returns cond.
  static function bit check(bit cond, string msg);
    if (!cond) error(msg);
    return cond;
  endfunction

endclass : jice_tb_log
