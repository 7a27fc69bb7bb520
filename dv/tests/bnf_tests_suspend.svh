// bnf_tests_suspend: the top-level tests of program and erase suspend and resume (a suspend
// withdrawn for a read that left included), and the bound on a host read's fetch-to-bus time
// behind programs that wait for host data (which uses the suspend tests' fetch monitor), one per
// file, and their selection by name (+TEST=); included into bnf_tests_pkg after the directed
// tests.

`include "bnf_test_suspend_base.sv"
`include "bnf_test_suspend_latency.sv"
`include "bnf_test_suspend_read.sv"
`include "bnf_test_suspend_cross.sv"
`include "bnf_test_suspend_bound.sv"
`include "bnf_test_suspend_soft.sv"
`include "bnf_test_die_susp_regs.sv"
`include "bnf_test_suspend_mix.sv"
`include "bnf_test_mp_suspend.sv"
`include "bnf_test_read_behind_staging.sv"
`include "bnf_test_suspend_read_left.sv"

// The suspend test named name, or null.
function automatic bnf_test_base bnf_test_create_suspend(string name, bnf_env env);
  case (name)
    "suspend_latency": begin
      bnf_test_suspend_latency t = new(env);
      return t;
    end
    "mp_suspend": begin
      bnf_test_mp_suspend t = new(env);
      return t;
    end
    "suspend_read": begin
      bnf_test_suspend_read t = new(env);
      return t;
    end
    "suspend_cross": begin
      bnf_test_suspend_cross t = new(env);
      return t;
    end
    "suspend_bound": begin
      bnf_test_suspend_bound t = new(env);
      return t;
    end
    "suspend_soft": begin
      bnf_test_suspend_soft t = new(env);
      return t;
    end
    "die_susp_regs": begin
      bnf_test_die_susp_regs t = new(env);
      return t;
    end
    "suspend_mix": begin
      bnf_test_suspend_mix t = new(env);
      return t;
    end
    "read_behind_staging": begin
      bnf_test_read_behind_staging t = new(env);
      return t;
    end
    "suspend_read_left": begin
      bnf_test_suspend_read_left t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
