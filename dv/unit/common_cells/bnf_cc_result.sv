// bnf_cc_result: pass/fail bookkeeping of the common-cell unit tests.
//
// fail() records an error (the first message is kept); finish() prints the single result line,
// counting the bound checkers' failures too, and ends the simulation (non-zero exit on failure).
class bnf_cc_result;
  static int unsigned errors = 0;
  static string first_msg = "";

  static function void fail(string msg);
    if (errors == 0) begin
      first_msg = msg;
    end
    errors++;
    $display("[%0t] error: %s", $time, msg);
  endfunction

  static function void finish(string name);
    if (errors == 0 && bnf_chk_pkg::chk_errors != 0) begin
      fail(bnf_chk_pkg::chk_first_msg);
    end
    if (errors == 0) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", name, first_msg);
      $fatal(1);
    end
  endfunction
endclass
