// bnf_flash_smoke_cache: cache-read cases of the flash smoke test, included in the body of
// bnf_flash_smoke_tb and called by the directed sequence (specification: "Channel sequencer",
// "Cache reads"). Die 0, four pages of two codewords each:
// - a sequential chain (CACHE_FIRST, CACHE_NEXT from codeword 1, CACHE_LAST): 00h-30h, 31h,
//   31h, 3Fh, each data-out from the cache register after 05h-E0h,
// - a random chain (the next and last reads are not the read-ahead pages): 00h-address-31h
//   before their 31h / 3Fh,
// - a last read with no chain open: a plain page read,
// - a ready/busy time-out of the read-ahead while the chain is open: the die is reset and the
//   read is retried from the start; every read completes once with its data,
// each also in poll mode for the sequential chain.

task automatic cache_tests(inout int tag);
  done_t       d;
  cw_t         c;
  bit    [7:0] pg  [ 4] [2][];
  bit    [7:0] t   [];
  int          s0;
  int          s1;
  int          rw  [ 4];
  int          n30;
  int          n31;
  int          n3f;
  int          n05;
  int          nff;

  for (int p = 0; p < 4; p++) begin
    rw[p] = 20'h02400 + p;
    bnf_fs_ref::make_cw(CWB, 0, t);
    pg[p][0] = t;
    bnf_fs_ref::make_cw(CWB, 0, t);
    pg[p][1] = t;
    t = pg[p][0];
    s0 = stage_cw(t);
    t = pg[p][1];
    s1 = stage_cw(t);
    send_op(OPK_PROGRAM, 0, tag, .row(rw[p]), .cws(0), .cnt(2), .slots('{s0, s1}));
    wait_done(OPK_PROGRAM, tag, d);
    expect_eq("cache pages: program status", d.status, ST_OK);
    tag++;
  end

  // ------------------------------------------------------------ sequential chain
  for (int pm = 0; pm < 2; pm++) begin
    cfg_poll_mode = 1'(pm);
    n30 = nand_m.n_cmd[0][8'h30];
    n31 = nand_m.n_cmd[0][8'h31];
    n3f = nand_m.n_cmd[0][8'h3F];
    n05 = nand_m.n_cmd[0][8'h05];
    send_op(OPK_READ, 0, tag, .row(rw[0]), .cws(0), .cnt(2), .cache(CACHE_FIRST));
    wait_cw(tag, 0, c);
    t = pg[0][0];
    check_slot("cache first cw 0", c.slot, t);
    wait_cw(tag, 1, c);
    t = pg[0][1];
    check_slot("cache first cw 1", c.slot, t);
    wait_done(OPK_READ, tag, d);
    expect_eq("cache first: status", d.status, ST_OK);
    send_op(OPK_READ, 0, tag + 1, .row(rw[1]), .cws(1), .cnt(1), .cache(CACHE_NEXT));
    wait_cw(tag + 1, 1, c);
    t = pg[1][1];
    check_slot("cache next from cw 1", c.slot, t);
    wait_done(OPK_READ, tag + 1, d);
    expect_eq("cache next: status", d.status, ST_OK);
    send_op(OPK_READ, 0, tag + 2, .row(rw[2]), .cws(0), .cnt(2), .cache(CACHE_LAST));
    wait_cw(tag + 2, 0, c);
    t = pg[2][0];
    check_slot("cache last cw 0", c.slot, t);
    wait_cw(tag + 2, 1, c);
    t = pg[2][1];
    check_slot("cache last cw 1", c.slot, t);
    wait_done(OPK_READ, tag + 2, d);
    expect_eq("cache last: status", d.status, ST_OK);
    expect_eq("sequential chain: one 30h", nand_m.n_cmd[0][8'h30], n30 + 1);
    expect_eq("sequential chain: two 31h", nand_m.n_cmd[0][8'h31], n31 + 2);
    expect_eq("sequential chain: one 3Fh", nand_m.n_cmd[0][8'h3F], n3f + 1);
    expect_eq("sequential chain: column changes", nand_m.n_cmd[0][8'h05], n05 + 3);
    tag += 3;
  end
  cfg_poll_mode = 1'b0;

  // ------------------------------------------------------------ random chain, plain last
  n30 = nand_m.n_cmd[0][8'h30];
  n31 = nand_m.n_cmd[0][8'h31];
  n3f = nand_m.n_cmd[0][8'h3F];
  send_op(OPK_READ, 0, tag, .row(rw[0]), .cws(0), .cnt(1), .cache(CACHE_FIRST));
  wait_cw(tag, 0, c);
  t = pg[0][0];
  check_slot("random chain first", c.slot, t);
  wait_done(OPK_READ, tag, d);
  send_op(OPK_READ, 0, tag + 1, .row(rw[3]), .cws(0), .cnt(1), .cache(CACHE_NEXT));
  wait_cw(tag + 1, 0, c);
  t = pg[3][0];
  check_slot("random chain next", c.slot, t);
  wait_done(OPK_READ, tag + 1, d);
  expect_eq("random chain next: status", d.status, ST_OK);
  send_op(OPK_READ, 0, tag + 2, .row(rw[1]), .cws(1), .cnt(1), .cache(CACHE_LAST));
  wait_cw(tag + 2, 1, c);
  t = pg[1][1];
  check_slot("random chain last", c.slot, t);
  wait_done(OPK_READ, tag + 2, d);
  expect_eq("random chain last: status", d.status, ST_OK);
  expect_eq("random chain: one 30h", nand_m.n_cmd[0][8'h30], n30 + 1);
  expect_eq("random chain: 31h of first, next (two), last (one)", nand_m.n_cmd[0][8'h31], n31 + 4);
  expect_eq("random chain: one 3Fh", nand_m.n_cmd[0][8'h3F], n3f + 1);
  tag += 3;
  n31 = nand_m.n_cmd[0][8'h31];
  send_op(OPK_READ, 0, tag, .row(rw[2]), .cws(1), .cnt(1), .cache(CACHE_LAST));
  wait_cw(tag, 1, c);
  t = pg[2][1];
  check_slot("last without a chain", c.slot, t);
  wait_done(OPK_READ, tag, d);
  expect_eq("last without a chain: status", d.status, ST_OK);
  expect_eq("last without a chain: no 31h", nand_m.n_cmd[0][8'h31], n31);
  tag++;

  // ------------------------------------------------------------ read-ahead stuck
  // The first read's 31h starts the read-ahead of the next page, which sticks: the next read's
  // 31h times out, the die is reset and that read is retried from its start (00h-30h, 31h).
  send_op(OPK_READ, 0, tag, .row(rw[0]), .cws(0), .cnt(1), .cache(CACHE_FIRST));
  wait_rb(0, 1'b0);
  nand_m.stuck_ops[0] = 1;
  wait_cw(tag, 0, c);
  t = pg[0][0];
  check_slot("stuck read-ahead: first", c.slot, t);
  wait_done(OPK_READ, tag, d);
  expect_eq("stuck read-ahead: first status", d.status, ST_OK);
  nff = nand_m.n_cmd[0][8'hFF];
  n30 = nand_m.n_cmd[0][8'h30];
  send_op(OPK_READ, 0, tag + 1, .row(rw[1]), .cws(0), .cnt(2), .cache(CACHE_NEXT));
  wait_cw(tag + 1, 0, c);
  t = pg[1][0];
  check_slot("stuck read-ahead: next cw 0", c.slot, t);
  wait_cw(tag + 1, 1, c);
  t = pg[1][1];
  check_slot("stuck read-ahead: next cw 1", c.slot, t);
  wait_done(OPK_READ, tag + 1, d);
  expect_eq("stuck read-ahead: next status", d.status, ST_OK);
  expect_eq("stuck read-ahead: die reset", nand_m.n_cmd[0][8'hFF], nff + 1);
  expect_eq("stuck read-ahead: retried from 00h-30h", nand_m.n_cmd[0][8'h30], n30 + 1);
  send_op(OPK_READ, 0, tag + 2, .row(rw[2]), .cws(0), .cnt(1), .cache(CACHE_LAST));
  wait_cw(tag + 2, 0, c);
  t = pg[2][0];
  check_slot("stuck read-ahead: last", c.slot, t);
  wait_done(OPK_READ, tag + 2, d);
  expect_eq("stuck read-ahead: last status", d.status, ST_OK);
  tag += 3;
  expect_die_idle("after the cache reads", 0);
endtask
