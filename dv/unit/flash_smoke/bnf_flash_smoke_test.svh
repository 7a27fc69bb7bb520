// bnf_flash_smoke_test: the directed sequence of the flash smoke test, included in the body of
// bnf_flash_smoke_tb. Each step sends die operations and checks their dones, the codeword
// reports, the slot and page contents and the responder's command log against the
// specification (pages "Channel sequencer", "PHY adapter", "LDPC codec: formats and
// algorithms").
initial begin : test_main
  done_t       d;
  done_t       d2;
  cw_t         c;
  bit    [7:0] cwa    [];
  bit    [7:0] cwb    [];
  bit    [7:0] cwc    [];
  bit    [7:0] ff     [];
  int          s0;
  int          s1;
  int          s2;
  int          n_ff;
  int          n_30;
  int          n_10;
  int          n_80;
  int          n_60;
  int          n_feat;
  int          tag;
  int          row_a;
  int          row_b;

  for (int k = 0; k < 8; k++) cfg_retry_set[32*k+:32] = 32'h1100_0000 + 32'(k * 32'h0101_0101);
  idle_op();
  ctab_wr_valid = 1'b0;
  ctab_wr_code = '0;
  ctab_wr_addr = '0;
  ctab_wr_data = '0;
  nand_m = new(phy_if);
  buf_m = new(buf_if, BUF_SLOTS);
  nand_m.t_adl = cfg_t_adl;
  nand_m.t_whr = cfg_t_whr;
  nand_m.t_rhw = cfg_t_rhw;
  fork
    nand_m.run();
    buf_m.run();
  join_none
  repeat (5) @(posedge clk);
  nand_m.active = 1;
  rst_n     <= 1'b1;
  phy_rst_n <= 1'b1;
  repeat (10) @(posedge clk);
  ctab_header(0, Z_LOG2, M_B, N_B);
  tag = 1;
  // Checker self-test only (+HOLD_SELFTEST): ends the run with its own verdict.
  if ($test$plusargs("HOLD_SELFTEST")) hold_selftest();

  // ------------------------------------------------------------ read status, read ID
  send_op(OPK_READ_STATUS, 0, tag);
  wait_done(OPK_READ_STATUS, tag, d);
  expect_eq("read status: status", d.status, ST_OK);
  expect_eq("read status: byte", d.data[7:0], 8'hE0);
  tag++;

  send_op(OPK_READ_ID, 1, tag, .faddr(8'h00));
  wait_done(OPK_READ_ID, tag, d);
  expect_eq("read ID: status", d.status, ST_OK);
  expect_eq("read ID: bytes", d.data, {8'h3C, 8'h65, 8'h84, 8'h2C});
  expect_eq("read ID: ce", d.ce, 1);
  tag++;

  // ------------------------------------------------------------ set and get features
  send_op(OPK_SET_FEAT, 0, tag, .faddr(8'h10), .fdata(32'h0403_0201));
  wait_done(OPK_SET_FEAT, tag, d);
  expect_eq("set features: status", d.status, ST_OK);
  tag++;
  send_op(OPK_GET_FEAT, 0, tag, .faddr(8'h10));
  wait_done(OPK_GET_FEAT, tag, d);
  expect_eq("get features: status", d.status, ST_OK);
  expect_eq("get features: bytes", d.data, 32'h0403_0201);
  tag++;

  // ------------------------------------------------------------ program two codewords
  row_a = 20'h00105;
  bnf_fs_ref::make_cw(CWB, 0, cwa);
  bnf_fs_ref::make_cw(CWB, 0, cwb);
  s0 = stage_cw(cwa);
  s1 = stage_cw(cwb);
  send_op(OPK_PROGRAM, 0, tag, .row(row_a), .cws(0), .cnt(2), .slots('{s0, s1}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program: status", d.status, ST_OK);
  check_page("program", 0, row_a, 0, cwa);
  check_page("program", 0, row_a, 1, cwb);
  repeat (20) @(posedge clk);
  if (!freed(s0) || !freed(s1)) fail("program: slots not freed");
  tag++;

  // ------------------------------------------------------------ read one, then two codewords
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(1), .cnt(1));
  wait_cw(tag, 1, c);
  expect_eq("read: row", c.row, row_a);
  expect_eq("read: ce", c.ce, 0);
  expect_eq("read: rctx_vld", c.rctx_vld, 0);
  check_slot("read cw 1", c.slot, cwb);
  wait_done(OPK_READ, tag, d);
  expect_eq("read: status", d.status, ST_OK);
  if (cw_q.size() != 0) fail("read: codeword reports after the done");
  tag++;

  send_op(OPK_READ, 0, tag, .row(row_a), .cws(0), .cnt(2));
  wait_cw(tag, 0, c);
  check_slot("read cw 0 of 2", c.slot, cwa);
  wait_cw(tag, 1, c);
  check_slot("read cw 1 of 2", c.slot, cwb);
  wait_done(OPK_READ, tag, d);
  expect_eq("read 2: status", d.status, ST_OK);
  tag++;

  // ------------------------------------------------------------ read offset feature
  n_feat = nand_m.feat_log.size();
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(0), .cnt(1), .oset(2));
  wait_cw(tag, 0, c);
  check_slot("read at offset 2", c.slot, cwa);
  wait_done(OPK_READ, tag, d);
  expect_eq("read offset: feature writes", nand_m.feat_log.size(), n_feat + 1);
  if (nand_m.feat_log.size() == n_feat + 1) begin
    expect_eq("read offset: address", nand_m.feat_log_addr[n_feat], 8'h89);
    expect_eq("read offset: bytes", nand_m.feat_log[n_feat], cfg_retry_set[64+:32]);
  end
  tag++;
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(1), .cnt(1), .oset(2));
  wait_done(OPK_READ, tag, d);
  expect_eq("same offset: no feature write", nand_m.feat_log.size(), n_feat + 1);
  drain_cws();
  tag++;
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(1), .cnt(1));
  wait_done(OPK_READ, tag, d);
  expect_eq("default offset: feature write", nand_m.feat_log.size(), n_feat + 2);
  if (nand_m.feat_log.size() == n_feat + 2) begin
    expect_eq("default offset: bytes", nand_m.feat_log[n_feat+1], 32'h0);
  end
  drain_cws();
  tag++;

  // ------------------------------------------------------------ two dies interleaved
  row_b = 20'h00207;
  bnf_fs_ref::make_cw(CWB, 0, cwc);
  s2 = stage_cw(cwc);
  send_op(OPK_PROGRAM, 1, tag, .row(row_b), .cws(0), .cnt(1), .slots('{s2}));
  send_op(OPK_READ, 0, tag + 1, .row(row_a), .cws(0), .cnt(2));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("interleaved program: status", d.status, ST_OK);
  wait_cw(tag + 1, 0, c);
  check_slot("interleaved read cw 0", c.slot, cwa);
  wait_cw(tag + 1, 1, c);
  check_slot("interleaved read cw 1", c.slot, cwb);
  wait_done(OPK_READ, tag + 1, d);
  expect_eq("interleaved read: status", d.status, ST_OK);
  check_page("interleaved program", 1, row_b, 0, cwc);
  tag += 2;

  // ------------------------------------------------------------ write-path CRC mismatch
  bnf_fs_ref::make_cw(CWB, 1, cwc);
  s2   = stage_cw(cwc);
  n_10 = nand_m.n_cmd[1][8'h10];
  n_ff = nand_m.n_cmd[1][8'hFF];
  send_op(OPK_PROGRAM, 1, tag, .row(20'h00300), .cws(0), .cnt(1), .slots('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("CRC mismatch: status", d.status, ST_INT_DATA_ERR);
  expect_eq("CRC mismatch: no confirm", nand_m.n_cmd[1][8'h10], n_10);
  expect_eq("CRC mismatch: die reset", nand_m.n_cmd[1][8'hFF], n_ff + 1);
  if (nand_m.pages.exists(nand_m.pkey(1, 20'h00300))) fail("CRC mismatch: page programmed");
  repeat (20) @(posedge clk);
  if (!freed(s2)) fail("CRC mismatch: slot not freed");
  tag++;

  // ------------------------------------------------------------ erase, read erased page
  send_op(OPK_ERASE, 0, tag, .row(row_a));
  wait_done(OPK_ERASE, tag, d);
  expect_eq("erase: status", d.status, ST_OK);
  tag++;
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(0), .cnt(1));
  wait_cw(tag, 0, c);
  bnf_fs_ref::prbs_mask(cfg_rand_seed, 20'(row_a), 3'd0, CWB, ff);
  foreach (ff[i]) ff[i] = 8'hFF ^ ff[i];
  check_slot("erased page", c.slot, ff);
  wait_done(OPK_READ, tag, d);
  drain_cws();
  tag++;

  // ------------------------------------------------------------ program fail
  nand_m.fail_prog[0] = 1;
  bnf_fs_ref::make_cw(CWB, 0, cwc);
  s2 = stage_cw(cwc);
  send_op(OPK_PROGRAM, 0, tag, .row(row_a), .cws(0), .cnt(1), .slots('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program fail: status", d.status, ST_PROG_FAIL);
  expect_eq("program fail: status byte", d.data[0], 1);
  tag++;

  // ------------------------------------------------------------ busy time-out and retry
  nand_m.stuck_ops[1] = 1;
  n_ff = nand_m.n_cmd[1][8'hFF];
  n_30 = nand_m.n_cmd[1][8'h30];
  send_op(OPK_READ, 1, tag, .row(row_b), .cws(0), .cnt(1));
  wait_done(OPK_READ, tag, d);
  expect_eq("retry: status", d.status, ST_OK);
  expect_eq("retry: offline", d.offline, 0);
  expect_eq("retry: resets", nand_m.n_cmd[1][8'hFF], n_ff + 1);
  expect_eq("retry: reads", nand_m.n_cmd[1][8'h30], n_30 + 2);
  drain_cws();
  tag++;

  // ------------------------------------------------------------ erase fail, erase time-out
  nand_m.fail_erase[1] = 1;
  send_op(OPK_ERASE, 1, tag, .row(20'h00900));
  wait_done(OPK_ERASE, tag, d);
  expect_eq("erase fail: status", d.status, ST_ERASE_FAIL);
  expect_eq("erase fail: status byte", d.data[0], 1);
  tag++;
  nand_m.stuck_ops[1] = 1;
  n_ff = nand_m.n_cmd[1][8'hFF];
  n_60 = nand_m.n_cmd[1][8'h60];
  send_op(OPK_ERASE, 1, tag, .row(20'h00900));
  wait_done(OPK_ERASE, tag, d);
  expect_eq("erase retry: status", d.status, ST_OK);
  expect_eq("erase retry: offline", d.offline, 0);
  expect_eq("erase retry: resets", nand_m.n_cmd[1][8'hFF], n_ff + 1);
  expect_eq("erase retry: erases", nand_m.n_cmd[1][8'h60], n_60 + 2);
  tag++;

  // ------------------------------------------------------------ retries exhausted, offline
  nand_m.stuck_ops[1] = 3;
  send_op(OPK_READ, 1, tag, .row(row_b), .cws(0), .cnt(1));
  wait_done(OPK_READ, tag, d);
  expect_eq("offline: status", d.status, ST_TIMEOUT);
  expect_eq("offline: flag", d.offline, 1);
  tag++;
  send_op(OPK_READ_STATUS, 1, tag);
  wait_done(OPK_READ_STATUS, tag, d);
  expect_eq("offline die: status", d.status, ST_DIE_OFFLINE);
  expect_eq("offline die: flag", d.offline, 1);
  tag++;
  send_op(OPK_RESET, 1, tag);
  wait_done(OPK_RESET, tag, d);
  expect_eq("reset offline die: status", d.status, ST_OK);
  tag++;
  send_op(OPK_READ_STATUS, 1, tag);
  wait_done(OPK_READ_STATUS, tag, d);
  expect_eq("die back online: status", d.status, ST_OK);
  tag++;

  // ------------------------------------------------------------ program time-out
  nand_m.stuck_ops[0] = 1;
  n_80 = nand_m.n_cmd[0][8'h80];
  n_ff = nand_m.n_cmd[0][8'hFF];
  bnf_fs_ref::make_cw(CWB, 0, cwc);
  s2 = stage_cw(cwc);
  send_op(OPK_PROGRAM, 0, tag, .row(20'h00400), .cws(0), .cnt(1), .slots('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program time-out: status", d.status, ST_TIMEOUT);
  expect_eq("program time-out: offline", d.offline, 0);
  expect_eq("program time-out: not retried", nand_m.n_cmd[0][8'h80], n_80 + 1);
  expect_eq("program time-out: reset", nand_m.n_cmd[0][8'hFF], n_ff + 1);
  tag++;

  // ------------------------------------------------------------ non-array command time-out
  // A get features whose busy never ends: die reset, retry of the get features, its bytes.
  nand_m.stuck_feat[0] = 1;
  n_ff = nand_m.n_cmd[0][8'hFF];
  n_feat = nand_m.n_cmd[0][8'hEE];
  send_op(OPK_GET_FEAT, 0, tag, .faddr(8'h10));
  wait_done(OPK_GET_FEAT, tag, d);
  expect_eq("get features time-out: status", d.status, ST_OK);
  expect_eq("get features time-out: offline", d.offline, 0);
  expect_eq("get features time-out: bytes", d.data, 32'h0403_0201);
  expect_eq("get features time-out: reset", nand_m.n_cmd[0][8'hFF], n_ff + 1);
  expect_eq("get features time-out: retried", nand_m.n_cmd[0][8'hEE], n_feat + 2);
  tag++;
  // A set features stuck on every attempt: TIMEOUT after the retries, the die offline.
  nand_m.stuck_feat[0] = 3;
  n_ff = nand_m.n_cmd[0][8'hFF];
  send_op(OPK_SET_FEAT, 0, tag, .faddr(8'h11), .fdata(32'h0807_0605));
  wait_done(OPK_SET_FEAT, tag, d);
  expect_eq("set features time-out: status", d.status, ST_TIMEOUT);
  expect_eq("set features time-out: offline", d.offline, 1);
  expect_eq("set features time-out: resets", nand_m.n_cmd[0][8'hFF], n_ff + 3);
  tag++;
  send_op(OPK_RESET, 0, tag);
  wait_done(OPK_RESET, tag, d);
  expect_eq("reset after set features time-out: status", d.status, ST_OK);
  tag++;

  // ------------------------------------------------------------ soft read: three offsets
  row_a = 20'h00501;
  bnf_fs_ref::make_cw(CWB, 0, cwa);
  s0 = stage_cw(cwa);
  send_op(OPK_PROGRAM, 0, tag, .row(row_a), .cws(0), .cnt(1), .slots('{s0}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("soft setup program: status", d.status, ST_OK);
  tag++;
  n_feat = nand_m.feat_log.size();
  send_op(OPK_READ, 0, tag, .row(row_a), .cws(0), .cnt(1), .nreads(3), .rctx(5), .rctx_vld(1));
  for (int k = 0; k < 3; k++) begin
    wait_cw(tag, 0, c);
    expect_eq("soft read: rctx", c.rctx, 5);
    expect_eq("soft read: rctx_vld", c.rctx_vld, 1);
    check_slot($sformatf("soft read %0d", k), c.slot, cwa);
  end
  wait_done(OPK_READ, tag, d);
  expect_eq("soft read: status", d.status, ST_OK);
  expect_eq("soft read: feature writes", nand_m.feat_log.size(), n_feat + 3);
  if (nand_m.feat_log.size() == n_feat + 3) begin
    for (int k = 0; k < 3; k++) begin
      expect_eq($sformatf("soft read: offset set %0d", k), nand_m.feat_log[n_feat+k],
                cfg_retry_set[32*(k+1)+:32]);
    end
  end
  tag++;

  // ------------------------------------------------------------ poll mode
  cfg_poll_mode = 1'b1;
  bnf_fs_ref::make_cw(CWB, 0, cwb);
  s1 = stage_cw(cwb);
  row_b = 20'h00602;
  send_op(OPK_PROGRAM, 1, tag, .row(row_b), .cws(0), .cnt(1), .slots('{s1}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("poll program: status", d.status, ST_OK);
  check_page("poll program", 1, row_b, 0, cwb);
  tag++;
  send_op(OPK_READ, 1, tag, .row(row_b), .cws(0), .cnt(1));
  wait_cw(tag, 0, c);
  check_slot("poll read", c.slot, cwb);
  wait_done(OPK_READ, tag, d);
  expect_eq("poll read: status", d.status, ST_OK);
  if (nand_m.n_cmd[1][8'h78] == 0) fail("poll mode: no 78h status polls");
  tag++;
  // Time-outs in poll mode: a read stuck once is reset and retried; a get features stuck once
  // too, and its bytes follow the 00h that returns the die from status output.
  nand_m.stuck_ops[1] = 1;
  n_ff = nand_m.n_cmd[1][8'hFF];
  n_30 = nand_m.n_cmd[1][8'h30];
  send_op(OPK_READ, 1, tag, .row(row_b), .cws(0), .cnt(1));
  wait_cw(tag, 0, c);
  check_slot("poll read time-out", c.slot, cwb);
  wait_done(OPK_READ, tag, d);
  expect_eq("poll read time-out: status", d.status, ST_OK);
  expect_eq("poll read time-out: offline", d.offline, 0);
  expect_eq("poll read time-out: reset", nand_m.n_cmd[1][8'hFF], n_ff + 1);
  expect_eq("poll read time-out: reads", nand_m.n_cmd[1][8'h30], n_30 + 2);
  tag++;
  send_op(OPK_SET_FEAT, 1, tag, .faddr(8'h12), .fdata(32'h0C0B_0A09));
  wait_done(OPK_SET_FEAT, tag, d);
  expect_eq("poll set features: status", d.status, ST_OK);
  tag++;
  nand_m.stuck_feat[1] = 1;
  n_ff = nand_m.n_cmd[1][8'hFF];
  n_feat = nand_m.n_cmd[1][8'hEE];
  send_op(OPK_GET_FEAT, 1, tag, .faddr(8'h12));
  wait_done(OPK_GET_FEAT, tag, d);
  expect_eq("poll get features time-out: status", d.status, ST_OK);
  expect_eq("poll get features time-out: bytes", d.data, 32'h0C0B_0A09);
  expect_eq("poll get features time-out: reset", nand_m.n_cmd[1][8'hFF], n_ff + 1);
  expect_eq("poll get features time-out: retried", nand_m.n_cmd[1][8'hEE], n_feat + 2);
  tag++;
  cfg_poll_mode = 1'b0;

  // ------------------------------------------------------------ suspend and resume
  nand_m.t_prog = 4000;
  cfg_to_prog   = 16'd64;
  bnf_fs_ref::make_cw(CWB, 0, cwc);
  s2 = stage_cw(cwc);
  send_op(OPK_PROGRAM, 0, tag, .row(20'h00700), .cws(0), .cnt(1), .slots('{s2}));
  repeat (4000) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, d);
  expect_eq("suspend: status", d.status, ST_OK);
  expect_eq("suspend: susp_done", d.susp_done, 0);
  send_op(OPK_READ, 0, tag + 2, .row(row_a), .cws(0), .cnt(1));
  wait_cw(tag + 2, 0, c);
  check_slot("read while suspended", c.slot, cwa);
  wait_done(OPK_READ, tag + 2, d);
  expect_eq("read while suspended: status", d.status, ST_OK);
  send_op(OPK_RESUME, 0, tag + 3);
  wait_done(OPK_RESUME, tag + 3, d);
  expect_eq("resume: status", d.status, ST_OK);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("suspended program: status", d.status, ST_OK);
  check_page("suspended program", 0, 20'h00700, 0, cwc);
  tag += 4;
  // A suspend for a die with nothing to suspend completes at once with susp_done.
  send_op(OPK_SUSPEND, 0, tag);
  wait_done(OPK_SUSPEND, tag, d);
  expect_eq("idle suspend: susp_done", d.susp_done, 1);
  nand_m.t_prog = 300;
  tag++;
  cfg_to_read = 16'd3;
  susp_tests(tag);
  susp_wd_tests(tag);

  // ------------------------------------------------------------ multi-plane program and read
  // One multi-plane program and read of one codeword per plane, one done carrying both tags.
  bnf_fs_ref::make_cw(CWB, 0, cwa);
  bnf_fs_ref::make_cw(CWB, 0, cwb);
  s0 = stage_cw(cwa);
  s1 = stage_cw(cwb);
  send_op(OPK_PROGRAM, 1, tag, .row(20'h00A00), .cws(0), .cnt(1), .slots('{s0}), .mp(1),
          .tag2(tag + 1), .row2(20'h00B00), .cws2(0), .cnt2(1), .slots2('{s1}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("multi-plane program: status", d.status, ST_OK);
  expect_eq("multi-plane program: mp", d.mp, 1);
  expect_eq("multi-plane program: tag2", d.tag2, (tag + 1) % NUM_TAGS);
  check_page("multi-plane program plane 0", 1, 20'h00A00, 0, cwa);
  check_page("multi-plane program plane 1", 1, 20'h00B00, 0, cwb);
  tag += 2;
  send_op(OPK_READ, 1, tag, .row(20'h00A00), .cws(0), .cnt(1), .mp(1), .tag2(tag + 1),
          .row2(20'h00B00), .cws2(0), .cnt2(1));
  wait_cw(tag, 0, c);
  check_slot("multi-plane read plane 0", c.slot, cwa);
  wait_cw(tag + 1, 0, c);
  check_slot("multi-plane read plane 1", c.slot, cwb);
  wait_done(OPK_READ, tag, d);
  expect_eq("multi-plane read: status", d.status, ST_OK);
  expect_eq("multi-plane read: mp", d.mp, 1);
  tag += 2;
  mp_tests(tag);
  cache_tests(tag);

  // ------------------------------------------------------------ interleaved read throughput
  // Every die reads two codewords per operation, tR = 5,000 PHY cycles; the scheduler's rule is
  // followed (an operation only to a die whose context is free). Codeword slots are released
  // as they arrive, as the DMA would.
  nand_m.t_r  = 5000;
  cfg_to_read = 16'd64;
  meas_on     = 1;
  fork
    begin : release_loop
      forever begin
        @(posedge clk);
        drain_cws();
      end
    end
  join_none
  for (int r = 0; r < 24 / D; r++) begin
    for (int dd = 0; dd < D; dd++) begin
      while (cs_ctx_busy[dd] || !sd_op_ready) @(posedge clk);
      send_op(OPK_READ, dd, tag, .row(20'h00800 + r), .cws(0), .cnt(2));
      tag++;
      repeat (2) @(posedge clk);
    end
  end
  for (int dd = 0; dd < D; dd++) begin
    while (cs_ctx_busy[dd]) @(posedge clk);
  end
  repeat (50) @(posedge clk);
  disable release_loop;
  meas_on = 0;
  drain_cws();
  begin
    real busy_pct;
    busy_pct = 100.0 * real'(meas_data) / real'(meas_last - meas_first + 1);
    // The target is the requirements' figure for enterprise-8ch (four dies per channel); with
    // two dies per channel a tR of 5,000 cycles cannot be hidden, so boot-2ch only reports.
    if (D >= 4) begin
      $display("MEASURE phy_data_busy_pct %0.1f target >= 90", busy_pct);
      if (busy_pct < 90.0) fail($sformatf("PHY data cycles %0.1f%% busy", busy_pct));
    end else begin
      $display("INFO phy_data_busy_pct %0.1f (no target with %0d dies per channel)", busy_pct, D);
    end
    $display("INFO phy data cycles %0d of %0d, %0d dies", meas_data, meas_last - meas_first + 1, D);
  end
  foreach (done_q[i]) begin
    if (done_q[i].status != ST_OK) fail($sformatf("throughput read: status %0h", done_q[i].status));
  end
  done_q.delete();
  nand_m.t_r = 200;

  // ------------------------------------------------------------ end
  repeat (200) @(posedge clk);
  if (done_q.size() != 0) fail($sformatf("%0d unexpected dones", done_q.size()));
  if (cw_q.size() != 0) fail($sformatf("%0d unexpected codeword reports", cw_q.size()));
  foreach (nand_m.errors[i]) fail(nand_m.errors[i]);
  foreach (buf_m.errors[i]) fail(buf_m.errors[i]);
  if (n_pause != 0) fail($sformatf("%0d bus pauses", n_pause));
  expect_eq("data-word pulses against PHY data cycles", perf_words, phy_words);
  $display("flash smoke (%s): %0d operations, %0d cycles", CFG_NAME, tag - 1, cycle);
  // A bound checker failure is reported first: it is usually the root cause of the others.
  if (bnf_chk_pkg::chk_errors != 0) begin
    fails.push_front(
        $sformatf(
        "%0d checker failures, first: %s", bnf_chk_pkg::chk_errors, bnf_chk_pkg::chk_first_msg));
  end
  if (fails.size() == 0) begin
    $display("TEST PASSED: %s", TEST_NAME);
    $finish;
  end else begin
    $display("TEST FAILED: %s: %s", TEST_NAME, fails[0]);
    $fatal(1);
  end
end
