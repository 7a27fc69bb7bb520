// bnf_tests_pkg: the top-level tests, one per file, and their selection by name (+TEST=).
package bnf_tests_pkg;

  import bnf_tb_cfg_pkg::*;
  import bnf_env_pkg::*;

  `include "bnf_test_base.sv"
  `include "bnf_test_program_read.sv"
  `include "bnf_test_basic_cmds.sv"
  `include "bnf_test_mixed_random.sv"
  `include "bnf_test_axi_errors.sv"
  `include "bnf_test_reset_traffic.sv"
  `include "bnf_test_read_latency.sv"
  `include "bnf_test_phy_pause.sv"
  `include "bnf_tests_directed.svh"
  `include "bnf_tests_suspend.svh"
  `include "bnf_tests_sched.svh"
  `include "bnf_tests_mp.svh"
  `include "bnf_tests_rlt.svh"
  `include "bnf_tests_xor.svh"
  `include "bnf_tests_cov.svh"

  // The test named name, or null.
  function automatic bnf_test_base bnf_test_create(string name, bnf_env env);
    case (name)
      "program_read": begin
        bnf_test_program_read t = new(env);
        return t;
      end
      "basic_cmds": begin
        bnf_test_basic_cmds t = new(env);
        return t;
      end
      "mixed_random": begin
        bnf_test_mixed_random t = new(env);
        return t;
      end
      "axi_errors": begin
        bnf_test_axi_errors t = new(env);
        return t;
      end
      "reset_traffic": begin
        bnf_test_reset_traffic t = new(env);
        return t;
      end
      "read_latency": begin
        bnf_test_read_latency t = new(env);
        return t;
      end
      "phy_pause": begin
        bnf_test_phy_pause t = new(env);
        return t;
      end
      default: begin
        bnf_test_base t = bnf_test_create_suspend(name, env);
        if (t != null) return t;
        t = bnf_test_create_sched(name, env);
        if (t != null) return t;
        t = bnf_test_create_mp(name, env);
        if (t != null) return t;
        t = bnf_test_create_rlt(name, env);
        if (t != null) return t;
        t = bnf_test_create_xor(name, env);
        if (t != null) return t;
        t = bnf_test_create_cov(name, env);
        if (t != null) return t;
        return bnf_test_create_directed(name, env);
      end
    endcase
  endfunction

endpackage
