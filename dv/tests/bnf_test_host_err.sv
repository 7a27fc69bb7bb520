// host_err: SLVERR and DECERR on host data transfers fail only the owning command.
//
// Programs: DECERR on 16 bytes inside sector 3's data, SLVERR on the metadata record of the last
// sector; each completes with HOST_RD_ERR (Basalt-NFC architecture, "Errors": failed before its
// program is dispatched) and its page stays erased, while clean programs to other dies run at the
// same time. Reads: SLVERR on the data of the first codeword of a four-codeword read, DECERR on
// the metadata record of the third codeword of another; each completes with HOST_WR_ERR and only
// the hit codeword in the failed-codeword mask, the other codewords' data checked in host memory,
// while clean reads run beside them. The same reads then run clean and complete OK, and once
// idle every buffer slot is free again (POOL.sts_pool_free). ERR_STATUS shows the host read and
// host write error bits only, and the error log holds one record per failed command with its
// mask.
class bnf_test_host_err extends bnf_test_base;

  function new(bnf_env env);
    super.new("host_err", env);
  endfunction

  virtual task body();
    int row;
    int die_a;
    int die_b;
    bnf_desc d;
    bnf_desc bad_p0;
    bnf_desc bad_p1;
    bnf_desc bad_r0;
    bnf_desc bad_r1;
    logic [31:0] v;
    logic [127:0] recs[$];
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 75);
    env.mem.r_gap_pct = 10;
    env.mem.b_gap_pct = 10;
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 60;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 60;
    env.mem.rd_interleave = 1'b1;
    init_env();
    if (failed()) return;
    die_a = 0;
    die_b = NUM_DIES - 1;
    row = env.make_row(60, 4);
    d = env.new_program(RING_HOST_WR, die_a, row);
    env.submit(d);
    d = env.new_program(RING_HOST_WR, die_b, row);
    env.submit(d);
    wait_all(2_000_000);
    if (failed()) return;
    // Programs with host read errors, clean programs beside them.
    bad_p0 = env.new_program(RING_HOST_WR, die_a, env.make_row(62, 0));
    env.mem.add_err_range(bad_p0.daddr + 3 * SECTOR_DATA_BYTES + 1024,
                          bad_p0.daddr + 3 * SECTOR_DATA_BYTES + 1040, AXI_RESP_DECERR, 1'b1, 1'b0);
    bad_p1 = env.new_program(RING_BG, die_b, env.make_row(62, 1));
    env.mem.add_err_range(bad_p1.maddr + META_REC_BYTES * (bad_p1.cw_count - 1),
                          bad_p1.maddr + META_REC_BYTES * bad_p1.cw_count, AXI_RESP_SLVERR, 1'b1,
                          1'b0);
    env.submit(bad_p0);
    d = env.new_program(RING_HOST_WR, die_b, env.make_row(64, 0));
    env.submit(d);
    env.submit(bad_p1);
    d = env.new_program(RING_BG, die_a, env.make_row(64, 1));
    env.submit(d);
    wait_all(2_000_000);
    env.mem.clear_err_ranges();
    if (failed()) return;
    if (env.dies[die_a].is_programmed(
            env.make_row(62, 0)
        ) || env.dies[die_b].is_programmed(
            env.make_row(62, 1)
        ))
      fail("a program that failed its host read reached the die");
    // Reads with host write errors, clean reads beside them.
    bad_r0 = env.new_read(RING_HOST_RD, die_a, row, 4, 4);
    env.mem.add_err_range(bad_r0.daddr + 256, bad_r0.daddr + 256 + AXI_SB, AXI_RESP_SLVERR, 1'b0,
                          1'b1);
    bad_r1 = env.new_read(RING_BG, die_b, row, 0, 4);
    env.mem.add_err_range(bad_r1.maddr + 2 * META_REC_BYTES, bad_r1.maddr + 3 * META_REC_BYTES,
                          AXI_RESP_DECERR, 1'b0, 1'b1);
    env.submit(bad_r0);
    d = env.new_read(RING_HOST_RD, die_b, row, 2, 2);
    env.submit(d);
    env.submit(bad_r1);
    d = env.new_read(RING_BG, die_a, row, 0, 3);
    env.submit(d);
    wait_all(2_000_000);
    env.mem.clear_err_ranges();
    if (failed()) return;
    // The same reads, clean.
    d = env.new_read(RING_HOST_RD, die_a, row, 4, 4);
    env.submit(d);
    d = env.new_read(RING_BG, die_b, row, 0, 4);
    env.submit(d);
    wait_all(2_000_000);
    if (failed()) return;
    env.wait_cycles(500);
    env.fw.rd(R_POOL, v);
    if (int'(v[23:16]) != BUF_SLOTS)
      fail($sformatf("POOL %08h: %0d slots free when idle, expected %0d", v, v[23:16], BUF_SLOTS));
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h006)
      fail($sformatf("ERR_STATUS %08h, expected the host read and host write bits only", v));
    env.fw.read_log(recs);
    if (recs.size() != 4) fail($sformatf("error log holds %0d records, expected 4", recs.size()));
    foreach (recs[i]) begin
      logic [15:0] cid;
      logic [ 7:0] st;
      cid = recs[i][15:0];
      st  = recs[i][23:16];
      if (cid == bad_p0.cid || cid == bad_p1.cid) begin
        if (st != ST_HOST_RD_ERR)
          fail($sformatf("log record of program %04h: status %02h", cid, st));
      end else if (cid == bad_r0.cid || cid == bad_r1.cid) begin
        if (st != ST_HOST_WR_ERR || recs[i][71:64] != ((cid == bad_r0.cid) ? 8'h01 : 8'h04))
          fail($sformatf("log record of read %04h: status %02h mask %02h", cid, st, recs[i][71:64]
               ));
      end else begin
        fail($sformatf("log record of command %04h, status %02h", cid, st));
      end
    end
  endtask

endclass
