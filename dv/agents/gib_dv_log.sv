// gib_dv_log: error and message log shared by every testbench class.
//
// Function: counts check failures, keeps the first failure text for the final
//   "TEST FAILED: <reason>" line, and stops printing after max_print failures so that a broken
//   run stays readable. Static members only: one log per simulation.
// Latency, handshakes: none.
class gib_dv_log;
  static int unsigned errors = 0;
  static int unsigned max_print = 20;
  static string first_error = "";
  static bit verbose = 1'b0;

  static function void error(string who, string msg);
    if (errors == 0) first_error = {who, ": ", msg};
    errors++;
    if (errors <= max_print) $display("[%0t] ERROR %s: %s", $time, who, msg);
  endfunction

  static function void info(string who, string msg);
    $display("[%0t] %s: %s", $time, who, msg);
  endfunction

  static function void debug(string who, string msg);
    if (verbose) $display("[%0t] %s: %s", $time, who, msg);
  endfunction
endclass
