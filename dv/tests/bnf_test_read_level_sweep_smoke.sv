// read_level_sweep_smoke: one read-level sweep of one codeword of one die, with a result area and
// apply, checked against counts computed from the testbench's die model.
//
// A page of a block group with a drift of -2 offset steps is programmed; a sweep (opcode 09h on
// the erase/maintenance ring, codeword 1 of the page, apply set, a 32-byte result area) reads
// the codeword at the eight sweep-list sets (first feature bytes -4 .. +3). The expected ones
// count of each read is the reference model's count of the codeword's raw bits at that offset
// (bnf_tlm_model.ones_of, from the die model's cells); the test forms the consecutive
// differences, their absolute values and the smallest (lowest index on a tie, tie_hi = 0) from
// the Read-level tracking page, "Valley search", and from them the completion's word 1, the
// result area's 32 bytes and the tracked-offset entry {1, idx} read back through RLT_TRK. The
// ones counts of the eight codeword reports (bnf_ones_mon) are compared with the model's too,
// and the die's read log must show the eight reads at the eight offsets, each with its
// sweep-list entry's feature bytes. The reference model does not predict sweeps yet: the
// completion's expectation is built here and handed to the scoreboard.
class bnf_test_read_level_sweep_smoke extends bnf_test_rlt_base;

  localparam int DRIFT = -2;
  localparam int CW = 1;

  function new(bnf_env env);
    super.new("read_level_sweep_smoke", env);
  endfunction

  virtual task body();
    int die;
    int grp;
    int row;
    int cnt[8];
    int dif[7];
    int best;
    int n_rd0;
    logic [31:0] w1;
    byte unsigned area[32];
    bnf_desc d;
    bnf_tlm_pred p;
    longint unsigned a;
    longint unsigned t0;
    bit ok;
    bit trk;
    int idx;
    setup_rlt(1'b0);
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    start_rlt();
    die = NUM_DIES - 1;
    grp = 5;
    env.err.set_drift(die, grp, real'(DRIFT) * env.err.step);
    row = env.make_row(grp * 256 + 2 * env.rng.range(0, 127), env.rng.range(0, 255));
    program_page(die, row);
    if (failed()) return;
    // Expected counts and valley, from the model's cells and the page's rules.
    for (int k = 0; k < 8; k++) cnt[k] = env.model.ones_of(die, row, CW, 0, k - 4);
    best = 0;
    for (int i = 0; i < 7; i++) begin
      dif[i] = (cnt[i+1] >= cnt[i]) ? cnt[i+1] - cnt[i] : cnt[i] - cnt[i+1];
      if (dif[i] < dif[best]) best = i;
    end
    w1 = {16'(dif[best]), 4'd0, 4'd8, 3'd0, 1'b1, 1'b0, 3'(best)};
    for (int k = 0; k < 8; k++)
      $display("MEASURE %s count at set %0d (offset %0d): %0d", name, k, k - 4, cnt[k]);
    // The sweep descriptor, its result area (pre-filled) and the expected completion.
    a = env.alloc_meta(32);
    env.mem.fill(a, 32, 8'hA5);
    d = env.new_desc(DOP_SWEEP, RING_MAINT, die);
    d.row = row[19:0];
    d.cw_start = CW;
    d.cw_count = 1;
    d.code = 0;
    d.daddr = a;
    d.rsvd[8][16] = 1'b1;
    p = new(d);
    p.status = ST_OK;
    p.chk_info = 1'b1;
    p.info = w1;
    p.info_mask = 32'hFFFF_FFFF;
    n_rd0 = env.dies[die].read_log.size();
    bnf_dec_mon_pkg::ones_q.delete();
    begin
      int slot;
      env.fw.reserve(d.ring, slot);
      d.slot = slot;
    end
    if (env.completed.exists(int'(d.cid))) env.completed.delete(int'(d.cid));
    env.sb.expect_cpl(p);
    t0 = env.ctl_vif.cycle;
    env.fw.post(d);
    env.wait_cid(d.cid, plusarg_int("MAX_CYCLES", 2_000_000), ok);
    if (!ok) begin
      fail($sformatf("no completion for the sweep %s", d.sprint()));
      return;
    end
    $display("MEASURE %s sweep of 8 reads: completion %0d core cycles after submission", name,
             env.ctl_vif.cycle - t0);
    // The die's array reads: eight, at the eight offsets, each with its entry's bytes.
    if (env.dies[die].read_log.size() - n_rd0 != 8)
      fail($sformatf(
           "%0d array reads for the sweep, expected 8", env.dies[die].read_log.size() - n_rd0));
    else
      for (int k = 0; k < 8; k++) begin
        if (env.dies[die].read_log[n_rd0+k].offset != k - 4 ||
            env.dies[die].read_log[n_rd0+k].feat != env.fw.rlt_set[k])
          fail($sformatf(
               "sweep read %0d at offset %0d feature %08h, expected %0d / %08h",
               k,
               env.dies[die].read_log[n_rd0+k].offset,
               env.dies[die].read_log[n_rd0+k].feat,
               k - 4,
               env.fw.rlt_set[k]
               ));
      end
    // The reports' ones counts, in read order.
    if (bnf_dec_mon_pkg::ones_q.size() != 8)
      fail($sformatf(
           "%0d codeword reports for the sweep, expected 8", bnf_dec_mon_pkg::ones_q.size()));
    else
      foreach (bnf_dec_mon_pkg::ones_q[k])
        if (bnf_dec_mon_pkg::ones_q[k].ones != cnt[k] || bnf_dec_mon_pkg::ones_q[k].cw != CW)
          fail($sformatf(
               "sweep report %0d: cw %0d ones %0d, expected cw %0d ones %0d",
               k,
               bnf_dec_mon_pkg::ones_q[k].cw,
               bnf_dec_mon_pkg::ones_q[k].ones,
               CW,
               cnt[k]
               ));
        else n_ones_checked++;
    bnf_dec_mon_pkg::ones_q.delete();
    // The result area.
    foreach (area[i]) area[i] = 8'h00;
    for (int k = 0; k < 8; k++) begin
      area[2*k]   = 8'(cnt[k]);
      area[2*k+1] = 8'(cnt[k] >> 8);
    end
    area[16] = 8'(best);
    area[17] = 8'h02;  // applied, a valley found
    area[18] = 8'd8;
    area[20] = 8'(dif[best]);
    area[21] = 8'(dif[best] >> 8);
    foreach (area[i])
      if (env.mem.rd8(a + i) != area[i])
        fail($sformatf("result area byte %0d: %02h, expected %02h", i, env.mem.rd8(a + i), area[i]
             ));
    // The applied entry.
    env.fw.rlt_get_entry(die, grp, trk, idx);
    if (!trk || idx != best)
      fail($sformatf(
           "tracked offset of die %0d group %0d is {%0d, %0d}, expected {1, %0d}",
           die,
           grp,
           trk,
           idx,
           best
           ));
    env.model.rlt_set_entry(die, grp, 1'b1, best);
    $display("MEASURE %s chosen entry %0d (smallest difference %0d), result area and entry checked",
             name, best, dif[best]);
    $display("MEASURE %s ones counts checked: %0d", name, n_ones_checked);
  endtask

endclass
