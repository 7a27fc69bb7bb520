// die_susp_regs: the per-die suspend counters DIE_SUSP[d] and the die state DIE_STATE[d] over
// APB (Registers page, "Performance and per-die counters"), with the default SUSP_LIMIT.
//
// Pages of block 10 are programmed on every die first. Then: (1) on each die of a selection, a
// program or an erase (alternating) with a read of the same die submitted while it runs; the
// die model's array read time of that die is long, so the read served while the operation is
// suspended keeps the die busy and the scheduler cannot resume (Die scheduler page, "Suspend
// and resume", S4). Held there, DIE_STATE of the die must show the read in the active engine
// ([0], kind OPK_READ) and the suspended program or erase in the other ([5], [9:6]), no resume
// pending and online; every other die reads 0. (2) Programs on several dies at once, two reads
// to each. DIE_SUSP of every die is compared with the die model's own records: [15:0] the
// suspend commands that brought the die to the suspended state, [31:16] those that found the
// operation finished. PERF_CTRL[0] must clear every DIE_SUSP; (3) one more held suspend after
// the clear counts from zero. (4) Suspends that cross the operation's completion (the die
// model's knob susp_cross_at ends the operation inside the suspend window): the crossing counts.
// At the end every die's DIE_STATE reads 0, and the pages programmed meanwhile read back
// correct. Every read is checked by the scoreboard against the reference model.
// Parts (+PART): 0 steps (1) to (3), 1 step (4); each with the first programs, the end checks and
// the read-back of its own programs (part 0 must see held suspends, part 1 crossed ones).
class bnf_test_die_susp_regs extends bnf_test_suspend_base;

  localparam logic [15:0] R_DIE_SUSP = 16'h0B00;  // + 4 * die
  localparam logic [15:0] R_DIE_STATE = 16'h0C00;  // + 4 * die
  localparam int T_R = 500;  // PHY cycles
  localparam int T_R_HOLD = 4000;  // the read served while suspended: the die stays busy
  localparam int T_PE = 10_000;  // long enough for every suspend to meet the operation
  // Two codewords per page: the programs of the multi-die round fit the write pool together
  // (boot-2ch: 16 slots, four of them kept for reads).
  localparam int CW_PER_PAGE = 2;

  realtime     t_clr;  // the last counter clear
  int          next_page                        [NUM_DIES];
  int          next_erase_blk                   [NUM_DIES];
  bnf_desc     progs                            [       $];
  int unsigned n_susp_checked;
  int unsigned n_state_checked;

  function new(bnf_env env);
    super.new("die_susp_regs", env);
  endfunction

  // The dies of the per-die rounds: every die at boot-2ch, four on different channels and
  // chip enables otherwise.
  function void pick_dies(ref int l[$]);
    l.delete();
    if (NUM_DIES <= 4) begin
      for (int d = 0; d < NUM_DIES; d++) l.push_back(d);
    end else begin
      for (int k = 0; k < 4; k++) l.push_back(k * (NUM_DIES / 4) + k % DIES_PER_CH);
    end
  endfunction

  function bnf_desc new_pe(bit is_erase, int die);
    bnf_desc d;
    if (is_erase) begin
      d = env.new_erase(RING_MAINT, die, env.make_row(60 + next_erase_blk[die], 0));
      next_erase_blk[die]++;
    end else begin
      d = env.new_program(RING_HOST_WR, die, env.make_row(40, next_page[die]));
      next_page[die]++;
      progs.push_back(d);
    end
    return d;
  endfunction

  function bnf_desc new_rd(int die, int k);
    return env.new_read(RING_HOST_RD, die, env.make_row(10, k % 2), 0, CW_PER_PAGE);
  endfunction

  task wait_list(bnf_desc l[$], string what);
    bit ok;
    foreach (l[i]) begin
      env.wait_cid(l[i].cid, 2_000_000, ok);
      if (!ok) begin
        fail($sformatf("%s: no completion of %s", what, l[i].sprint()));
        return;
      end
    end
  endtask

  // DIE_SUSP of every die against the die model's records since the last clear.
  task check_susp_regs(string what);
    for (int d = 0; d < NUM_DIES; d++) begin
      logic [31:0] v;
      int held;
      int crossed;
      env.fw.rd(R_DIE_SUSP + 16'(4 * d), v);
      held = env.dies[d].n_susp_held_after(t_clr);
      crossed = env.dies[d].n_susp_cross_after(t_clr);
      n_susp_checked++;
      if (v !== {crossed[15:0], held[15:0]})
        fail($sformatf(
             {
               "%s: DIE_SUSP[%0d] reads %08h (held %0d, crossed %0d), ",
               "the die model counts %0d held, %0d crossed"
             },
             what,
             d,
             v,
             v[15:0],
             v[31:16],
             held,
             crossed
             ));
    end
  endtask

  task clear_counters();
    env.fw.wr(R_PERF_CTRL, 32'h1);
    t_clr = $realtime;
  endtask

  // DIE_STATE of every die: die held_die (>= 0) with a read in its active engine and a
  // suspended operation of kind kind in the other; every other die idle.
  task check_state(string what, int held_die, logic [3:0] kind);
    for (int d = 0; d < NUM_DIES; d++) begin
      logic [31:0] v;
      logic [31:0] exp;
      exp = 32'h0;
      if (d == held_die) begin
        exp[0]   = 1'b1;
        exp[4:1] = OPK_READ;
        exp[5]   = 1'b1;
        exp[9:6] = kind;
      end
      env.fw.rd(R_DIE_STATE + 16'(4 * d), v);
      n_state_checked++;
      if (v !== exp)
        fail($sformatf(
             {
               "%s: DIE_STATE[%0d] reads %08h, expected %08h (active %b kind %0d, ",
               "other %b kind %0d, ",
               "offline %b, resume pending %b)"
             },
             what,
             d,
             v,
             exp,
             v[0],
             v[4:1],
             v[5],
             v[9:6],
             v[10],
             v[11]
             ));
    end
  endtask

  // (1) One die: a program or erase, a read served while it is suspended, DIE_STATE then.
  task held_round(int k, int die, bit is_erase);
    bnf_desc l[$];
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    realtime t0;
    int unsigned n;
    string what;
    what = $sformatf("held round %0d (%s on die %0d)", k, is_erase ? "erase" : "program", die);
    t0 = $realtime;
    env.dies[die].t_r = T_R_HOLD;
    pe = new_pe(is_erase, die);
    env.submit(pe);
    wait_die_state(die, is_erase ? DS_ERASE : DS_PROGRAM, 400_000, ok);
    if (!ok) return;
    r = new_rd(die, k);
    env.submit(r);
    n = 0;
    while (!(env.dies[die].suspended && env.dies[die].state() == DS_READ) && n < 400_000) begin
      env.wait_cycles(4);
      n += 4;
    end
    if (n >= 400_000) begin
      fail($sformatf(
           "%s: the die never served a read while suspended (%s)",
           what,
           die_story(
               die, t0, $realtime
           )
           ));
      return;
    end
    check_state(what, die, is_erase ? OPK_ERASE : OPK_PROGRAM);
    l.push_back(r);
    l.push_back(pe);
    wait_list(l, what);
    env.dies[die].t_r = T_R;
    if (failed()) return;
    if (helds_after(die, t0) != 1 || susp_cmds(die, t0, $realtime) != 1)
      fail($sformatf(
           "%s: %0d suspend commands, %0d held, expected one held (%s)",
           what,
           susp_cmds(
               die, t0, $realtime
           ),
           helds_after(
               die, t0
           ),
           die_story(
               die, t0, $realtime
           )
           ));
  endtask

  // (2) Programs on several dies at once, two reads to each.
  task multi_round(int ndies);
    bnf_desc l[$];
    bnf_desc pes[$];
    int dl[$];
    bit sent[NUM_DIES];
    int unsigned n;
    realtime t0;
    // one die per channel first, then the channels' other dies
    for (int e = 0; e < DIES_PER_CH && dl.size() < ndies; e++)
      for (int c = 0; c < NUM_CH && dl.size() < ndies; c++)
        dl.push_back(c * DIES_PER_CH + (c + e) % DIES_PER_CH);
    foreach (dl[i]) begin
      bnf_desc p;
      p = new_pe(1'b0, dl[i]);
      env.submit(p);
      pes.push_back(p);
    end
    // each die's reads as soon as its program runs
    t0 = $realtime;
    n  = 0;
    while (l.size() < 2 * dl.size()) begin
      foreach (dl[i]) begin
        if (!sent[i] && env.dies[dl[i]].state() == DS_PROGRAM) begin
          sent[i] = 1'b1;
          for (int k = 0; k < 2; k++) begin
            bnf_desc r;
            r = new_rd(dl[i], k + i);
            env.submit(r);
            l.push_back(r);
          end
        end
      end
      env.wait_cycles(4);
      n += 4;
      if (n >= 800_000) begin
        fail("multi-die round: not every die started its program");
        return;
      end
    end
    wait_list(l, "multi-die round");
    wait_list(pes, "multi-die round");
    if (failed()) return;
    // each program was running long after its reads arrived (S1: one suspend each)
    foreach (dl[i])
      if (helds_after(dl[i], t0) != 1 || susp_cmds(dl[i], t0, $realtime) != 1)
        fail($sformatf(
             "multi-die round: die %0d: %0d suspend commands, %0d held (%s)",
             dl[i],
             susp_cmds(
                 dl[i], t0, $realtime
             ),
             helds_after(
                 dl[i], t0
             ),
             die_story(
                 dl[i], t0, $realtime
             )
             ));
  endtask

  // (4) One die: a suspend that crosses the operation's completion at knob PHY cycles after
  // the suspend command.
  task cross_round(int k, int die, bit is_erase, int knob);
    bnf_desc l[$];
    bnf_desc pe;
    bnf_desc r;
    bit ok;
    realtime t0;
    int forced0;
    string what;
    what = $sformatf(
        "crossing round %0d (%s on die %0d, end %0d PHY cycles after the suspend)",
        k,
        is_erase ? "erase" : "program",
        die,
        knob
    );
    t0 = $realtime;
    forced0 = env.dies[die].n_cross_forced;
    pe = new_pe(is_erase, die);
    env.submit(pe);
    wait_die_state(die, is_erase ? DS_ERASE : DS_PROGRAM, 400_000, ok);
    if (!ok) return;
    env.dies[die].susp_cross_at = knob;
    r = new_rd(die, k);
    env.submit(r);
    l.push_back(r);
    l.push_back(pe);
    wait_list(l, what);
    env.dies[die].susp_cross_at = -1;
    if (failed()) return;
    if (env.dies[die].n_cross_forced - forced0 != 1 || helds_after(die, t0) != 0)
      fail($sformatf(
           "%s: the suspend did not crossed the operation's end (%s)",
           what,
           die_story(
               die, t0, $realtime
           )
           ));
  endtask

  // (1) held suspends and DIE_STATE while held, (2) several dies at once, (3) the clear, then
  // counting from zero.
  task steps_held(const ref int dl[$]);
    foreach (dl[i]) begin
      held_round(i, dl[i], i % 2 == 1);
      if (failed()) return;
      check_susp_regs($sformatf("after held round %0d", i));
      env.wait_cycles(200);
    end
    multi_round((NUM_DIES < 8) ? NUM_DIES : 8);
    if (failed()) return;
    env.wait_cycles(200);
    check_susp_regs("after the multi-die round");
    clear_counters();
    check_susp_regs("after the PERF_CTRL clear");
    held_round(dl.size(), dl[dl.size()-1], 1'b0);
    if (failed()) return;
    check_susp_regs("after a held round following the clear");
  endtask

  virtual task body();
    int dl[$];
    bnf_desc l[$];
    int tot_held;
    int tot_cross;
    env.set_array_times(T_R, 1500, 2000);
    env.fw.cw_per_page = CW_PER_PAGE;
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    init_env();
    if (failed()) return;
    t_clr = 0;
    // pages to read on every die
    for (int d = 0; d < NUM_DIES; d++)
      for (int pg = 0; pg < 2; pg++)
        l.push_back(env.new_program(RING_HOST_WR, d, env.make_row(10, pg)));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    if (failed()) return;
    l.delete();
    check_susp_regs("after the first programs (no read)");
    check_state("idle after the first programs", -1, 4'd0);
    env.set_array_times(T_R, T_PE, T_PE);
    pick_dies(dl);
    if (in_part(0)) steps_held(dl);
    if (failed()) return;
    // (4) suspends that crossed the operation's end, inside the suspend window and after it
    if (in_part(1)) begin
      foreach (dl[i]) begin
        cross_round(i, dl[i], i % 2 == 0, (i % 2 == 0) ? 60 : 250);
        if (failed()) return;
        env.wait_cycles(200);
      end
      check_susp_regs("after the crossing rounds");
    end
    // every die idle, and both counts seen
    env.wait_cycles(400);
    check_state("idle at the end", -1, 4'd0);
    tot_held  = 0;
    tot_cross = 0;
    for (int d = 0; d < NUM_DIES; d++) begin
      tot_held += env.dies[d].n_susp_held_after(0);
      tot_cross += env.dies[d].n_susp_cross_after(0);
    end
    if ((in_part(0) && tot_held == 0) || (in_part(1) && tot_cross == 0))
      fail(
          $sformatf(
          "the die models saw %0d held and %0d crossed suspends, both expected", tot_held, tot_cross
          ));
    // the pages programmed across suspends read back correct
    env.set_array_times(T_R, 1500, 2000);
    foreach (progs[i])
      l.push_back(env.new_read(RING_HOST_RD, int'(progs[i].die), int'(progs[i].row), 0, 8));
    foreach (l[i]) env.submit(l[i]);
    wait_all(4_000_000);
    bnf_report::info(1, name, $sformatf(
                     "%0d DIE_SUSP and %0d DIE_STATE reads checked; %0d held, %0d crossed suspends",
                     n_susp_checked,
                     n_state_checked,
                     tot_held,
                     tot_cross
                     ));
  endtask

endclass
