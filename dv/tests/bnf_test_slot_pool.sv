// slot_pool: staged programs exhaust the write pool; reads keep the read pool minimum.
//
// POOL_READ_MIN is set to a non-default value that leaves a write pool of two pages (one at
// boot). A long erase keeps die 0 busy while more programs to die 0 are posted than the write
// pool can stage: they are staged (Buffer manager, "Slot credits": a write-pool allocation of n
// slots is accepted only if free - n >= POOL_READ_MIN + PROG_MAX, PROG_MAX = 3 the progress
// reserve) and wait with their slots held. With the write pool exhausted, POOL.sts_pool_free
// must read exactly POOL_READ_MIN + PROG_MAX (a whole page per allocation), and reads of four
// codewords on other dies must complete while the programs still wait. When the erase ends the programs drain; every command completes with its predicted status
// and data, and all slots are free again at the end.
class bnf_test_slot_pool extends bnf_test_base;

  localparam int PROG_MAX = 3;
  localparam int POOL_MIN = ((BUF_SLOTS >= 64) ? BUF_SLOTS - 16 : BUF_SLOTS / 2) - PROG_MAX;
  localparam int POOL_KEEP = POOL_MIN + PROG_MAX;
  localparam int T_BERS = 40000;

  function new(bnf_env env);
    super.new("slot_pool", env);
  endfunction

  virtual task body();
    int row;
    int n_prog;
    int n_held;
    logic [31:0] v;
    bnf_desc d;
    bnf_desc er;
    bnf_desc progs[$];
    bnf_desc reads[$];
    int rd_dies[$];
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.fw.pool_read_min = POOL_MIN;
    init_env();
    if (failed()) return;
    row = env.make_row(70, 3);
    // Read dies: die 1 and the first die of up to four other channels.
    rd_dies.push_back(1);
    for (int c = 1; c < NUM_CH && c <= 4; c++) rd_dies.push_back(c * DIES_PER_CH);
    foreach (rd_dies[k]) begin
      d = env.new_program(RING_HOST_WR, rd_dies[k], row);
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    env.fw.rd(R_POOL, v);
    if (int'(v[7:0]) != POOL_MIN || int'(v[23:16]) != BUF_SLOTS)
      fail($sformatf(
           "POOL %08h: expected pool_read_min %0d and %0d slots free", v, POOL_MIN, BUF_SLOTS));
    env.dies[0].t_bers = T_BERS;
    er = env.new_erase(RING_MAINT, 0, env.make_row(72, 0));
    env.submit(er);
    env.wait_cycles(1000);
    // More programs than the write pool holds, all waiting for die 0. At most NUM_TAGS - 2 so that
    // tags are left for the reads.
    n_held = (BUF_SLOTS - POOL_KEEP) / env.fw.cw_per_page;
    n_prog = n_held + 2;
    if (n_prog > NUM_TAGS - 3) n_prog = NUM_TAGS - 3;
    for (int i = 0; i < n_prog; i++) begin
      d = env.new_program((i & 1) ? RING_BG : RING_HOST_WR, 0, env.make_row(74 + 2 * i, 0));
      progs.push_back(d);
      env.submit(d);
    end
    env.wait_cycles(20_000);
    env.fw.rd(R_POOL, v);
    bnf_report::info(1, name, $sformatf("%0d programs waiting, POOL %08h", n_prog, v));
    if (n_prog > n_held && int'(v[23:16]) != POOL_KEEP)
      fail($sformatf(
           "write pool exhausted: %0d slots free, expected POOL_READ_MIN + PROG_MAX %0d",
           v[23:16],
           POOL_KEEP
           ));
    if (int'(v[23:16]) < POOL_KEEP)
      fail($sformatf(
           "%0d slots free: staged writes took the read pool minimum %0d or the reserve",
           v[23:16],
           POOL_MIN
           ));
    // Reads of other dies while the programs hold their slots.
    for (int i = 0; i < 2 * rd_dies.size(); i++) begin
      d = env.new_read((i & 1) ? RING_BG : RING_HOST_RD, rd_dies[i%rd_dies.size()], row,
                       (i * 3) % 5, 4);
      reads.push_back(d);
      env.submit(d);
    end
    foreach (reads[i]) begin
      bit ok;
      env.wait_cid(reads[i].cid, 200_000, ok);
      if (!ok)
        fail($sformatf("read without completion while programs hold slots: %s", reads[i].sprint()));
    end
    if (failed()) return;
    if (env.completed.exists(int'(er.cid)))
      fail("the erase ended before the reads: the test did not hold the write pool exhausted");
    foreach (progs[i]) begin
      if (env.completed.exists(int'(progs[i].cid)))
        fail($sformatf("a program completed while its die was erasing: %s", progs[i].sprint()));
    end
    wait_all(3_000_000);
    if (failed()) return;
    env.wait_cycles(500);
    env.fw.rd(R_POOL, v);
    if (int'(v[23:16]) != BUF_SLOTS)
      fail($sformatf("POOL %08h: %0d slots free when idle, expected %0d", v, v[23:16], BUF_SLOTS));
  endtask

endclass
