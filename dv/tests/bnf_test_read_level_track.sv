// read_level_track: reads of drifted block groups before and after their tracked offsets are
// set, and the share of codewords that bit-flip decoding corrects at the first tier.
//
// Four (die, block group) pairs get different drifts (-3, -2, +2 and -1 offset steps); each
// has NPG pages of two codewords, read whole. First every codeword is read with no tracked offset (the default set, offset
// 0), then each group's tracked offset is set through RLT_TRK to the model's optimum (the
// entry of offset D for a drift of D steps, as a sweep would choose it within one step) and
// every codeword is read again: the reads now send that entry's set before their read command,
// only when the die's current set differs. The scoreboard checks every array read's offset and
// feature bytes and each codeword's decode history against the reference model; the share of
// codewords corrected by bit-flip decoding at tier 0 is printed before and after (MEASURE) and
// must rise. Then RLT_CLEAR empties every entry (read back through RLT_TRK). Every codeword
// report's ones count is checked against the model's count at the read's offset.
class bnf_test_read_level_track extends bnf_test_rlt_base;

  localparam int NGRP = 4;
  localparam int NPG = 1;
  localparam int DRIFT[NGRP] = '{-3, -2, 2, -1};

  function new(bnf_env env);
    super.new("read_level_track", env);
  endfunction

  // Reads every page whole (both codewords in one read, so that no two reads of a page overlap
  // and the scoreboard checks each page's array reads); returns the tier-0 codeword count.
  task read_all(const ref int die[NGRP], const ref int grp[NGRP], const ref int row[NGRP][NPG],
                output int n_bf, output int n_cw);
    bnf_desc cmds[$];
    int first;
    first = rd_cmds.size();
    for (int g = 0; g < NGRP; g++)
      for (int p = 0; p < NPG; p++) begin
        submit_read(die[g], row[g][p], 0, 2);
        cmds.push_back(rd_cmds[rd_cmds.size()-1]);
      end
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    n_bf = 0;
    n_cw = 0;
    if (failed()) return;
    check_ones(cmds);
    for (int i = first; i < rd_cmds.size(); i++) begin
      bnf_tlm_pred pr;
      pr = pred_of(rd_cmds[i]);
      if (pr == null) begin
        fail($sformatf("no prediction for %s", rd_cmds[i].sprint()));
        continue;
      end
      for (int k = 0; k < pr.n_cw; k++) begin
        n_cw++;
        if (pr.cw_status[k] == ST_OK && pr.cw_tier[k] == TIER_BF) n_bf++;
      end
    end
  endtask

  // Set features of the read-offset feature since mark_feats, per die of the test.
  int feat_mark[NUM_DIES];

  function void mark_feats();
    foreach (env.dies[d]) feat_mark[d] = env.dies[d].feat_log.size();
  endfunction

  function void check_feats(string what, const ref int die[NGRP], input int n_exp);
    for (int g = 0; g < NGRP; g++) begin
      int n;
      n = 0;
      for (int f = feat_mark[die[g]]; f < env.dies[die[g]].feat_log.size(); f++)
      if (env.dies[die[g]].feat_log[f].addr == env.dies[die[g]].feat_read_offset) n++;
      if (n != n_exp)
        fail($sformatf(
             "%s: %0d read-offset set features on die %0d, expected %0d", what, n, die[g], n_exp));
    end
  endfunction

  virtual task body();
    int die[NGRP];
    int grp[NGRP];
    int row[NGRP][NPG];
    int bf_before;
    int bf_after;
    int n_before;
    int n_after;
    setup_rlt(1'b0);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    start_rlt();
    for (int g = 0; g < NGRP; g++) begin
      die[g] = g % NUM_DIES;
      grp[g] = (env.rng.range(0, 3) * 4 + g) & 15;
      env.err.set_drift(die[g], grp[g], real'(DRIFT[g]) * env.err.step);
      for (int p = 0; p < NPG; p++) begin
        row[g][p] =
            env.make_row(grp[g] * 256 + 2 * env.rng.range(0, 127) + (p & 1), env.rng.range(0, 255));
        program_page(die[g], row[g][p]);
        if (failed()) return;
      end
    end
    mark_feats();
    read_all(die, grp, row, bf_before, n_before);
    if (failed()) return;
    // At the default set already: no read-offset set features.
    check_feats("before tracking", die, 0);
    for (int g = 0; g < NGRP; g++) begin
      int opt;
      opt = env.err.optimum_drift(die[g], row[g][0]);
      set_entry(die[g], grp[g], 1'b1, opt + 4);
      check_entry("set", die[g], grp[g]);
    end
    mark_feats();
    read_all(die, grp, row, bf_after, n_after);
    if (failed()) return;
    // One set features per die: its group's set differs from the default once, then holds.
    check_feats("with tracked offsets", die, 1);
    $display("MEASURE %s first-tier bit-flip share before tracking: %0d of %0d (%0.1f%%)", name,
             bf_before, n_before, 100.0 * bf_before / n_before);
    $display("MEASURE %s first-tier bit-flip share with tracked offsets: %0d of %0d (%0.1f%%)",
             name, bf_after, n_after, 100.0 * bf_after / n_after);
    if (bf_after <= bf_before)
      fail($sformatf("tier-0 share did not rise: %0d before, %0d after", bf_before, bf_after));
    // RLT_CLEAR: every entry back to the default.
    env.fw.wr(R_RLT_CLEAR, 32'h1);
    env.model.rlt_clear();
    for (int g = 0; g < NGRP; g++) check_entry("cleared", die[g], grp[g]);
    check_counts(n_before + n_after);
    check_counters();
    $display("MEASURE %s ones counts checked: %0d", name, n_ones_checked);
  endtask

endclass
