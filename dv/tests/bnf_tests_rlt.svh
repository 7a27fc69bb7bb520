// bnf_tests_rlt: the read-level tracking top-level tests, one per file, and their selection by
// name (+TEST=); included at the end of bnf_tests_pkg.

`include "bnf_test_rlt_base.sv"
`include "bnf_test_read_level_retry.sv"
`include "bnf_test_read_level_track.sv"
`include "bnf_test_read_level_sweep_base.sv"
`include "bnf_test_read_level_sweep.sv"
`include "bnf_test_read_level_sweep_err.sv"
`include "bnf_test_read_level_sweep_smoke.sv"

// The read-level tracking test named name, or null.
function automatic bnf_test_base bnf_test_create_rlt(string name, bnf_env env);
  case (name)
    "read_level_retry": begin
      bnf_test_read_level_retry t = new(env);
      return t;
    end
    "read_level_track": begin
      bnf_test_read_level_track t = new(env);
      return t;
    end
    "read_level_sweep": begin
      bnf_test_read_level_sweep t = new(env);
      return t;
    end
    "read_level_sweep_err": begin
      bnf_test_read_level_sweep_err t = new(env);
      return t;
    end
    "read_level_sweep_smoke": begin
      bnf_test_read_level_sweep_smoke t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
