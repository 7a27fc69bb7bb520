// axi_errors: SLVERR and DECERR on a descriptor fetch, on a program's host data and on a read's
// host writes; only the owning command fails. Two rounds, the second with the responses swapped.
//
// Each error range covers one command's bytes only, and a clean command of the same kind runs
// beside it. Expected: FETCH_ERR naming ring and slot (command id FFFFh), HOST_RD_ERR for the
// program (its page is not programmed), HOST_WR_ERR for the read with only the hit codeword in
// the failed-codeword mask; every other command completes OK with its data checked. Then
// ERR_STATUS shows the fetch, host read and host write error bits, irq_err is high until they
// are cleared, and the error log holds a record of each failed command.
class bnf_test_axi_errors extends bnf_test_base;

  function new(bnf_env env);
    super.new("axi_errors", env);
  endfunction

  bnf_desc bad_prog[2];
  bnf_desc bad_read[2];
  int      die_a;
  int      die_b;

  // Round k: the fetch, host read and host write errors, with the response rsp for the fetch
  // and the host write and the other error response for the host read.
  task round(int k, logic [1:0] rsp);
    bnf_desc d;
    bnf_desc ok_read;
    int slot;
    longint unsigned a;
    logic [1:0] other;
    other = (rsp == AXI_RESP_SLVERR) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
    // Descriptor fetch: the next slot of the maintenance ring answers rsp, the one after it
    // is clean.
    slot = env.fw.sq_tail[RING_MAINT];
    a = env.fw.sq_base[RING_MAINT] + DESC_BYTES * slot;
    env.mem.add_err_range(a, a + DESC_BYTES, rsp, 1'b1, 1'b0);
    d = env.new_desc(DOP_READ_ID, RING_MAINT, die_a);
    env.submit(d);
    d = env.new_desc(DOP_READ_ID, RING_MAINT, die_b);
    env.submit(d);
    wait_all(400_000);
    env.mem.clear_err_ranges();
    if (failed()) return;

    // Host read for a program: one metadata record answers the other response; a clean
    // program beside it.
    bad_prog[k] = env.new_program(RING_HOST_WR, die_a, env.make_row(40, 1 + k));
    env.mem.add_err_range(bad_prog[k].maddr + 32, bad_prog[k].maddr + 64, other, 1'b1, 1'b0);
    env.submit(bad_prog[k]);
    d = env.new_program(RING_BG, die_b, env.make_row(41, 1 + k));
    env.submit(d);
    wait_all(2_000_000);
    env.mem.clear_err_ranges();
    if (failed()) return;
    if (env.dies[die_a].is_programmed(env.make_row(40, 1 + k)))
      fail("the program that failed its host read was programmed anyway");

    // Host write for a read: the data of its second codeword answers rsp.
    bad_read[k] = env.new_read(RING_HOST_RD, (k == 0) ? die_a : die_b,
                               env.make_row((k == 0) ? 40 : 41, 0), 2, 2);
    env.mem.add_err_range(bad_read[k].daddr + SECTOR_DATA_BYTES + 512,
                          bad_read[k].daddr + SECTOR_DATA_BYTES + 528, rsp, 1'b0, 1'b1);
    ok_read = env.new_read(RING_HOST_RD, (k == 0) ? die_b : die_a,
                           env.make_row((k == 0) ? 41 : 40, 0), 0, 2);
    env.submit(bad_read[k]);
    env.submit(ok_read);
    wait_all(2_000_000);
    env.mem.clear_err_ranges();
  endtask

  virtual task body();
    bnf_desc p0;
    bnf_desc p1;
    logic [31:0] v;
    logic [127:0] recs[$];
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = 80;
    env.mem.r_gap_pct = 10;
    env.mem.b_gap_pct = 10;
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 40;
    // Four codewords per page (PAGE_CFG) keep the run short; +CW_PER_PAGE changes it.
    env.fw.cw_per_page = plusarg_int("CW_PER_PAGE", 4);
    init_env();
    if (failed()) return;
    die_a = 0;
    die_b = NUM_DIES - 1;
    p0 = env.new_program(RING_HOST_WR, die_a, env.make_row(40, 0));
    p1 = env.new_program(RING_HOST_WR, die_b, env.make_row(41, 0));
    env.submit(p0);
    env.submit(p1);
    wait_all(2_000_000);
    if (failed()) return;
    round(0, AXI_RESP_SLVERR);
    if (failed()) return;
    round(1, AXI_RESP_DECERR);
    if (failed()) return;

    // Error status, interrupt and log
    env.fw.rd(R_ERR_STATUS, v);
    if (v[ERRB_FETCH] !== 1'b1 || v[ERRB_HOST_RD] !== 1'b1 || v[ERRB_HOST_WR] !== 1'b1)
      fail($sformatf("ERR_STATUS %08h: fetch, host read and host write bits expected", v));
    if (env.ctl_vif.irq_err !== 1'b1) fail("irq_err low with unmasked error bits set");
    env.fw.wr(R_ERR_STATUS, 32'h0000_0FFF);
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h0) fail($sformatf("ERR_STATUS %08h after write-one-to-clear", v));
    env.wait_cycles(4);
    if (env.ctl_vif.irq_err !== 1'b0) fail("irq_err high after ERR_STATUS was cleared");
    env.fw.read_log(recs);
    begin
      int n_fetch;
      bit seen_rd [2];
      bit seen_wr [2];
      n_fetch = 0;
      foreach (recs[i]) begin
        if (recs[i][23:16] == ST_FETCH_ERR && recs[i][15:0] == CID_NONE) n_fetch++;
        for (int k = 0; k < 2; k++) begin
          if (recs[i][23:16] == ST_HOST_RD_ERR && recs[i][15:0] == bad_prog[k].cid)
            seen_rd[k] = 1'b1;
          if (recs[i][23:16] == ST_HOST_WR_ERR && recs[i][15:0] == bad_read[k].cid) begin
            seen_wr[k] = 1'b1;
            if (recs[i][71:64] != 8'h02)
              fail($sformatf(
                   "log record of host write error %0d: mask %02h, expected 02", k, recs[i][71:64]
                   ));
          end
        end
      end
      if (n_fetch != 2 || !seen_rd[0] || !seen_rd[1] || !seen_wr[0] || !seen_wr[1])
        fail({
             $sformatf(
                 "error log (%0d records) lacks a record: %0d fetch errors, ", recs.size(), n_fetch
             ),
             $sformatf(
                 "host read %0b%0b, host write %0b%0b",
                 seen_rd[0],
                 seen_rd[1],
                 seen_wr[0],
                 seen_wr[1]
             )
             });
    end
  endtask

endclass
