// wcrc_err: a codeword corrupted in the buffer fails the write-path CRC check.
//
// A long erase keeps die 0 busy while a program to die 0 is staged. The test finds the program's
// first codeword in the codeword buffer RAM through a backdoor (bnf_test_base: a hierarchical
// reference into bank 0's RAM wrapper) and flips one data bit of it, in the checkers' shadow
// copies too. Expected (Channel sequencer, "Write-path CRC"; Interfaces, "Status codes"): the
// sequencer skips the program confirm (no 10h), resets the die (FFh), and the command completes
// with INT_DATA_ERR; the page is not programmed. A clean program to another die at the same time
// completes OK. ERR_STATUS shows the write-path CRC bit, the error log the record; then the same
// program posted again completes OK and reads back.
class bnf_test_wcrc_err extends bnf_test_base;

  localparam int T_BERS = 16000;

  function new(bnf_env env);
    super.new("wcrc_err", env);
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  virtual task body();
    int row;
    int slot;
    int resets0;
    int progs0;
    logic [31:0] v;
    logic [127:0] recs[$];
    bnf_desc d;
    bnf_desc p;
    bnf_desc er;
    bnf_tlm_pred pp;
    env.set_array_times(400, 1200, 2000);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    row = env.make_row(170, 0);
    env.dies[0].t_bers = T_BERS;
    er = env.new_erase(RING_MAINT, 0, env.make_row(172, 0));
    env.submit(er);
    env.wait_cycles(500);
    p = env.new_program(RING_HOST_WR, 0, row);
    env.submit(p);
    pp = find_pred(p);
    if (pp == null) begin
      fail("no prediction for the program");
      return;
    end
    pp.status = ST_INT_DATA_ERR;
    env.model.img.delete(env.model.key(0, row));
    d = env.new_program(RING_BG, NUM_DIES - 1, row);
    env.submit(d);
    // Wait for the staged codeword, then corrupt one bit of it.
    slot = -1;
    for (int t = 0; t < 400 && slot < 0; t++) begin
      env.wait_cycles(50);
      slot = buf_find_slot(p);
    end
    if (slot < 0) begin
      fail("the program's first codeword never appeared in the codeword buffer");
      return;
    end
    // Let the staging and the encoder finish before the flip (nothing rewrites data words).
    env.wait_cycles(2000);
    if (env.completed.exists(int'(er.cid))) begin
      fail("the erase ended before the codeword was corrupted; the test lost its window");
      return;
    end
    buf_flip_bit(slot);
    resets0 = env.dies[0].n_resets;
    progs0  = env.dies[0].n_progs;
    wait_all(1_000_000);
    if (failed()) return;
    if (env.dies[0].is_programmed(row)) fail("the corrupted page was programmed");
    if (env.dies[0].n_progs != progs0) fail("the corrupted program was confirmed (10h)");
    if (env.dies[0].n_resets != resets0 + 1)
      fail($sformatf(
           "%0d die resets after the CRC mismatch, expected 1", env.dies[0].n_resets - resets0));
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h100) fail($sformatf("ERR_STATUS %08h, expected the write-path CRC bit", v));
    env.fw.read_log(recs);
    if (recs.size() != 1 || recs[0][15:0] != p.cid || recs[0][23:16] != ST_INT_DATA_ERR)
      fail($sformatf(
           "error log: %0d records, first %032h", recs.size(), (recs.size() != 0) ? recs[0] : 128'h0
           ));
    // The same program again, clean, and read back.
    d = env.new_program(RING_HOST_WR, 0, row);
    run_one(d, 1_000_000);
    d = env.new_read(RING_HOST_RD, 0, row, 0, 2);
    run_one(d, 1_000_000);
  endtask

endclass
