// pe_fail: program and erase status fail.
//
// The die model's fault counts make the next program of one die and the next erase of another
// end with the status FAIL bit; the reference model is given the same counts. Expected
// (Interfaces, "Status codes"; Queue manager, "Pieces and status"): PROG_FAIL and
// ERASE_FAIL, a read status afterwards shows FAIL, the next program and erase of those dies
// complete OK, and the block whose erase failed still holds its data (a read returns it).
// DIE_ERR counts one program fail and one erase fail on their dies and nothing elsewhere,
// ERR_STATUS shows the program/erase fail bit, and the error log holds both records.
class bnf_test_pe_fail extends bnf_test_base;

  function new(bnf_env env);
    super.new("pe_fail", env);
  endfunction

  virtual task body();
    int die_a;
    int die_b;
    int row;
    logic [31:0] v;
    logic [127:0] recs[$];
    bnf_desc d;
    bnf_desc bad_p;
    bnf_desc bad_e;
    env.set_array_times(400, 1200, 2000);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    die_a = NUM_DIES - 1;
    die_b = (NUM_DIES > 2) ? 1 : 0;
    row = env.make_row(160, 0);
    d = env.new_program(RING_HOST_WR, die_b, row);
    env.submit(d);
    wait_all(1_000_000);
    if (failed()) return;
    // Program fail
    env.dies[die_a].prog_fail_n = 1;
    env.model.prog_fail_n[die_a] = 1;
    bad_p = env.new_program(RING_HOST_WR, die_a, env.make_row(162, 0));
    run_one(bad_p, 1_000_000);
    if (env.dies[die_a].is_programmed(int'(bad_p.row)))
      fail("the program that failed holds data on the die");
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, die_a);
    run_one(d, 1_000_000);
    d = env.new_program(RING_BG, die_a, env.make_row(162, 1));
    run_one(d, 1_000_000);
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, die_a);
    run_one(d, 1_000_000);
    // Erase fail: the block keeps its page
    env.dies[die_b].erase_fail_n = 1;
    env.model.erase_fail_n[die_b] = 1;
    bad_e = env.new_erase(RING_MAINT, die_b, row);
    run_one(bad_e, 1_000_000);
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, die_b);
    run_one(d, 1_000_000);
    d = env.new_read(RING_HOST_RD, die_b, row, 0, 2);
    run_one(d, 1_000_000);
    d = env.new_erase(RING_MAINT, die_b, row);
    run_one(d, 1_000_000);
    if (failed()) return;
    for (int k = 0; k < NUM_DIES; k++) begin
      logic [31:0] e;
      e = 32'h0;
      if (k == die_a) e[7:0] = 8'd1;
      if (k == die_b) e[15:8] = 8'd1;
      env.fw.rd(R_DIE_ERR + 16'(4 * k), v);
      if (v != e) fail($sformatf("DIE_ERR[%0d] %08h, expected %08h", k, v, e));
    end
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h020) fail($sformatf("ERR_STATUS %08h, expected the fail bit only", v));
    env.fw.read_log(recs);
    if (recs.size() != 2) fail($sformatf("error log holds %0d records, expected 2", recs.size()));
    foreach (recs[i]) begin
      if (!((recs[i][15:0] == bad_p.cid && recs[i][23:16] == ST_PROG_FAIL &&
             int'(recs[i][59:52]) == die_a) ||
            (recs[i][15:0] == bad_e.cid && recs[i][23:16] == ST_ERASE_FAIL &&
             int'(recs[i][59:52]) == die_b)))
        fail($sformatf(
             "log record %0d: id %04h status %02h die %0d",
             i,
             recs[i][15:0],
             recs[i][23:16],
             recs[i][59:52]
             ));
    end
  endtask

endclass
