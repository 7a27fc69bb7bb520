// mixed_random: random mixed traffic on a fixed seed across every ring and die.
//
// Host reads (ring 0) and background reads (ring 2) of programmed pages with random codeword
// ranges, bursts of 4 KiB host reads to one block (cache-read chains), programs of fresh pages
// (rings 1 and 2), programs of the same page on both planes at once (multi-plane pairs), block
// erases and maintenance commands (read ID, get and set features at vendor addresses, read
// status; ring 3), with random AXI latency, backpressure on every channel, out-of-order and
// interleaved read data, buffers placed across 4 KiB boundaries, and sparse read errors
// (reliability mode) that bit-flip decoding corrects. A block with a program or erase
// outstanding has nothing else outstanding (reads of a block may overlap), and a die at most
// one maintenance command, so the array operations that change a block run in the submission
// order the model predicts in. +CMDS=<n> sets the number of commands, +MAX_OUT=<n> the
// outstanding limit.
class bnf_test_mixed_random extends bnf_test_base;

  typedef struct {
    int die;
    int block;
  } blk_t;

  int blocks_per_die;
  int blk_of_die[int][$];  // die -> blocks used
  int next_page[longint];  // die << 12 | block -> next page to program
  int programmed[longint][$];  // die << 12 | block -> pages programmed
  int busy_blk[longint];  // die << 12 | block -> cid of its outstanding program or erase
  int rd_cids[longint][$];  // die << 12 | block -> cids of its outstanding reads
  int busy_maint[int];  // die -> cid of its outstanding maintenance command
  int n_kind[string];
  int n_submitted;

  function new(bnf_env env);
    super.new("mixed_random", env);
  endfunction

  function longint bkey(int die, int block);
    return (longint'(die) << 12) | block;
  endfunction

  // Frees the blocks and dies whose command has completed.
  function void refresh();
    longint ks[$];
    int ds[$];
    foreach (busy_blk[k]) if (env.completed.exists(busy_blk[k])) ks.push_back(k);
    foreach (ks[i]) busy_blk.delete(ks[i]);
    foreach (rd_cids[k]) begin
      int left[$];
      foreach (rd_cids[k][i])
      if (!env.completed.exists(rd_cids[k][i])) left.push_back(rd_cids[k][i]);
      rd_cids[k] = left;
    end
    foreach (busy_maint[d]) if (env.completed.exists(busy_maint[d])) ds.push_back(d);
    foreach (ds[i]) busy_maint.delete(ds[i]);
  endfunction

  // A block for a program or an erase has nothing outstanding; one for reads no program or
  // erase (reads of one block may run in any order among themselves).
  function bit writable(longint k);
    return !busy_blk.exists(k) && (!rd_cids.exists(k) || rd_cids[k].size() == 0);
  endfunction

  function bit pick_free_block(output int die, output int block, input bit need_programmed,
                               input bit need_space, input bit for_read = 1'b0);
    for (int tries = 0; tries < 64; tries++) begin
      longint k;
      die = env.rng.range(0, NUM_DIES - 1);
      block = blk_of_die[die][env.rng.range(0, blocks_per_die-1)];
      k = bkey(die, block);
      if (for_read ? busy_blk.exists(k) : !writable(k)) continue;
      if (need_programmed && (!programmed.exists(k) || programmed[k].size() == 0)) continue;
      if (need_space && next_page[k] >= 256) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  task do_read();
    int die;
    int block;
    int page;
    int cws;
    int cwc;
    longint k;
    bnf_desc d;
    if (!pick_free_block(die, block, 1'b1, 1'b0, 1'b1)) return;
    k = bkey(die, block);
    page = programmed[k][env.rng.range(0, programmed[k].size()-1)];
    cws = env.rng.range(0, env.fw.cw_per_page - 1);
    cwc = env.rng.range(1, env.fw.cw_per_page - cws);
    if (env.rng.chance(50)) begin
      cws = env.rng.range(0, (env.fw.cw_per_page / 2) - 1) * 2;
      cwc = 2;
    end
    d = env.new_read(env.rng.chance(70) ? RING_HOST_RD : RING_BG, die, env.make_row(block, page),
                     cws, cwc);
    rd_cids[k].push_back(int'(d.cid));
    n_kind["read"]++;
    n_submitted++;
    env.submit(d);
  endtask

  // Two to four 4 KiB host reads of one die's block at once, so the scheduler can chain them
  // with cache reads.
  task do_read_burst();
    int die;
    int block;
    int n;
    longint k;
    if (!pick_free_block(die, block, 1'b1, 1'b0, 1'b1)) return;
    k = bkey(die, block);
    n = env.rng.range(2, 4);
    for (int i = 0; i < n; i++) begin
      bnf_desc d;
      int page;
      page = programmed[k][env.rng.range(0, programmed[k].size()-1)];
      d = env.new_read(
          RING_HOST_RD,
          die,
          env.make_row(
              block, page
          ),
          2 * env.rng.range(
              0, env.fw.cw_per_page / 2 - 1
          ),
          2
      );
      rd_cids[k].push_back(int'(d.cid));
      n_kind["read (burst)"]++;
      n_submitted++;
      env.submit(d);
    end
  endtask

  // The same page of both blocks of a plane pair (blocks 2j and 2j + 1 of a die) programmed
  // at once, so the scheduler can pair them into one multi-plane program.
  task do_pair_program();
    int die;
    int j;
    longint k0;
    longint k1;
    int b0;
    die = env.rng.range(0, NUM_DIES - 1);
    j   = env.rng.range(0, blocks_per_die / 2 - 1);
    b0  = blk_of_die[die][2*j];
    k0  = bkey(die, b0);
    k1  = bkey(die, b0 + 1);
    if (!writable(k0) || !writable(k1) || next_page[k0] != next_page[k1] || next_page[k0] >= 256)
      return;
    for (int pl = 0; pl < 2; pl++) begin
      bnf_desc d;
      longint  k;
      k = pl ? k1 : k0;
      d = env.new_program(RING_HOST_WR, die, env.make_row(b0 + pl, next_page[k]));
      programmed[k].push_back(next_page[k]);
      next_page[k]++;
      busy_blk[k] = int'(d.cid);
      n_kind["program (pair)"]++;
      n_submitted++;
      env.submit(d);
    end
  endtask

  task do_program();
    int die;
    int block;
    longint k;
    bnf_desc d;
    if (!pick_free_block(die, block, 1'b0, 1'b1)) return;
    k = bkey(die, block);
    d = env.new_program(env.rng.chance(70) ? RING_HOST_WR : RING_BG, die,
                        env.make_row(block, next_page[k]));
    programmed[k].push_back(next_page[k]);
    next_page[k]++;
    busy_blk[k] = int'(d.cid);
    n_kind["program"]++;
    n_submitted++;
    env.submit(d);
  endtask

  task do_erase();
    int die;
    int block;
    longint k;
    bnf_desc d;
    if (!pick_free_block(die, block, 1'b1, 1'b0)) return;
    k = bkey(die, block);
    d = env.new_erase(RING_MAINT, die, env.make_row(block, 0));
    programmed[k].delete();
    next_page[k] = 0;
    busy_blk[k]  = int'(d.cid);
    n_kind["erase"]++;
    n_submitted++;
    env.submit(d);
  endtask

  task do_maint();
    int die;
    bnf_desc d;
    int sel;
    die = env.rng.range(0, NUM_DIES - 1);
    if (busy_maint.exists(die)) return;
    sel = env.rng.range(0, 3);
    case (sel)
      0: begin
        d = env.new_desc(DOP_READ_ID, RING_MAINT, die);
        d.faddr = env.rng.chance(50) ? 8'h00 : 8'h20;
      end
      1: begin
        d = env.new_desc(DOP_SET_FEAT, RING_MAINT, die);
        d.faddr = 8'h10 + 8'(env.rng.range(0, 7));
        d.fdata = env.rng.next32();
      end
      2: begin
        d = env.new_desc(DOP_GET_FEAT, RING_MAINT, die);
        d.faddr = 8'h10 + 8'(env.rng.range(0, 7));
      end
      default: begin
        d = env.new_desc(DOP_READ_STATUS, RING_MAINT, die);
      end
    endcase
    busy_maint[die] = int'(d.cid);
    n_kind[d.opc_name()]++;
    n_submitted++;
    env.submit(d);
  endtask

  virtual task body();
    int n_cmds;
    int max_out;
    env.set_array_times(plusarg_int("T_R", 400), plusarg_int("T_PROG", 1500), 2500);
    env.err.mode = ERR_RELIAB;
    // About 5 errors per codeword at the optimum offset (sigma 0.29), within bit-flip reach
    env.err.sigma = real'(plusarg_int("SIGMA_MILLI", 290)) / 1000.0;
    env.mem.ready_pct = 75;
    env.mem.r_gap_pct = 15;
    env.mem.b_gap_pct = 15;
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 80;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 60;
    env.mem.rd_interleave = 1'b1;
    // Four codewords per page (PAGE_CFG) keep the run to a few minutes; +CW_PER_PAGE changes it.
    env.fw.cw_per_page = plusarg_int("CW_PER_PAGE", 4);
    n_cmds = plusarg_int("CMDS", (NUM_DIES >= 32) ? 64 : 40);
    max_out = plusarg_int("MAX_OUT", NUM_TAGS + NUM_TAGS / 2);
    blocks_per_die = 4;
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int b = 0; b < blocks_per_die; b++) begin
        int block;
        // Blocks 2j and 2j + 1 of a die: the two planes' blocks of a pair
        block = (b & 1) ? blk_of_die[d][b-1] + 1 : 2 * env.rng.range(8, 2000);
        blk_of_die[d].push_back(block);
        next_page[bkey(d, block)] = 0;
      end
    end
    init_env();
    if (failed()) return;
    // Every die gets a programmed page first, so reads have something to read: page 0 of
    // both blocks of the first plane pair on even dies, of its first block on odd dies.
    for (int d = 0; d < NUM_DIES; d++) begin
      for (int b = 0; b < 2 - (d % 2); b++) begin
        longint  k;
        bnf_desc p;
        k = bkey(d, blk_of_die[d][b]);
        p = env.new_program((b == 0) ? RING_HOST_WR : RING_BG, d,
                            env.make_row(blk_of_die[d][b], 0));
        programmed[k].push_back(0);
        next_page[k] = 1;
        n_kind["program"]++;
        env.submit(p);
      end
    end
    wait_all(4_000_000);
    if (failed()) return;
    n_submitted = 0;
    while (n_submitted < n_cmds && !failed()) begin
      int w;
      int n_before;
      refresh();
      if (env.sb.pend.size() >= max_out) begin
        env.wait_cycles(64);
        continue;
      end
      n_before = n_submitted;
      w = env.rng.range(0, 99);
      if (w < 35) do_read();
      else if (w < 45) do_read_burst();
      else if (w < 60) do_program();
      else if (w < 68) do_pair_program();
      else if (w < 80) do_erase();
      else do_maint();
      // Nothing was free: let time pass before trying again.
      if (n_submitted == n_before) env.wait_cycles(16);
      if (env.rng.chance(30)) env.wait_cycles(env.rng.range(1, 200));
    end
    wait_all(6_000_000);
    foreach (n_kind[k]) bnf_report::info(1, name, $sformatf("%0d %s commands", n_kind[k], k));
    if (!failed() && env.sb.n_sectors_checked == 0) fail("no sector was checked");
  endtask

endclass
