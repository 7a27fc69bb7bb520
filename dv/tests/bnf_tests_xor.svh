// bnf_tests_xor: the top-level tests of the cross-die XOR parity engine (the Cross-die XOR
// parity page), one per file, and their selection by name (+TEST=); included by bnf_tests_pkg
// after bnf_tests_mp (xor_prog_throughput extends program_throughput).

`include "bnf_test_xor_base.sv"
`include "bnf_test_xor_stripe.sv"
`include "bnf_test_xor_double_fail.sv"
`include "bnf_test_xor_incomplete.sv"
`include "bnf_test_xor_abort.sv"
`include "bnf_test_xor_reset.sv"
`include "bnf_test_xor_rebuild_tags.sv"
`include "bnf_test_xor_mix.sv"
`include "bnf_test_xor_rebuild_latency.sv"
`include "bnf_test_xor_prog_throughput.sv"
`include "bnf_test_xor_reset_decode.sv"
`include "bnf_test_xor_rebuild_reserve.sv"

// The XOR test named name, or null.
function automatic bnf_test_base bnf_test_create_xor(string name, bnf_env env);
  case (name)
    "xor_stripe": begin
      bnf_test_xor_stripe t = new(env);
      return t;
    end
    "xor_double_fail": begin
      bnf_test_xor_double_fail t = new(env);
      return t;
    end
    "xor_incomplete": begin
      bnf_test_xor_incomplete t = new(env);
      return t;
    end
    "xor_abort": begin
      bnf_test_xor_abort t = new(env);
      return t;
    end
    "xor_reset": begin
      bnf_test_xor_reset t = new(env);
      return t;
    end
    "xor_rebuild_tags": begin
      bnf_test_xor_rebuild_tags t = new(env);
      return t;
    end
    "xor_mix": begin
      bnf_test_xor_mix t = new(env);
      return t;
    end
    "xor_rebuild_latency": begin
      bnf_test_xor_rebuild_latency t = new(env);
      return t;
    end
    "xor_prog_throughput": begin
      bnf_test_xor_prog_throughput t = new(env);
      return t;
    end
    "xor_reset_decode": begin
      bnf_test_xor_reset_decode t = new(env);
      return t;
    end
    "xor_rebuild_reserve": begin
      bnf_test_xor_rebuild_reserve t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
