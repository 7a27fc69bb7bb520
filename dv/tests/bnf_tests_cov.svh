// bnf_tests_cov: the top-level tests written for the covergroup bins that no other test aims
// at (Test plan page, "Code coverage"), one per file, and their selection by name (+TEST=);
// included by bnf_tests_pkg.

`include "bnf_test_ring_matrix.sv"
`include "bnf_test_tier_code.sv"

// The test named name, or null.
function automatic bnf_test_base bnf_test_create_cov(string name, bnf_env env);
  case (name)
    "ring_matrix": begin
      bnf_test_ring_matrix t = new(env);
      return t;
    end
    "tier_code": begin
      bnf_test_tier_code t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
