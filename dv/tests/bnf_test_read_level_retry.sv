// read_level_retry: the ladder starts next to the tracked offset, and the update on retry
// success moves the tracked offset to the step that decoded.
//
// One die and block group with a tracked offset at sweep-list entry 4 (offset 0, set through
// RLT_TRK as firmware restores a saved offset) and a drift that the reference model finds to
// leave the first read undecodable by both hard decoders while a ladder step at a neighbouring
// entry decodes (entries 3, 5, 2, 6, ... for steps 0, 1, 2, 3, ...). With retry_update set the
// design's entry (read back through RLT_TRK) must then be the step's entry that the model
// predicts, and a later read of another page of the same group starts at that entry: the
// scoreboard checks every array read's offset and feature bytes (and that each change of them
// was preceded by its set features) against the model. A second group, on another die, goes
// through the ladder with retry_update clear: its entry must stay where it was. Every codeword
// report's ones count is checked against the model's count of the raw bits at the read's
// offset. The min-sum iteration limit is 10 here (+MS_MAX_ITER), which keeps the failed hard
// decodes short; the model is given the same limit.
class bnf_test_read_level_retry extends bnf_test_rlt_base;

  function new(bnf_env env);
    super.new("read_level_retry", env);
  endfunction

  // Drift of (die, grp) for which the model predicts that codeword 0 of row, read with the
  // group tracked at entry 4, is corrected by the ladder (tier 2) at a sweep-list entry.
  function bit search_drift(string what, int die, int grp, int row);
    real cand[$];
    cand = '{-0.40, -0.45, 0.40, -0.50, 0.45, -0.35, 0.35, -0.55, -0.30, 0.30};
    foreach (cand[i]) begin
      bnf_tlm_pred p;
      env.err.set_drift(die, grp, cand[i]);
      p = env.model.probe_cw(die, row, 0, 0);
      bnf_report::info(1, name, $sformatf(
                       "%s: die %0d group %0d drift %0.2f -> %s, update entry %0d",
                       what,
                       die,
                       grp,
                       cand[i],
                       p.sprint(),
                       env.model.rlt_upd_j
                       ));
      if (p.cw_tier[0] == TIER_RETRY && p.cw_status[0] == ST_OK && p.cw_retry[0] >= 1 &&
          env.model.rlt_step_set(
              die, row, p.cw_retry[0] - 1
          ) >= 8)
        return 1'b1;
    end
    fail($sformatf("%s: no drift gives a ladder success at a sweep-list entry", what));
    return 1'b0;
  endfunction

  virtual task body();
    int die[2];
    int grp[2];
    int row_a[2];
    int row_b;
    bnf_desc cmds[$];
    setup_rlt(1'b1);
    env.fw.ms_max_iter = plusarg_int("MS_MAX_ITER", 10);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    start_rlt();
    die[0] = env.rng.range(0, NUM_DIES - 1);
    die[1] = (die[0] + 1) % NUM_DIES;
    for (int g = 0; g < 2; g++) begin
      grp[g]   = env.rng.range(0, 15);
      row_a[g] = env.make_row(grp[g] * 256 + env.rng.range(0, 127) * 2, env.rng.range(0, 255));
      program_page(die[g], row_a[g]);
      if (failed()) return;
      set_entry(die[g], grp[g], 1'b1, 4);
      if (!search_drift($sformatf("group %0d", g), die[g], grp[g], row_a[g])) return;
    end
    row_b = env.make_row(grp[0] * 256 + 1 + env.rng.range(0, 127) * 2, env.rng.range(0, 255));
    program_page(die[0], row_b);
    if (failed()) return;
    // Group 0, update on: the ladder, the entry, then the next read of the group.
    submit_read(die[0], row_a[0], 0, 1);
    cmds.push_back(rd_cmds[rd_cmds.size()-1]);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_entry("after the ladder of group 0", die[0], grp[0]);
    submit_read(die[0], row_b, 0, 1);
    cmds.push_back(rd_cmds[rd_cmds.size()-1]);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    // Group 1, update off: its entry stays at 4.
    env.fw.rlt_retry_upd = 1'b0;
    env.fw.rlt_setup();
    submit_read(die[1], row_a[1], 0, 1);
    cmds.push_back(rd_cmds[rd_cmds.size()-1]);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_entry("after the ladder of group 1", die[1], grp[1]);
    check_ones(cmds);
    check_counts(3);
    if (n_ones_checked < 5)
      fail($sformatf("%0d ones counts checked, expected 5 or more", n_ones_checked));
    measure("group 0 ladder, update on", rd_cmds[0]);
    measure("group 0 next read", rd_cmds[1]);
    measure("group 1 ladder, update off", rd_cmds[2]);
    $display("MEASURE %s ones counts checked: %0d", name, n_ones_checked);
  endtask

endclass
