// bnf_flash_smoke_mp: multi-plane cases of the flash smoke test, included in the body of
// bnf_flash_smoke_tb and called by the directed sequence (specification: "Channel sequencer",
// "Multi-plane commands"). Die 1, rows of blocks 10h (plane 0) and 11h (plane 1):
// - a multi-plane program (80h-11h, 80h-10h, 78h per plane) with a program fail injected in one
//   plane: that plane's code alone fails, the other page is programmed; CRC mismatches in plane
//   one (plane two not sent, its slot released by the sequencer) and in plane two: both planes
//   fail, neither page is programmed, every slot is free after the done,
// - a multi-plane read (00h-32h, 00h-30h, 06h-E0h and data-out per plane) of two and one
//   codewords, in ready/busy and in poll mode (no 00h before the column change),
// - a multi-plane read whose array time is stuck: reset, retried from plane one,
// - a multi-plane erase (60h-D1h, 60h-D0h, 78h per plane) with an erase fail in one plane.
// Each done carries mp, tag2 and the per-plane status codes in data[7:0] and data[15:8].

task automatic mp_tests(inout int tag);
  done_t       d;
  cw_t         c;
  bit    [7:0] p0a [];
  bit    [7:0] p0b [];
  bit    [7:0] p1a [];
  bit    [7:0] bad [];
  int          s0;
  int          s1;
  int          s2;
  int          r0;
  int          r1;
  int          n11;
  int          n10;
  int          n78;
  int          n70;
  int          n32;
  int          n30;
  int          n06;
  int          n00;
  int          nd1;
  int          nff;

  nand_m.t_ccs = cfg_t_ccs;
  r0 = 20'h01000;
  r1 = 20'h01100;

  // ------------------------------------------------------------ program, plane two fails
  bnf_fs_ref::make_cw(CWB, 0, p0a);
  bnf_fs_ref::make_cw(CWB, 0, p0b);
  bnf_fs_ref::make_cw(CWB, 0, p1a);
  n11 = nand_m.n_cmd[1][8'h11];
  n10 = nand_m.n_cmd[1][8'h10];
  n78 = nand_m.n_cmd[1][8'h78];
  n70 = nand_m.n_cmd[1][8'h70];
  s0 = stage_cw(p0a);
  s1 = stage_cw(p0b);
  s2 = stage_cw(p1a);
  nand_m.fail_prog_pl[1][1] = 1;
  send_op(OPK_PROGRAM, 1, tag, .row(r0 + 1), .cws(0), .cnt(2), .slots('{s0, s1}), .mp(1),
          .tag2(tag + 1), .row2(r1 + 1), .cws2(0), .cnt2(1), .slots2('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("mp program, plane two fails: status", d.status, ST_PROG_FAIL);
  expect_eq("mp program, plane two fails: mp", d.mp, 1);
  expect_eq("mp program, plane two fails: tag2", d.tag2, (tag + 1) % NUM_TAGS);
  expect_eq("mp program, plane two fails: plane codes", d.data, {8'h00, 8'h00, ST_PROG_FAIL, ST_OK
            });
  expect_eq("mp program: 11h", nand_m.n_cmd[1][8'h11], n11 + 1);
  expect_eq("mp program: 10h", nand_m.n_cmd[1][8'h10], n10 + 1);
  expect_eq("mp program: 78h per plane", nand_m.n_cmd[1][8'h78], n78 + 2);
  expect_eq("mp program: no 70h", nand_m.n_cmd[1][8'h70], n70);
  check_page("mp program plane one cw 0", 1, r0 + 1, 0, p0a);
  check_page("mp program plane one cw 1", 1, r0 + 1, 1, p0b);
  if (nand_m.pages.exists(nand_m.pkey(1, r1 + 1))) fail("mp program: failed plane programmed");
  tag += 2;

  // both planes good
  s0 = stage_cw(p0a);
  s1 = stage_cw(p0b);
  s2 = stage_cw(p1a);
  send_op(OPK_PROGRAM, 1, tag, .row(r0), .cws(0), .cnt(2), .slots('{s0, s1}), .mp(1),
          .tag2(tag + 1), .row2(r1), .cws2(0), .cnt2(1), .slots2('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("mp program: status", d.status, ST_OK);
  expect_eq("mp program: plane codes", d.data, 32'h0);
  check_page("mp program plane one", 1, r0, 0, p0a);
  check_page("mp program plane one cw 1", 1, r0, 1, p0b);
  check_page("mp program plane two", 1, r1, 0, p1a);
  // Each slot is freed by the PHY adapter as its codeword leaves it, plane one's too.
  if (buf_m.allocated.exists(s0) || buf_m.allocated.exists(s1) || buf_m.allocated.exists(s2))
    fail("mp program: a slot still taken after the done");
  tag += 2;

  // ------------------------------------------------------------ program, CRC mismatches
  // In plane one: FFh instead of 11h; both planes fail, plane two is not sent and the sequencer
  // releases its slot.
  bnf_fs_ref::make_cw(CWB, 1, bad);
  n11 = nand_m.n_cmd[1][8'h11];
  n10 = nand_m.n_cmd[1][8'h10];
  n70 = nand_m.n_cmd[1][8'h70];
  nff = nand_m.n_cmd[1][8'hFF];
  s0  = stage_cw(bad);
  s2  = stage_cw(p1a);
  send_op(OPK_PROGRAM, 1, tag, .row(r0 + 2), .cws(0), .cnt(1), .slots('{s0}), .mp(1),
          .tag2(tag + 1), .row2(r1 + 2), .cws2(0), .cnt2(1), .slots2('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("mp program, plane one CRC: status", d.status, ST_INT_DATA_ERR);
  expect_eq("mp program, plane one CRC: plane codes", d.data, {
            8'h00, 8'h00, ST_INT_DATA_ERR, ST_INT_DATA_ERR});
  expect_eq("mp program, plane one CRC: no 11h", nand_m.n_cmd[1][8'h11], n11);
  expect_eq("mp program, plane one CRC: no 10h", nand_m.n_cmd[1][8'h10], n10);
  expect_eq("mp program, plane one CRC: no 70h", nand_m.n_cmd[1][8'h70], n70);
  expect_eq("mp program, plane one CRC: reset", nand_m.n_cmd[1][8'hFF], nff + 1);
  if (nand_m.pages.exists(nand_m.pkey(1, r0 + 2)))
    fail("mp program: plane one with CRC programmed");
  if (nand_m.pages.exists(nand_m.pkey(1, r1 + 2)))
    fail("mp program: plane two programmed after plane one's CRC mismatch");
  // Plane two's slot: released by the sequencer on cs_free before the done (the Channel
  // sequencer page), then in the buffer once the PHY adapter's free register passes it on.
  if (buf_m.allocated.exists(s0) || !cs_released(s2))
    fail("mp program, plane one CRC: a slot still taken after the done");
  repeat (16) @(posedge clk);
  if (buf_m.allocated.exists(s2))
    fail("mp program, plane one CRC: plane two's slot not back in the buffer");
  tag += 2;
  // In plane two: the reset also drops plane one's page, both planes fail.
  bnf_fs_ref::make_cw(CWB, 1, bad);
  n11 = nand_m.n_cmd[1][8'h11];
  n10 = nand_m.n_cmd[1][8'h10];
  nff = nand_m.n_cmd[1][8'hFF];
  s0  = stage_cw(p1a);
  s2  = stage_cw(bad);
  send_op(OPK_PROGRAM, 1, tag, .row(r0 + 3), .cws(0), .cnt(1), .slots('{s0}), .mp(1),
          .tag2(tag + 1), .row2(r1 + 3), .cws2(0), .cnt2(1), .slots2('{s2}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("mp program, plane two CRC: status", d.status, ST_INT_DATA_ERR);
  expect_eq("mp program, plane two CRC: plane codes", d.data, {
            8'h00, 8'h00, ST_INT_DATA_ERR, ST_INT_DATA_ERR});
  expect_eq("mp program, plane two CRC: 11h", nand_m.n_cmd[1][8'h11], n11 + 1);
  expect_eq("mp program, plane two CRC: no 10h", nand_m.n_cmd[1][8'h10], n10);
  expect_eq("mp program, plane two CRC: reset", nand_m.n_cmd[1][8'hFF], nff + 1);
  if (nand_m.pages.exists(nand_m.pkey(1, r0 + 3))) fail("mp program: dropped plane one programmed");
  if (nand_m.pages.exists(nand_m.pkey(1, r1 + 3)))
    fail("mp program: plane two with CRC programmed");
  if (buf_m.allocated.exists(s0) || buf_m.allocated.exists(s2))
    fail("mp program, plane two CRC: a slot still taken after the done");
  tag += 2;

  // ------------------------------------------------------------ read, ready/busy then poll mode
  for (int pm = 0; pm < 2; pm++) begin
    cfg_poll_mode = 1'(pm);
    n32 = nand_m.n_cmd[1][8'h32];
    n30 = nand_m.n_cmd[1][8'h30];
    n06 = nand_m.n_cmd[1][8'h06];
    n00 = nand_m.n_cmd[1][8'h00];
    send_op(OPK_READ, 1, tag, .row(r0), .cws(0), .cnt(2), .mp(1), .tag2(tag + 1), .row2(r1),
            .cws2(0), .cnt2(1));
    wait_cw(tag, 0, c);
    check_slot($sformatf("mp read (poll %0d) plane one cw 0", pm), c.slot, p0a);
    wait_cw(tag, 1, c);
    check_slot($sformatf("mp read (poll %0d) plane one cw 1", pm), c.slot, p0b);
    wait_cw(tag + 1, 0, c);
    check_slot($sformatf("mp read (poll %0d) plane two", pm), c.slot, p1a);
    wait_done(OPK_READ, tag, d);
    expect_eq("mp read: status", d.status, ST_OK);
    expect_eq("mp read: mp", d.mp, 1);
    expect_eq("mp read: tag2", d.tag2, (tag + 1) % NUM_TAGS);
    expect_eq("mp read: plane codes", d.data, 32'h0);
    expect_eq("mp read: 32h", nand_m.n_cmd[1][8'h32], n32 + 1);
    expect_eq("mp read: 30h", nand_m.n_cmd[1][8'h30], n30 + 1);
    expect_eq("mp read: 06h per plane", nand_m.n_cmd[1][8'h06], n06 + 2);
    expect_eq("mp read: 00h of the two read commands only", nand_m.n_cmd[1][8'h00], n00 + 2);
    tag += 2;
  end
  cfg_poll_mode = 1'b0;

  // ------------------------------------------------------------ read stuck in the array time
  nand_m.stuck_ops[1] = 1;
  n32 = nand_m.n_cmd[1][8'h32];
  nff = nand_m.n_cmd[1][8'hFF];
  send_op(OPK_READ, 1, tag, .row(r0), .cws(1), .cnt(1), .mp(1), .tag2(tag + 1), .row2(r1), .cws2(0),
          .cnt2(1));
  wait_cw(tag, 1, c);
  check_slot("mp read retried: plane one", c.slot, p0b);
  wait_cw(tag + 1, 0, c);
  check_slot("mp read retried: plane two", c.slot, p1a);
  wait_done(OPK_READ, tag, d);
  expect_eq("mp read retried: status", d.status, ST_OK);
  expect_eq("mp read retried: reset", nand_m.n_cmd[1][8'hFF], nff + 1);
  expect_eq("mp read retried: from plane one", nand_m.n_cmd[1][8'h32], n32 + 2);
  tag += 2;

  // ------------------------------------------------------------ erase, plane one fails
  nd1 = nand_m.n_cmd[1][8'hD1];
  n78 = nand_m.n_cmd[1][8'h78];
  nand_m.fail_erase_pl[1][0] = 1;
  send_op(OPK_ERASE, 1, tag, .row(r0), .mp(1), .tag2(tag + 1), .row2(r1));
  wait_done(OPK_ERASE, tag, d);
  expect_eq("mp erase, plane one fails: status", d.status, ST_ERASE_FAIL);
  expect_eq("mp erase, plane one fails: plane codes", d.data, {8'h00, 8'h00, ST_OK, ST_ERASE_FAIL});
  expect_eq("mp erase: D1h", nand_m.n_cmd[1][8'hD1], nd1 + 1);
  expect_eq("mp erase: 78h per plane", nand_m.n_cmd[1][8'h78], n78 + 2);
  if (!nand_m.pages.exists(nand_m.pkey(1, r0))) fail("mp erase: the failed plane's block erased");
  if (nand_m.pages.exists(nand_m.pkey(1, r1))) fail("mp erase: plane two's block not erased");
  tag += 2;
endtask
