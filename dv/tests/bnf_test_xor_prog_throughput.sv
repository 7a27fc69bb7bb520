// xor_prog_throughput: the member-program target of the requirements (Cross-die XOR parity,
// "Latency and throughput").
//
// With every program a stripe member, the PHY data-busy figure of sequential multi-plane
// programs drops by no more than one point against the same run without stripes. The test runs
// program_throughput's window twice in one simulation, with program_throughput's settings:
// first without stripes (blocks 40 and 41 of every die), then, with XOR_CTRL xor_en set, every
// program a member of context (die mod XOR_CTX) (blocks 42 and 43; no parity programs, so a
// context takes more than 31 members and breaks, which changes nothing of the staging). It
// prints `MEASURE xor_member_phy_busy_drop_pts <base - stripes> target <= 1.0` with both
// figures, and fails at enterprise-8ch when the drop is above one point (and, as
// program_throughput, when either window is below 90%). At boot-2ch it prints the figures with
// no target. +PAGES=<n> sets the pages per plane and die of each window (default 3, at
// boot-2ch 2).
class bnf_test_xor_prog_throughput extends bnf_test_program_throughput;

  function new(bnf_env env);
    super.new(env, "xor_prog_throughput");
  endfunction

  virtual task body();
    real base;
    real drop;
    setup();
    if (failed()) return;
    pages = plusarg_int("PAGES", target ? 3 : 2);
    run_window(1'b0, 40, "xor_base_phy_data_busy_pct");
    if (failed()) return;
    base = last_pct;
    env.fw.xor_enable(1'b1);
    run_window(1'b1, 42, "xor_member_phy_data_busy_pct");
    if (failed()) return;
    drop = base - last_pct;
    if (target)
      $display(
          "MEASURE xor_member_phy_busy_drop_pts %.1f target <= 1.0 (%s, %.1f%% without %s",
          drop,
          env.cfg_name,
          base,
          $sformatf(
              "stripes, %.1f%% with)", last_pct
          )
      );
    else
      $display(
          "MEASURE xor_member_phy_busy_drop_pts %.1f (%s, %.1f%% without %s",
          drop,
          env.cfg_name,
          base,
          $sformatf(
              "stripes, %.1f%% with; no target)", last_pct
          )
      );
    if (target && drop > 1.0)
      fail($sformatf(
           "target missed: member programs %.1f%%, %.1f points below %.1f%%", last_pct, drop, base
           ));
  endtask

endclass
