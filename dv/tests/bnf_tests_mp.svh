// bnf_tests_mp: the top-level tests of multi-plane operations, cache-read chains and program
// throughput, one per file, and their selection by name (+TEST=); included by bnf_tests_pkg.

`include "bnf_test_mp_base.sv"
`include "bnf_test_multiplane_program.sv"
`include "bnf_test_multiplane_read.sv"
`include "bnf_test_mp_read_giveback.sv"
`include "bnf_test_multiplane_erase.sv"
`include "bnf_test_cache_read.sv"
`include "bnf_test_cache_read_timeout.sv"
`include "bnf_prog_gap_mon.sv"
`include "bnf_test_program_throughput.sv"

// The test named name, or null.
function automatic bnf_test_base bnf_test_create_mp(string name, bnf_env env);
  case (name)
    "multiplane_program": begin
      bnf_test_multiplane_program t = new(env);
      return t;
    end
    "multiplane_read": begin
      bnf_test_multiplane_read t = new(env);
      return t;
    end
    "mp_read_giveback": begin
      bnf_test_mp_read_giveback t = new(env);
      return t;
    end
    "multiplane_erase": begin
      bnf_test_multiplane_erase t = new(env);
      return t;
    end
    "cache_read": begin
      bnf_test_cache_read t = new(env);
      return t;
    end
    "cache_read_timeout": begin
      bnf_test_cache_read_timeout t = new(env);
      return t;
    end
    "program_throughput": begin
      bnf_test_program_throughput t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
