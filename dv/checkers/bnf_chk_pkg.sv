// bnf_chk_pkg: failure reporting shared by the bound checkers.
//
// chk_fail() reports a checker failure with $error (so a simulation without an error limit stops
// with a non-zero exit status) and counts it, so that a testbench run with a raised
// +verilator+error+limit can print its own TEST FAILED line naming the first failure.
package bnf_chk_pkg;

  int unsigned chk_errors = 0;
  string chk_first_msg = "";

  function automatic void chk_fail(string msg);
    if (chk_errors == 0) begin
      chk_first_msg = msg;
    end
    chk_errors++;
    $error("checker: %s", msg);
  endfunction

endpackage
