// bnf_tests_sched: the top-level tests of the die scheduler's ordering rules (aging of erases
// and background reads, suspend with a read of the busy block queued, pairing of sequential
// page pairs, a first read that gives its die back to re-reads queued behind another first
// read, a program or erase waiting behind a stream of reads after a suspended program's end),
// one per file, and their selection by name (+TEST=); included into bnf_tests_pkg after the
// suspend tests.

`include "bnf_test_sched_base.sv"
`include "bnf_test_age_erase.sv"
`include "bnf_test_age_bg_read.sv"
`include "bnf_test_suspend_same_block.sv"
`include "bnf_test_pair_sequential.sv"
`include "bnf_test_progress_behind_reads.sv"
`include "bnf_test_rdfirst_bound.sv"

// The die-scheduler test named name, or null.
function automatic bnf_test_base bnf_test_create_sched(string name, bnf_env env);
  case (name)
    "age_erase": begin
      bnf_test_age_erase t = new(env);
      return t;
    end
    "age_bg_read": begin
      bnf_test_age_bg_read t = new(env);
      return t;
    end
    "suspend_same_block": begin
      bnf_test_suspend_same_block t = new(env);
      return t;
    end
    "pair_sequential": begin
      bnf_test_pair_sequential t = new(env);
      return t;
    end
    "progress_behind_reads": begin
      bnf_test_progress_behind_reads t = new(env);
      return t;
    end
    "rdfirst_bound": begin
      bnf_test_rdfirst_bound t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
