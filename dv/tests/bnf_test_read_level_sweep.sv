// read_level_sweep: one sweep per drifted block group sets its tracked offset, and the share
// of codewords that bit-flip decoding corrects at the first tier rises.
//
// Five (die, block group) pairs (dies 0 .. 3, and a second group of die 0) get different
// drifts (-3, +2, -2.5, -1 and +2.5 offset steps), each with one page of two codewords. Every
// page is read whole with no tracked offset (the default set). Then one sweep per group, with
// apply and a result area, over codeword 0 or 1 of its page at the eight sets of the sweep
// list: the completion (status, word 1) and the result area against the reference model, the
// die's array reads of the sweep (each set sent before its read), the ones counts of any
// codeword report of the sweep reads; the group's entry read back through RLT_TRK against
// the model's; the tracked offset (the first byte of the entry's RLT_SET) must lie within one
// step of the offset with the fewest raw errors that the die model's cells give for the page
// (bnf_nand_err::optimum_cells, independent of the ones counts and the valley search). Then
// every page is read again: the reads now carry the tracked offsets (the scoreboard checks
// every array read's offset and feature bytes against the model). The tier-0 bit-flip share
// of both rounds is printed as MEASURE lines; the test fails unless it rises.
// Then, with RLT_SET[4] all zero, five sets and tie_hi: a sweep without apply (the entry
// keeps its value; the die's set is RLT_SET[4], equal to the default set), after which a read
// of an untracked group of that die must still send a set features before its array read
// (after a sweep the die's current set is unknown to the sequencer); and a sweep of one set
// (none, nothing applied). Last, the decode counters count the reads' codewords only.
class bnf_test_read_level_sweep extends bnf_test_read_level_sweep_base;

  localparam int NGRP = 5;
  localparam real DRIFT[NGRP] = '{-3.0, 2.0, -2.5, -1.0, 2.5};

  int die[NGRP];
  int grp[NGRP];
  int row[NGRP];
  int n_feat_checked;  // dies whose set-features count was checked in a round of reads

  function new(bnf_env env);
    super.new("read_level_sweep", env);
  endfunction

  // Reads every page whole; returns the codewords predicted corrected at tier 0 and all.
  // feat_exp[d]: the read-offset set features each die must receive meanwhile.
  task read_all(output int n_bf, output int n_cw, input int feat_exp[4]);
    bnf_desc cmds[$];
    int fmark[4];
    bit ladder[4];
    ladder = '{0, 0, 0, 0};
    n_bf   = 0;
    n_cw   = 0;
    for (int d = 0; d < 4; d++) fmark[d] = env.dies[d].feat_log.size();
    for (int g = 0; g < NGRP; g++) begin
      submit_solo_read(die[g], row[g], 0, 2);
      cmds.push_back(rd_cmds[rd_cmds.size()-1]);
    end
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    check_ones(cmds);
    foreach (cmds[i]) begin
      bnf_tlm_pred pr;
      pr = pred_of(cmds[i]);
      if (pr == null) begin
        fail($sformatf("no prediction for %s", cmds[i].sprint()));
        continue;
      end
      for (int k = 0; k < pr.n_cw; k++) begin
        n_cw++;
        if (pr.cw_status[k] == ST_OK && pr.cw_tier[k] == TIER_BF) n_bf++;
        if (pr.cw_tier[k] > TIER_MS_HARD) ladder[cmds[i].die] = 1'b1;
      end
    end
    // The set features of the reads' own sets; a die whose codewords went to the ladder also
    // gets the ladder's, and is not counted.
    for (int d = 0; d < 4; d++) begin
      if (ladder[d]) begin
        bnf_report::info(1, name, $sformatf("die %0d: set features not counted (ladder)", d));
        continue;
      end
      if (offset_feats_since(d, fmark[d]) != feat_exp[d])
        fail($sformatf(
             "die %0d: %0d read-offset set features during the reads, expected %0d",
             d,
             offset_feats_since(
                 d, fmark[d]
             ),
             feat_exp[d]
             ));
      else n_feat_checked++;
    end
  endtask

  // One sweep per group (apply, result area), all submitted together, then their checks.
  task sweep_all();
    bnf_desc ds[NGRP];
    for (int g = 0; g < NGRP; g++) begin
      int opt;
      int nerr;
      ds[g] = new_sweep(die[g], row[g], g & 1, 1'b1);
      submit_sweep(ds[g]);
      opt = cell_optimum(die[g], row[g], nerr);
      bnf_report::info(1, name, $sformatf(
                       "die %0d group %0d: cell optimum %0d (%0d errors)", die[g], grp[g], opt, nerr
                       ));
    end
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    check_sweep_ones();
    for (int g = 0; g < NGRP; g++) begin
      int cid;
      int t_off;
      int opt;
      int nerr;
      cid = int'(ds[g].cid);
      check_sweep(ds[g]);
      check_entry("after its sweep", die[g], grp[g]);
      if (failed()) return;
      opt   = cell_optimum(die[g], row[g], nerr);
      t_off = env.model.rl.sw[cid].off[env.model.rl.sw[cid].idx];
      $display("MEASURE %s die %0d group %0d drift %0.1f steps: %s; cell optimum %0d (%0d errors)",
               name, die[g], grp[g], DRIFT[g], env.model.rl.sprint(cid), opt, nerr);
      if (!env.model.rl.sw[cid].applied)
        fail($sformatf("die %0d group %0d: the sweep applied nothing", die[g], grp[g]));
      if (t_off - opt > 1 || opt - t_off > 1)
        fail($sformatf(
             "die %0d group %0d: tracked offset %0d, optimum of the cells %0d",
             die[g],
             grp[g],
             t_off,
             opt
             ));
    end
  endtask

  // RLT_SET[4] all zero and five sets: a sweep without apply, then a read of an untracked
  // group of the same die, which must send its (default, all-zero) set before its array read.
  task unknown_after_sweep();
    bnf_desc s;
    bnf_desc r;
    int urow;
    int g;
    int f0;
    int n_feat;
    int rd0;
    g = 1;
    urow =
        env.make_row(((grp[g] + 1) & 15) * 256 + 2 * env.rng.range(0, 127), env.rng.range(0, 255));
    program_page(die[g], urow);
    if (failed()) return;
    env.fw.rlt_set[4] = 32'h0;
    env.fw.rlt_num = 5;
    env.fw.rlt_tie_hi = 1'b1;
    env.fw.rlt_setup();
    s = new_sweep(die[g], row[g], 0, 1'b0);
    submit_sweep(s);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(s);
    check_entry("after a sweep without apply", die[g], grp[g]);
    $display("MEASURE %s sweep without apply, five sets, tie_hi: %s", name, env.model.rl.sprint(
             int'(s.cid)));
    if (failed()) return;
    f0  = env.dies[die[g]].feat_log.size();
    rd0 = env.dies[die[g]].read_log.size();
    submit_solo_read(die[g], urow, 0, 1);
    r = rd_cmds[rd_cmds.size()-1];
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    begin
      bnf_desc q[$];
      q.push_back(r);
      check_ones(q);
    end
    // The set features of the read: before its first array read, after the sweep.
    n_feat = 0;
    if (env.dies[die[g]].read_log.size() <= rd0) begin
      fail("the read after the sweep made no array read");
      return;
    end
    for (int f = f0; f < env.dies[die[g]].feat_log.size(); f++)
      if (env.dies[die[g]].feat_log[f].addr == env.dies[die[g]].feat_read_offset &&
        env.dies[die[g]].feat_log[f].data == 32'h0 &&
        env.dies[die[g]].feat_log[f].cycle <= env.dies[die[g]].read_log[rd0].cycle)
        n_feat++;
    if (n_feat != 1)
      fail($sformatf(
           "read of an untracked group after a sweep that left the die at the default %s",
           $sformatf(
               "bytes: %0d set features of the default set, expected 1", n_feat
           )
           ));
    // A sweep of one set: none, nothing applied.
    env.fw.rlt_num = 1;
    env.fw.rlt_setup();
    s = new_sweep(die[2], row[2], 0, 1'b1);
    submit_sweep(s);
    wait_all(plusarg_int("MAX_CYCLES", 1_500_000));
    if (failed()) return;
    check_sweep_ones();
    check_sweep(s);
    check_entry("after a sweep of one set", die[2], grp[2]);
    $display("MEASURE %s sweep of one set: %s", name, env.model.rl.sprint(int'(s.cid)));
    if (!env.model.rl.sw[int'(s.cid)].none) fail("a sweep of one set: the model gives no none");
  endtask

  virtual task body();
    int bf_before;
    int bf_after;
    int n_before;
    int n_after;
    setup_sweep();
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    start_rlt();
    for (int g = 0; g < NGRP; g++) begin
      die[g] = (g < 4) ? g : 0;
      grp[g] = (g < 4) ? (env.rng.range(0, 3) * 4 + g) & 15 : (grp[0] + 8) & 15;
      env.err.set_drift(die[g], grp[g], DRIFT[g] * env.err.step);
      row[g] =
          env.make_row(grp[g] * 256 + 2 * env.rng.range(0, 127) + (g & 1), env.rng.range(0, 255));
      program_page(die[g], row[g]);
      if (failed()) return;
    end
    // At the default set since initialization: no set features in the first round.
    read_all(bf_before, n_before, '{0, 0, 0, 0});
    if (failed()) return;
    $display("MEASURE %s first-tier bit-flip share before the sweeps: %0d of %0d (%0.1f%%)", name,
             bf_before, n_before, 100.0 * bf_before / n_before);
    sweep_all();
    if (failed()) return;
    // After a sweep a die's set is unknown: one set features before its first read; die 0's
    // second group needs another unless both groups track the same entry.
    begin
      int fe[4];
      fe = '{1, 1, 1, 1};
      if (env.model.rlt_trk[(die[0]<<4)|grp[0]] != env.model.rlt_trk[(die[4]<<4)|grp[4]]) fe[0] = 2;
      read_all(bf_after, n_after, fe);
    end
    if (failed()) return;
    $display("MEASURE %s first-tier bit-flip share after the sweeps: %0d of %0d (%0.1f%%)", name,
             bf_after, n_after, 100.0 * bf_after / n_after);
    if (bf_after <= bf_before)
      fail($sformatf("tier-0 share did not rise: %0d before, %0d after", bf_before, bf_after));
    if (failed()) return;
    unknown_after_sweep();
    if (failed()) return;
    check_counts(n_before + n_after + 1);
    check_counters();
    $display("MEASURE %s %0d sweeps checked, %0d result areas, %0d sweep array reads, %s", name,
             n_sweeps_checked, n_res_checked, n_sweep_reads_checked,
             $sformatf("%0d sweep ones counts, %0d read ones counts, %0d set-features counts",
                       n_sweep_ones_checked, n_ones_checked, n_feat_checked));
  endtask

endclass
