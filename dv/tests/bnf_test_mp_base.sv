// bnf_test_mp_base: what the multi-plane and cache-read tests share.
//
// Pages placed on a die through its backdoor as the reference model encodes them (preload),
// a blocker that keeps a die busy so that the commands behind it queue up together (the
// scheduler pairs and chains only what sits in its queue window, Die scheduler, "Multi-plane
// pairing" and "Cache-read chaining"), the override of a prediction for a command that fails
// on purpose (abort), and the rows of the two planes: plane = block[0], page = row[7:0].
virtual class bnf_test_mp_base extends bnf_test_base;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  // Row of page pg in block blk of plane pl (blk is the plane-0 block number, even).
  function int prow(int blk, int pl, int pg);
    return env.make_row(2 * blk + pl, pg);
  endfunction

  // A page written as the block would program it, through the die model's backdoor.
  function void preload(int die, int row);
    bnf_desc d;
    byte unsigned img[];
    d = env.new_desc(DOP_PROGRAM, RING_HOST_WR, die);
    d.row = row[19:0];
    d.cw_count = env.fw.cw_per_page;
    d.data = new[SECTOR_DATA_BYTES * d.cw_count];
    d.meta = new[SECTOR_META_BYTES * d.cw_count];
    foreach (d.data[i]) d.data[i] = env.rng.byte8();
    foreach (d.meta[i]) d.meta[i] = env.rng.byte8();
    env.model.encode_page(d, img);
    env.model.img[env.model.key(die, row)] = img;
    env.dies[die].pages[row] = img;
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // The command completes with status st instead of the model's prediction; what it wrote to
  // host memory and word 1 are not checked.
  function void expect_loose(bnf_desc d, logic [7:0] st);
    bnf_tlm_pred p;
    p = find_pred(d);
    if (p == null) begin
      fail($sformatf("no prediction for %s", d.sprint()));
      return;
    end
    p.status = st;
    p.chk_info = 1'b0;
    p.predictable = 1'b0;
  endfunction

  // Waits until the die is busy (an array operation started on it).
  task wait_die_busy(int die, int unsigned max_cycles);
    int unsigned n;
    n = 0;
    while (env.dies[die].rdy() && n < max_cycles) begin
      env.wait_cycles(8);
      n += 8;
    end
    if (n >= max_cycles) fail($sformatf("die %0d never became busy", die));
  endtask

  // Aborts command cid through ABORT and returns whether a tag was found (ABORT_STATUS).
  task abort_cid(logic [15:0] cid, output bit found);
    logic [31:0] v;
    env.fw.wr(R_ABORT, {16'h0, cid});
    for (int i = 0; i < 50; i++) begin
      env.fw.rd(R_ABORT_STATUS, v);
      if (!v[0]) break;
    end
    found = v[1];
  endtask

  task wait_cw(bnf_desc d, int unsigned max_cycles = 2_000_000);
    bit ok;
    env.wait_cid(d.cid, max_cycles, ok);
    if (!ok) fail($sformatf("no completion for %s within %0d cycles", d.sprint(), max_cycles));
  endtask

endclass
