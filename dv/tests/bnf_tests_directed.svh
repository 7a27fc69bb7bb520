// bnf_tests_directed: the directed top-level tests of the host side and the flash side, one per
// file, and their selection by name (+TEST=); included at the end of bnf_tests_pkg.
//
// The functional tests run with random AXI ready and latency; +READY_PCT=<n> sets the AXI
// memory model's ready probability of AR, AW and W (each test has its own default below 100).
// read_throughput runs without backpressure, as its target is stated.

`include "bnf_test_invalid_desc.sv"
`include "bnf_test_ring_wrap.sv"
`include "bnf_test_cq_full.sv"
`include "bnf_test_prefetch_depth.sv"
`include "bnf_test_tag_reserve.sv"
`include "bnf_test_fetch_err.sv"
`include "bnf_test_host_err.sv"
`include "bnf_test_slot_pool.sv"
`include "bnf_test_die_interleave.sv"
`include "bnf_test_onfi_cmds.sv"
`include "bnf_test_timing_regs.sv"
`include "bnf_test_busy_timeout.sv"
`include "bnf_test_pe_fail.sv"
`include "bnf_test_wcrc_err.sv"
`include "bnf_test_phy_busy_base.sv"
`include "bnf_test_read_throughput.sv"
`include "bnf_test_rcv_base.sv"
`include "bnf_test_recovery_tiers.sv"
`include "bnf_test_crc_miscorrect.sv"
`include "bnf_test_bch_write.sv"
`include "bnf_test_bch_base.sv"
`include "bnf_test_bch_floor.sv"
`include "bnf_test_bch_miscorrect.sv"
`include "bnf_test_bch_read_smoke.sv"
`include "bnf_test_reread_erase.sv"
`include "bnf_test_progress_lane.sv"
`include "bnf_test_progress_same_die.sv"
`include "bnf_test_error_log.sv"
`include "bnf_test_irq_coalesce.sv"
`include "bnf_test_abort.sv"
`include "bnf_test_ctab_reject.sv"
`include "bnf_test_ctab_window.sv"
`include "bnf_test_cache_read_timeout_array.sv"
`include "bnf_test_busy_timeout_window.sv"
`include "bnf_test_cache_close_timeout.sv"
`include "bnf_test_cq_reset_held.sv"
`include "bnf_test_irq_coal_lower.sv"

// The directed test named name, or null.
function automatic bnf_test_base bnf_test_create_directed(string name, bnf_env env);
  case (name)
    "invalid_desc": begin
      bnf_test_invalid_desc t = new(env);
      return t;
    end
    "ring_wrap": begin
      bnf_test_ring_wrap t = new(env);
      return t;
    end
    "cq_full": begin
      bnf_test_cq_full t = new(env);
      return t;
    end
    "prefetch_depth": begin
      bnf_test_prefetch_depth t = new(env);
      return t;
    end
    "tag_reserve": begin
      bnf_test_tag_reserve t = new(env);
      return t;
    end
    "fetch_err": begin
      bnf_test_fetch_err t = new(env);
      return t;
    end
    "host_err": begin
      bnf_test_host_err t = new(env);
      return t;
    end
    "slot_pool": begin
      bnf_test_slot_pool t = new(env);
      return t;
    end
    "progress_lane": begin
      bnf_test_progress_lane t = new(env);
      return t;
    end
    "cache_close_timeout": begin
      bnf_test_cache_close_timeout t = new(env);
      return t;
    end
    "cq_reset_held": begin
      bnf_test_cq_reset_held t = new(env);
      return t;
    end
    "irq_coal_lower": begin
      bnf_test_irq_coal_lower t = new(env);
      return t;
    end
    "progress_same_die": begin
      bnf_test_progress_same_die t = new(env);
      return t;
    end
    "die_interleave": begin
      bnf_test_die_interleave t = new(env);
      return t;
    end
    "onfi_cmds": begin
      bnf_test_onfi_cmds t = new(env);
      return t;
    end
    "timing_regs": begin
      bnf_test_timing_regs t = new(env);
      return t;
    end
    "busy_timeout": begin
      bnf_test_busy_timeout t = new(env);
      return t;
    end
    "pe_fail": begin
      bnf_test_pe_fail t = new(env);
      return t;
    end
    "wcrc_err": begin
      bnf_test_wcrc_err t = new(env);
      return t;
    end
    "read_throughput": begin
      bnf_test_read_throughput t = new(env);
      return t;
    end
    "recovery_tiers": begin
      bnf_test_recovery_tiers t = new(env);
      return t;
    end
    "crc_miscorrect": begin
      bnf_test_crc_miscorrect t = new(env);
      return t;
    end
    "bch_write": begin
      bnf_test_bch_write t = new(env);
      return t;
    end
    "bch_floor": begin
      bnf_test_bch_floor t = new(env);
      return t;
    end
    "bch_miscorrect": begin
      bnf_test_bch_miscorrect t = new(env);
      return t;
    end
    "bch_read_smoke": begin
      bnf_test_bch_read_smoke t = new(env);
      return t;
    end
    "reread_erase": begin
      bnf_test_reread_erase t = new(env);
      return t;
    end
    "error_log": begin
      bnf_test_error_log t = new(env);
      return t;
    end
    "irq_coalesce": begin
      bnf_test_irq_coalesce t = new(env);
      return t;
    end
    "abort": begin
      bnf_test_abort t = new(env);
      return t;
    end
    "ctab_reject": begin
      bnf_test_ctab_reject t = new(env);
      return t;
    end
    "ctab_window": begin
      bnf_test_ctab_window t = new(env);
      return t;
    end
    "cache_read_timeout_array": begin
      bnf_test_cache_read_timeout_array t = new(env);
      return t;
    end
    "busy_timeout_window": begin
      bnf_test_busy_timeout_window t = new(env);
      return t;
    end
    default: return null;
  endcase
endfunction
