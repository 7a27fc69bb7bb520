// bnf_test_read_level_sweep_base: what the read-level sweep tests share.
//
// The settings of bnf_test_rlt_base (the ladder, reliability mode, a sweep list of eight sets
// one offset step apart, -4 .. +3, with distinct values in the other feature bytes, tracking
// on) and the AXI write log. A sweep (opcode 09h, the Read-level tracking page, "Sweep
// command") goes to the erase/maintenance ring with one codeword, code 0, and a result area
// aligned to 32 bytes that is filled with a pattern first. After its completion check_sweep
// compares it with the reference model (bnf_tlm_rlt): the scoreboard has compared status and
// word 1; here the result area (the model's 32 bytes, written once and before the completion
// entry; untouched when the sweep failed), and the die's array reads of the swept row (n
// reads at RLT_SET[0 .. n-1] in that order, offset and feature bytes, each preceded by a set
// features of its set since the die's previous array read, whatever the die's set was). The
// ones counts of codeword reports recorded during sweeps are compared with the model's counts
// of the sweep they belong to (the page does not say whether sweep reads appear on ph_cw; when
// they do, the k-th report of the codeword must carry c_k).
virtual class bnf_test_read_level_sweep_base extends bnf_test_rlt_base;

  localparam byte unsigned RES_FILL = 8'hE7;

  typedef struct {
    bnf_desc     d;
    int          rd_mark;    // the die's read_log size at submission
    int          feat_mark;
    int unsigned bus_mark;   // the die's bus cycles at submission
    int          rcmd_mark;  // the die's read_cmd_t size at submission
    realtime     t_sub;
  } sw_rec_t;

  sw_rec_t sw_q[$];
  int n_sweeps_checked;
  int n_res_checked;
  int n_sweep_reads_checked;
  int n_sweep_ones_checked;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  // Before init_env: the tracking settings and the write log.
  function void setup_sweep();
    setup_rlt(1'b0);
    env.mem.record_writes = 1'b1;
  endfunction

  // A sweep of codeword cw of (die, row): apply as given, a result area unless with_res is 0.
  function bnf_desc new_sweep(int die, int row, int cw, bit apply, bit with_res = 1'b1);
    bnf_desc d;
    d = env.new_desc(DOP_SWEEP, RING_MAINT, die);
    d.row = row[19:0];
    d.cw_start = cw;
    d.cw_count = 1;
    d.code = 0;
    d.apply = apply;
    if (with_res) d.daddr = (env.alloc_data(64) + 31) & ~64'h1F;
    return d;
  endfunction

  // Submits a sweep (its result area filled with RES_FILL first) and records the die's logs.
  task submit_sweep(bnf_desc d);
    sw_rec_t r;
    r.d = d;
    r.t_sub = $realtime;
    if (d.daddr != 0) env.mem.fill(d.daddr, 32, RES_FILL);
    if (d.die >= 0 && d.die < NUM_DIES) begin
      r.rd_mark   = env.dies[d.die].read_log.size();
      r.feat_mark = env.dies[d.die].feat_log.size();
      r.bus_mark  = env.dies[d.die].n_bus;
      r.rcmd_mark = env.dies[d.die].read_cmd_t.size();
    end
    env.submit(d);
    bnf_report::info(1, name, $sformatf(
                     "submitted %s: model %s", d.sprint(), env.model.rl.sprint(int'(d.cid))));
    sw_q.push_back(r);
  endtask

  // A read of cw_count codewords from cw_start, neither paired nor chained into a cache read
  // (a chain or a pair across block groups would read at one group's set: the Read-level
  // tracking page, "Use in reads and the retry ladder"); kept in rd_cmds.
  task submit_solo_read(int die, int row, int cw_start, int cw_count);
    bnf_desc r;
    r = env.new_read(RING_HOST_RD, die, row, cw_start, cw_count);
    r.nopair = 1'b1;
    r.nocache = 1'b1;
    env.submit(r);
    rd_cmds.push_back(r);
  endtask

  // Set features of the read-offset feature on die since feature-log index mark.
  function int offset_feats_since(int die, int mark);
    int n;
    n = 0;
    for (int f = mark; f < env.dies[die].feat_log.size(); f++)
    if (env.dies[die].feat_log[f].addr == env.dies[die].feat_read_offset) n++;
    return n;
  endfunction

  function int find_sweep(bnf_desc d);
    foreach (sw_q[i]) if (sw_q[i].d == d) return i;
    return -1;
  endfunction

  // The prediction of d while it is outstanding (null once completed).
  function bnf_tlm_pred pend_of(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // Writes recorded on the AXI write log that touch bytes [a, a + n), and the time of the last.
  function int writes_to(longint unsigned a, int n, output realtime t_last);
    int k;
    k = 0;
    t_last = -1.0;
    foreach (env.mem.wr_log[i])
    if (env.mem.wr_log[i].addr < a + n && env.mem.wr_log[i].addr + env.mem.wr_log[i].nbytes > a)
    begin
      k++;
      t_last = env.mem.wr_log[i].time_ns;
    end
    return k;
  endfunction

  // Time of the write of d's completion entry (the last write of its ring slot), or -1.
  function realtime cpl_write_time(bnf_desc d);
    longint unsigned a;
    realtime t;
    if (!env.cpl_of.exists(int'(d.cid))) return -1.0;
    a = env.fw.cq_base + 16 * env.cpl_of[int'(d.cid)].cq_index;
    void'(writes_to(a, 16, t));
    return t;
  endfunction

  // Checks of one completed sweep against the model (see the header).
  function void check_sweep(bnf_desc d);
    bnf_tlm_pred p;
    bnf_cpl c;
    byte unsigned got[];
    int cid;
    int ri;
    bit ok;
    realtime t_res;
    realtime t_cpl;
    int nw;
    cid = int'(d.cid);
    p   = pred_of(d);
    ri  = find_sweep(d);
    if (p == null || !env.cpl_of.exists(cid) || ri < 0) begin
      fail($sformatf("sweep %s has no completion", d.sprint()));
      return;
    end
    c = env.cpl_of[cid];
    // Arrivals of sweep reads that the decode monitor may have recorded under the sweep's tag
    // (if sweep reads show on ph_cw) are not a read's: dropped, so a later read of the tag
    // starts clean.
    for (int i = 0; i < 8; i++) void'(env.sb.trk.take(c.tag(), i));
    if (c.status() != p.status) begin
      fail($sformatf("sweep %s: status %02h, expected %02h", d.sprint(), c.status(), p.status));
      return;
    end
    ok = (p.status == ST_OK) && env.model.rl.sw.exists(cid);
    // The result area
    if (d.daddr != 0) begin
      env.mem.read_bytes(d.daddr, 32, got);
      nw = writes_to(d.daddr, 32, t_res);
      if (ok) begin
        string sg;
        string sx;
        bit bad;
        bad = 1'b0;
        sg  = "";
        sx  = "";
        foreach (got[i]) begin
          // with none the page gives no smallest difference (bytes 20 .. 21)
          if (got[i] != env.model.rl.sw[cid].res[i] &&
              !(env.model.rl.sw[cid].none && (i == 20 || i == 21)))
            bad = 1'b1;
          sg = {sg, $sformatf("%02h", got[i])};
          sx = {sx, $sformatf("%02h", env.model.rl.sw[cid].res[i])};
        end
        if (bad) fail($sformatf("sweep %s: result area %s, expected %s", d.sprint(), sg, sx));
        if (nw != 1)
          fail($sformatf("sweep %s: %0d writes to the result area, expected 1", d.sprint(), nw));
        t_cpl = cpl_write_time(d);
        if (nw >= 1 && !(t_res < t_cpl))
          fail($sformatf(
               "sweep %s: result area written at %0.1f ns, completion entry at %0.1f ns",
               d.sprint(),
               t_res,
               t_cpl
               ));
        n_res_checked++;
      end else begin
        foreach (got[i])
        if (got[i] != RES_FILL) begin
          fail($sformatf(
               "sweep %s (status %02h): result area byte %0d is %02h, not written",
               d.sprint(),
               p.status,
               i,
               got[i]
               ));
          break;
        end
        if (nw != 0)
          fail($sformatf(
               "sweep %s (status %02h): %0d writes to the result area, expected none",
               d.sprint(),
               p.status,
               nw
               ));
      end
    end
    if (ok) check_sweep_reads(sw_q[ri]);
    n_sweeps_checked++;
  endfunction

  // The die's array reads of the swept row since the sweep's submission: RLT_SET[k] for
  // k = 0 .. n-1 in order, each after a set features of RLT_SET[k] since the die's previous
  // array read.
  function void check_sweep_reads(sw_rec_t r);
    bnf_nand_die die;
    int k;
    int cid;
    cid = int'(r.d.cid);
    die = env.dies[r.d.die];
    k   = 0;
    for (int j = r.rd_mark; j < die.read_log.size(); j++) begin
      longint unsigned prev_cycle;
      bit seen;
      if (die.read_log[j].row != int'(r.d.row)) continue;
      if (k >= env.model.rl.sw[cid].n) begin
        fail($sformatf(
             "sweep %s: more than %0d array reads of the row", r.d.sprint(), env.model.rl.sw[cid].n
             ));
        return;
      end
      if (die.read_log[j].offset != env.model.rl.sw[cid].off[k] ||
          die.read_log[j].feat != env.model.rl.sw[cid].feat[k])
        fail($sformatf(
             "sweep %s: read %0d at offset %0d feature %08h, expected %0d %08h",
             r.d.sprint(),
             k,
             die.read_log[j].offset,
             die.read_log[j].feat,
             env.model.rl.sw[cid].off[k],
             env.model.rl.sw[cid].feat[k]
             ));
      prev_cycle = (j == 0) ? 0 : die.read_log[j-1].cycle;
      seen = 1'b0;
      foreach (die.feat_log[f])
      if (die.feat_log[f].addr == die.feat_read_offset &&
          die.feat_log[f].data == env.model.rl.sw[cid].feat[k] &&
          die.feat_log[f].cycle > prev_cycle && die.feat_log[f].cycle <= die.read_log[j].cycle)
        seen = 1'b1;
      if (!seen)
        fail($sformatf(
             "sweep %s: read %0d without a set features of RLT_SET[%0d] before it",
             r.d.sprint(),
             k,
             k
             ));
      k++;
      n_sweep_reads_checked++;
    end
    if (k != env.model.rl.sw[cid].n)
      fail($sformatf(
           "sweep %s: %0d array reads of the row, expected %0d",
           r.d.sprint(),
           k,
           env.model.rl.sw[cid].n
           ));
  endfunction

  // The ones-count records since the last call: each a report of a swept codeword, or of a
  // codeword of one of the test's own reads (rd_cmds; in the part with a suspended program a
  // read runs while the sweep waits, and its reports carry their counts too, checked with the
  // read by the scoreboard): the k-th report of a sweep's codeword must carry c_k of the model.
  function void check_sweep_ones();
    int seen[int];
    foreach (bnf_dec_mon_pkg::ones_q[i]) begin
      bnf_dec_mon_pkg::ones_t e;
      int die;
      int cid;
      int k;
      e   = bnf_dec_mon_pkg::ones_q[i];
      die = e.ch * DIES_PER_CH + e.ce;
      cid = -1;
      foreach (sw_q[j])
      if (sw_q[j].d.die == die && int'(sw_q[j].d.row) == e.row && sw_q[j].d.cw_start == e.cw &&
          env.model.rl.sw.exists(
              int'(sw_q[j].d.cid)
          ))
        cid = int'(sw_q[j].d.cid);
      if (cid < 0) begin
        bit own_read;
        own_read = 1'b0;
        foreach (rd_cmds[j])
        if (rd_cmds[j].die == die && int'(rd_cmds[j].row) == e.row &&
            e.cw >= rd_cmds[j].cw_start && e.cw < rd_cmds[j].cw_start + rd_cmds[j].cw_count)
          own_read = 1'b1;
        if (own_read) continue;
        fail($sformatf(
             "ones count of die %0d row %05h cw %0d during sweeps: no sweep of it", die, e.row, e.cw
             ));
        continue;
      end
      k = seen.exists(cid) ? seen[cid] : 0;
      seen[cid] = k + 1;
      if (k >= env.model.rl.sw[cid].n)
        fail($sformatf(
             "ones count of die %0d row %05h cw %0d: report %0d of a sweep of %0d reads",
             die,
             e.row,
             e.cw,
             k,
             env.model.rl.sw[cid].n
             ));
      else if (e.ones != env.model.rl.sw[cid].cnt[k])
        fail($sformatf(
             "ones count of die %0d row %05h cw %0d, sweep read %0d: %0d, expected %0d",
             die,
             e.row,
             e.cw,
             k,
             e.ones,
             env.model.rl.sw[cid].cnt[k]
             ));
      else n_sweep_ones_checked++;
    end
    bnf_dec_mon_pkg::ones_q.delete();
  endfunction

  // The optimum offset of a programmed page from the die model's cells (the offset in -8 .. +8
  // with the fewest raw bit errors over its codewords), independently of any sweep.
  function int cell_optimum(int die, int row, output int nerr);
    byte unsigned b[];
    longint k;
    int n;
    k = env.model.key(die, row);
    n = env.model.cw_bytes[0] * env.fw.cw_per_page;
    b = new[n];
    foreach (b[i]) b[i] = env.model.img.exists(k) ? env.model.img[k][i] : 8'hFF;
    if (env.model.img.exists(k)) env.err.cells(die, row, 0, b);
    return env.err.optimum_cells(die, row, 0, b, -8, 8, nerr);
  endfunction

  // Waits until the die has issued n more array read commands (read_cmd_t) than mark; fails
  // after max_cycles.
  task wait_array_reads(int die, int mark, int n, int unsigned max_cycles, output bit ok);
    int unsigned t;
    t  = 0;
    ok = 1'b0;
    while (env.dies[die].read_cmd_t.size() < mark + n) begin
      env.wait_cycles(8);
      t += 8;
      if (t >= max_cycles) begin
        fail($sformatf(
             "die %0d: %0d array reads within %0d cycles, expected %0d",
             die,
             env.dies[die].read_cmd_t.size() - mark,
             max_cycles,
             n
             ));
        return;
      end
    end
    ok = 1'b1;
  endtask

  // Array read commands of row on die since the mark.
  function int row_reads_since(int die, int mark, int row);
    int n;
    n = 0;
    for (int i = mark; i < env.dies[die].read_cmd_row.size(); i++)
    if (env.dies[die].read_cmd_row[i] == row) n++;
    return n;
  endfunction

endclass
