// error_log: the 16-entry error log, ERR_STATUS, the error interrupt and the per-die counters.
//
// Every failure kind of the Interfaces page, section Status codes, is caused one command at a
// time (so the log order is the completion order): an invalid descriptor; SLVERR and DECERR on a
// descriptor fetch, on a program's host data read, on a read's host data write and on a
// completion write (a lost entry: CQ_TAIL.sts_cq_lost, a record with the lost bit, after the
// failed command's own record); program and erase status fail; a read stuck busy on every
// attempt (TIMEOUT, the die offline, the next command DIE_OFFLINE, a reset brings it back);
// a read uncorrectable after the whole ladder (decode history in the record); a write-path CRC
// mismatch (INT_DATA_ERR), caused as in wcrc_err (one bit of a staged codeword flipped in the
// codeword buffer through a backdoor). Every record read out is compared field by field with
// the reference model's record (bnf_tlm_errlog), its time stamp against the command's
// submission and completion; LOG_DATA0 .. LOG_DATA2 reads do not remove a record, a LOG_DATA3
// read does, and an empty log reads zero (Registers page, Error log). ERR_STATUS and every
// DIE_ERR are compared with the model, irq_err follows ERR_STATUS & ~ERR_MASK under several
// masks and the write-one-to-clear. Then 258 erases of one die fail their status: the log keeps
// the first 16 records, the rest are dropped with ERR_STATUS[10], the erase-fail count
// saturates at 255, and once read out the log takes records again; PERF_CTRL clears the
// counters.
class bnf_test_error_log extends bnf_test_base;

  localparam int N_OVF = 258;  // failing erases of the overflow and saturation phase

  bnf_tlm_errlog lm;
  longint        cyc_ofs;
  int            n_rec_checked;
  int            die_a;
  int            die_b;

  function new(bnf_env env);
    super.new("error_log", env);
    lm = new();
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // Submits d and waits until nothing is outstanding (a fetch error completes with id FFFFh).
  task run_wait(bnf_desc d, int unsigned max_cycles = 1_000_000);
    env.submit(d);
    wait_all(max_cycles);
    lm.sync(env.sb.done_q, env.sb.done_cpl);
  endtask

  // Offset from the CYCLES counter (the records' time stamp) to the harness's core cycle.
  task calibrate();
    logic [31:0] v;
    env.fw.cycles_lo(v);
    cyc_ofs = longint'(env.ctl_vif.cycle) - longint'(v);
  endtask

  // LOG_COUNT against the model, then n records read out: each peeked (LOG_DATA0 .. 2, which
  // must not remove it) and popped (LOG_DATA3), and compared with the model's record.
  task check_log(int n);
    int cnt;
    logic [127:0] r0;
    logic [127:0] r1;
    bnf_tlm_errlog::rec_t e;
    string s;
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    env.fw.log_count(cnt);
    if (cnt != lm.held.size()) begin
      fail($sformatf("LOG_COUNT %0d, the model holds %0d records", cnt, lm.held.size()));
      return;
    end
    for (int i = 0; i < n; i++) begin
      env.fw.read_log_entry(1'b0, r0);
      env.fw.read_log_entry(1'b1, r1);
      if (r0[95:0] !== r1[95:0])
        fail($sformatf("record read twice differs: %024h then %024h", r0[95:0], r1[95:0]));
      if (!lm.pop(e)) begin
        fail("more records read than the model holds");
        return;
      end
      s = lm.compare(r1, e, cyc_ofs);
      if (s != "") fail($sformatf("log %s: %032h:%s", e.what, r1, s));
      n_rec_checked++;
    end
    env.fw.log_count(cnt);
    if (cnt != lm.held.size())
      fail($sformatf("LOG_COUNT %0d after %0d reads, expected %0d", cnt, n, lm.held.size()));
    if (cnt == 0) begin
      for (int k = 0; k < 4; k++) begin
        logic [31:0] v;
        env.fw.rd(R_LOG_DATA0 + 16'(4 * k), v);
        if (v !== 32'h0) fail($sformatf("LOG_DATA%0d of an empty log reads %08h", k, v));
      end
    end
  endtask

  task check_counters(string when);
    logic [31:0] v;
    for (int d = 0; d < NUM_DIES; d++) begin
      env.fw.rd(R_DIE_ERR + 16'(4 * d), v);
      if (v !== lm.die_err_word(d))
        fail($sformatf("%s: DIE_ERR[%0d] %08h, expected %08h", when, d, v, lm.die_err_word(d)));
    end
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] !== lm.err_status)
      fail($sformatf("%s: ERR_STATUS %03h, expected %03h", when, v[11:0], lm.err_status));
  endtask

  // irq_err a few cycles after the last register write: ERR_STATUS & ~ERR_MASK nonzero.
  task check_irq_err(logic [11:0] mask, string when);
    bit exp;
    env.wait_cycles(3);
    exp = (lm.err_status & ~mask) != 0;
    if (env.ctl_vif.irq_err !== exp)
      fail($sformatf(
           "%s: irq_err %0b with ERR_STATUS %03h and ERR_MASK %03h",
           when,
           env.ctl_vif.irq_err,
           lm.err_status,
           mask
           ));
  endtask

  // A descriptor fetch error: the descriptor's slot of ring r answers rsp.
  task fetch_err(int r, logic [1:0] rsp, bnf_desc d);
    longint unsigned a;
    a = env.fw.sq_base[r] + DESC_BYTES * env.fw.sq_tail[r];
    env.mem.add_err_range(a, a + DESC_BYTES, rsp, 1'b1, 1'b0);
    run_wait(d);
    env.mem.clear_err_ranges();
  endtask

  // The completion entry of d is written into a slot that answers rsp: the entry is lost.
  task lost_cpl(bnf_desc d, logic [1:0] rsp);
    longint unsigned a;
    int idx;
    int lost0;
    int lost1;
    logic [31:0] v;
    bnf_tlm_pred p;
    idx = env.fw.cq_head;
    a   = env.fw.cq_base + 16 * idx;
    env.fw.cq_lost(lost0);
    env.mem.add_err_range(a, a + 16, rsp, 1'b0, 1'b1);
    env.submit(d);
    p = find_pred(d);
    lost1 = lost0;
    for (int t = 0; t < 1000 && lost1 == lost0; t++) begin
      env.wait_cycles(100);
      env.fw.cq_lost(lost1);
    end
    env.mem.clear_err_ranges();
    if (lost1 != lost0 + 1) begin
      fail($sformatf("completion write error: sts_cq_lost %0d, expected %0d", lost1, lost0 + 1));
      return;
    end
    env.fw.rd(R_CQ_TAIL, v);
    if (int'(v[15:0]) != (idx + 1) % env.fw.cq_size)
      fail($sformatf("CQ_TAIL %0d after the lost entry %0d", v[15:0], idx));
    foreach (env.sb.pend[i]) begin
      if (env.sb.pend[i] == p) begin
        env.sb.pend.delete(i);
        break;
      end
    end
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    lm.lost(p, env.ctl_vif.cycle);
    env.fw.skip_lost_entry();
    env.wait_cycles(200);
    if (env.completed.exists(int'(d.cid))) fail("the lost completion entry was read anyway");
  endtask

  task phase_host_errors();
    bnf_desc d;
    int row;
    row = env.make_row(200, 0);
    // Invalid descriptor (unknown opcode)
    d = env.new_desc(8'h1F, RING_MAINT, die_a);
    d.row = env.make_row(7, 3);
    run_wait(d);
    // Descriptor fetch: SLVERR on the maintenance ring, DECERR on the host-read ring
    d = env.new_desc(DOP_READ_ID, RING_MAINT, die_b);
    fetch_err(RING_MAINT, AXI_RESP_SLVERR, d);
    d = env.new_read(RING_HOST_RD, die_a, row, 0, 2);
    fetch_err(RING_HOST_RD, AXI_RESP_DECERR, d);
    // Host data read of a program: DECERR on sector 1's data, SLVERR on record 0's metadata
    d = env.new_program(RING_HOST_WR, die_a, env.make_row(201, 0));
    env.mem.add_err_range(d.daddr + SECTOR_DATA_BYTES + 256, d.daddr + SECTOR_DATA_BYTES + 272,
                          AXI_RESP_DECERR, 1'b1, 1'b0);
    run_wait(d);
    env.mem.clear_err_ranges();
    d = env.new_program(RING_BG, die_b, env.make_row(201, 1));
    env.mem.add_err_range(d.maddr, d.maddr + META_REC_BYTES, AXI_RESP_SLVERR, 1'b1, 1'b0);
    run_wait(d);
    env.mem.clear_err_ranges();
    // Host data write of a read: SLVERR on codeword 1's data, DECERR on record 0
    d = env.new_read(RING_HOST_RD, die_a, row, 0, 2);
    env.mem.add_err_range(d.daddr + SECTOR_DATA_BYTES + 512, d.daddr + SECTOR_DATA_BYTES + 528,
                          AXI_RESP_SLVERR, 1'b0, 1'b1);
    run_wait(d);
    env.mem.clear_err_ranges();
    d = env.new_read(RING_BG, die_b, row, 0, 2);
    env.mem.add_err_range(d.maddr, d.maddr + META_REC_BYTES, AXI_RESP_DECERR, 1'b0, 1'b1);
    run_wait(d);
    env.mem.clear_err_ranges();
    if (failed()) return;
    // Completion write: SLVERR on a successful command's entry (one lost record), DECERR on a
    // failed command's entry (its record, then the lost record)
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, die_a);
    lost_cpl(d, AXI_RESP_SLVERR);
    if (failed()) return;
    d = env.new_desc(8'h1E, RING_BG, die_b);
    lost_cpl(d, AXI_RESP_DECERR);
  endtask

  task phase_flash_errors();
    bnf_desc d;
    int row;
    row = env.make_row(200, 0);
    // Program status fail on die a, erase status fail on die b
    env.dies[die_a].prog_fail_n = 1;
    env.model.prog_fail_n[die_a] = 1;
    d = env.new_program(RING_HOST_WR, die_a, env.make_row(202, 0));
    run_wait(d);
    env.dies[die_b].erase_fail_n = 1;
    env.model.erase_fail_n[die_b] = 1;
    d = env.new_erase(RING_MAINT, die_b, env.make_row(204, 0));
    run_wait(d);
    // A read stuck busy on every attempt: TIMEOUT, die offline; then DIE_OFFLINE; reset
    env.dies[die_b].stuck_busy_n = env.fw.retry_max + 1;
    env.model.expect_die_fail(die_b, ST_TIMEOUT);
    d = env.new_read(RING_HOST_RD, die_b, row, 0, 2);
    run_wait(d);
    d = env.new_read(RING_BG, die_b, row, 1, 1);
    run_wait(d);
    d = env.new_desc(DOP_RESET, RING_MAINT, die_b);
    run_wait(d);
    // Uncorrectable after the whole ladder: every read offset leaves 600 errors per codeword
    env.err.mode = ERR_FIXED;
    for (int o = -8; o <= 8; o++) env.err.fixed_n[o] = 600;
    d = env.new_read(RING_HOST_RD, die_a, row, 0, 2);
    run_wait(d, 4_000_000);
    env.err.mode = ERR_ZERO;
    env.err.fixed_n.delete();
    if (failed()) return;
    phase_wcrc();
  endtask

  // Write-path CRC: one data bit of a staged codeword is flipped in the codeword buffer (the
  // backdoor of bnf_test_base, as in wcrc_err) while an erase holds the die busy.
  task phase_wcrc();
    bnf_desc er;
    bnf_desc p;
    bnf_tlm_pred pp;
    int row;
    int slot;
    row = env.make_row(206, 0);
    // the erase's busy time-out above its 40,000 core cycles while it holds the die
    env.fw.to_erase = 64;
    env.fw.wr(R_TO_ERASE_OTHER, {env.fw.to_other[15:0], env.fw.to_erase[15:0]});
    env.dies[die_a].t_bers = 16000;
    er = env.new_erase(RING_MAINT, die_a, env.make_row(208, 0));
    env.submit(er);
    env.wait_cycles(500);
    p = env.new_program(RING_HOST_WR, die_a, row);
    env.submit(p);
    pp = find_pred(p);
    pp.status = ST_INT_DATA_ERR;
    env.model.img.delete(env.model.key(die_a, row));
    slot = -1;
    for (int t = 0; t < 400 && slot < 0; t++) begin
      env.wait_cycles(50);
      slot = buf_find_slot(p);
    end
    if (slot < 0) begin
      fail("the program's first codeword never appeared in the codeword buffer");
      return;
    end
    env.wait_cycles(2000);
    if (env.completed.exists(int'(er.cid))) begin
      fail("the erase ended before the codeword was corrupted; the test lost its window");
      return;
    end
    buf_flip_bit(slot);
    wait_all(2_000_000);
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    env.dies[die_a].t_bers = 1500;
    env.fw.to_erase = 6;
    env.fw.wr(R_TO_ERASE_OTHER, {env.fw.to_other[15:0], env.fw.to_erase[15:0]});
    if (env.dies[die_a].is_programmed(row)) fail("the corrupted page was programmed");
  endtask

  // irq_err under masks and the write-one-to-clear, bit by bit.
  task phase_irq_err();
    logic [11:0] st;
    logic [31:0] v;
    check_irq_err(12'h000, "no mask");
    env.fw.wr(R_ERR_MASK, 32'hFFF);
    check_irq_err(12'hFFF, "every bit masked");
    st = lm.err_status;
    for (int b = 0; b < 12; b++) begin
      if (!st[b]) continue;
      env.fw.wr(R_ERR_MASK, 32'(12'hFFF & ~(12'h1 << b)));
      check_irq_err(12'hFFF & ~(12'h1 << b), $sformatf("only bit %0d unmasked", b));
    end
    env.fw.wr(R_ERR_MASK, 32'h0);
    for (int b = 0; b < 12; b++) begin
      if (!st[b]) continue;
      env.fw.wr(R_ERR_STATUS, 32'h1 << b);
      lm.err_status[b] = 1'b0;
      env.fw.rd(R_ERR_STATUS, v);
      if (v[11:0] !== lm.err_status)
        fail($sformatf(
             "ERR_STATUS %03h after clearing bit %0d, expected %03h", v[11:0], b, lm.err_status));
      check_irq_err(12'h000, $sformatf("bit %0d cleared", b));
    end
  endtask

  // The log overflows and the erase-fail count of die a saturates.
  task phase_overflow();
    bnf_desc d;
    int cnt;
    logic [31:0] v;
    env.dies[die_a].t_bers = 40;
    env.dies[die_a].erase_fail_n = N_OVF;
    env.model.erase_fail_n[die_a] = N_OVF;
    for (int i = 0; i < N_OVF; i++) begin
      d = env.new_erase(RING_MAINT, die_a, env.make_row(300 + i, 0));
      env.submit(d);
    end
    wait_all(20_000_000);
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    if (failed()) return;
    env.cov.cg_log.sample(lm.held.size(), lm.n_dropped != 0);
    if (lm.held.size() != 16 || lm.n_dropped != N_OVF - 16)
      fail($sformatf("model: %0d records held, %0d dropped", lm.held.size(), lm.n_dropped));
    check_counters("after the overflow");
    env.fw.rd(R_ERR_STATUS, v);
    if (v[ERRB_LOG_OVF] !== 1'b1) fail("ERR_STATUS[10] not set by the dropped records");
    check_log(16);
    if (failed()) return;
    // Room again: the next failure is logged.
    d = env.new_desc(8'h1D, RING_MAINT, die_a);
    run_wait(d);
    check_log(1);
    env.cov.cg_log.sample(0, 1'b0);
    // PERF_CTRL clears the per-die counters.
    env.fw.wr(R_PERF_CTRL, 32'h1);
    lm.clear_counters();
    check_counters("after PERF_CTRL clear");
    env.fw.log_count(cnt);
    if (cnt != 0) fail($sformatf("LOG_COUNT %0d at the end", cnt));
  endtask

  virtual task body();
    bnf_desc d;
    int row;
    env.set_array_times(400, 1200, 1500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 30;
    env.fw.cw_per_page = 2;
    // A short ladder keeps the uncorrectable read short.
    env.fw.bf_max_iter = 4;
    env.fw.ms_max_iter = 3;
    env.fw.retry_steps = 1;
    env.fw.to_read = 3;
    env.fw.to_prog = 6;
    env.fw.to_erase = 6;
    env.fw.to_other = 8;
    env.fw.retry_max = 1;
    init_env();
    if (failed()) return;
    calibrate();
    die_a = 0;
    die_b = NUM_DIES - 1;
    check_log(0);
    check_counters("after initialization");
    row = env.make_row(200, 0);
    d   = env.new_program(RING_HOST_WR, die_a, row);
    env.submit(d);
    d = env.new_program(RING_HOST_WR, die_b, row);
    run_wait(d);
    if (failed()) return;
    phase_host_errors();
    if (failed()) return;
    env.cov.cg_log.sample(lm.held.size(), 1'b0);
    check_counters("after the host-side errors");
    check_log(lm.held.size());
    if (failed()) return;
    phase_flash_errors();
    if (failed()) return;
    env.cov.cg_log.sample(lm.held.size(), 1'b0);
    check_counters("after the flash-side errors");
    check_log(lm.held.size());
    if (failed()) return;
    phase_irq_err();
    if (failed()) return;
    phase_overflow();
    bnf_report::info(
        0, name, $sformatf(
        "MEASURE error_log: %0d records compared, %0d dropped", n_rec_checked, lm.n_dropped));
  endtask

endclass
