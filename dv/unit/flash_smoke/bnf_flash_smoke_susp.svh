// bnf_flash_smoke_susp: suspend and resume cases of the flash smoke test, included in the body
// of bnf_flash_smoke_tb and called by the directed sequence (specification: "Channel
// sequencer", "Suspend and resume", "Die state output"). Die 0 throughout:
// - a suspend that crosses the program's own completion (swept over the last cycles of the
//   program's busy time until the die receives the suspend command after it has finished),
// - the busy-time budget across a suspend: time held suspended does not count, the time before
//   and after the suspend adds up (no restart at the resume),
// - a read time-out (die reset) while a program is suspended, and an OPK_RESET while one is
//   suspended: the program completes once with TIMEOUT at the resume, without a resume command,
// and after each case the die state shows both engines idle and no resume pending.

// Cycles until ph_rb_n[die] reads `level`, at most max_cycles (a failure otherwise).
task automatic wait_rb(input int die, input bit level, input int max_cycles = 200000);
  int n;
  n = 0;
  while (ph_rb_n[die] !== level && n < max_cycles) begin
    @(posedge clk);
    n++;
  end
  if (n >= max_cycles) fail($sformatf("die %0d ready/busy never %0b", die, level));
endtask

// The die state of `die` must show no operation in either engine and no resume pending.
function automatic void expect_die_idle(string what, int die);
  logic [15:0] st;
  st = cs_die_state[16*die+:16];
  expect_eq({what, ": die state engines and resume"}, {st[11], st[5], st[0]}, 3'b000);
  expect_eq({what, ": die state kinds"}, {st[9:6], st[4:1]}, 8'h00);
endfunction

task automatic susp_tests(inout int tag);
  done_t        d;
  done_t        ds;
  cw_t          c;
  bit     [7:0] cw      [];
  bit     [7:0] cwr     [];
  int           s;
  int           row;
  int           n_susp;
  int           n_res;
  int           n_ff;
  longint       t_busy;
  longint       t_ready;
  int           n_cross;
  int           n_held;

  // ------------------------------------------------------------ die state while suspended
  nand_m.t_prog = 3000;
  cfg_to_prog   = 16'd64;
  bnf_fs_ref::make_cw(CWB, 0, cwr);
  row = 20'h00C00;
  s   = stage_cw(cwr);
  send_op(OPK_PROGRAM, 0, tag, .row(row), .cws(0), .cnt(1), .slots('{s}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("read-back page: status", d.status, ST_OK);
  tag++;

  bnf_fs_ref::make_cw(CWB, 0, cw);
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 1), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  repeat (1000) @(posedge clk);
  expect_eq("die state: active engine busy", cs_die_state[0], 1'b1);
  expect_eq("die state: active kind", cs_die_state[4:1], OPK_PROGRAM);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_eq("suspend: susp_done", ds.susp_done, 0);
  repeat (2) @(posedge clk);
  expect_eq("die state suspended: active engine", cs_die_state[0], 1'b0);
  expect_eq("die state suspended: held", cs_die_state[5], 1'b1);
  expect_eq("die state suspended: held kind", cs_die_state[9:6], OPK_PROGRAM);
  send_op(OPK_RESUME, 0, tag + 2);
  wait_done(OPK_RESUME, tag + 2, d);
  expect_eq("resume: status", d.status, ST_OK);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("resumed program: status", d.status, ST_OK);
  check_page("resumed program", 0, row + 1, 0, cw);
  repeat (2) @(posedge clk);
  expect_die_idle("after resume", 0);
  tag += 3;

  // ------------------------------------------------------------ suspend crossing completion
  // The program's ready edge is measured once; the suspend is then sent ever closer to it.
  nand_m.t_prog = 1200;
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 2), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  t_busy = cycle;
  wait_rb(0, 1'b1);
  t_ready = cycle - t_busy;
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("timed program: status", d.status, ST_OK);
  tag++;
  n_cross = 0;
  n_held  = 0;
  for (int off = 60; off >= -6 && n_cross == 0; off -= 2) begin
    s = stage_cw(cw);
    send_op(OPK_PROGRAM, 0, tag, .row(row + 3), .cws(0), .cnt(1), .slots('{s}));
    wait_rb(0, 1'b0);
    t_busy = cycle;
    while (cycle - t_busy < t_ready - off) @(posedge clk);
    n_susp = nand_m.n_cmd[0][8'h84];
    send_op(OPK_SUSPEND, 0, tag + 1);
    wait_done(OPK_SUSPEND, tag + 1, ds);
    expect_eq("crossing sweep: suspend status", ds.status, ST_OK);
    if (!ds.susp_done) begin
      n_held++;
      send_op(OPK_RESUME, 0, tag + 2);
      wait_done(OPK_RESUME, tag + 2, d);
      expect_eq("crossing sweep: resume status", d.status, ST_OK);
    end else if (nand_m.n_cmd[0][8'h84] != n_susp) begin
      n_cross++;
    end
    wait_done(OPK_PROGRAM, tag, d);
    expect_eq("crossing sweep: program status", d.status, ST_OK);
    check_page("crossing sweep", 0, row + 3, 0, cw);
    repeat (2) @(posedge clk);
    expect_die_idle("crossing sweep", 0);
    tag += 3;
  end
  if (n_cross == 0) fail("no suspend crossed the program's completion in the sweep");
  if (n_held == 0) fail("no suspend of the sweep held the program");
  $display("INFO suspend crossing sweep: %0d suspended, %0d crossed", n_held, n_cross);

  // ------------------------------------------------------------ busy-time budget
  // cfg_to_prog = 4: the time-out fires 4,096 to 5,120 core cycles into the busy time.
  // Held suspended for 8,000 cycles, a program of 3,000 busy cycles still completes.
  cfg_to_prog = 16'd4;
  nand_m.t_prog = 1200;
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 4), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  repeat (1500) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_eq("budget, held: susp_done", ds.susp_done, 0);
  repeat (8000) @(posedge clk);
  send_op(OPK_RESUME, 0, tag + 2);
  wait_done(OPK_RESUME, tag + 2, d);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("budget, held: program status", d.status, ST_OK);
  check_page("budget, held", 0, row + 4, 0, cw);
  tag += 3;
  // 2,400 busy cycles before the suspend and 3,600 after it: each part is inside the limit,
  // their sum is not, so the program times out after the resume.
  nand_m.t_prog = 2400;
  n_ff = nand_m.n_cmd[0][8'hFF];
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 5), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  repeat (2400) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_eq("budget, sum: susp_done", ds.susp_done, 0);
  repeat (2000) @(posedge clk);
  send_op(OPK_RESUME, 0, tag + 2);
  wait_done(OPK_RESUME, tag + 2, d);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("budget, sum: program status", d.status, ST_TIMEOUT);
  expect_eq("budget, sum: die reset", nand_m.n_cmd[0][8'hFF], n_ff + 1);
  repeat (2) @(posedge clk);
  expect_die_idle("budget, sum", 0);
  tag += 3;
  cfg_to_prog = 16'd64;

  // ------------------------------------------------------------ read time-out while suspended
  nand_m.t_prog = 3000;
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 6), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  repeat (1000) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_eq("time-out while suspended: susp_done", ds.susp_done, 0);
  n_res = nand_m.n_cmd[0][8'hD2];
  n_ff = nand_m.n_cmd[0][8'hFF];
  nand_m.stuck_ops[0] = 1;
  send_op(OPK_READ, 0, tag + 2, .row(row), .cws(0), .cnt(1));
  wait_cw(tag + 2, 0, c);
  check_slot("read retried while suspended", c.slot, cwr);
  wait_done(OPK_READ, tag + 2, d);
  expect_eq("read retried while suspended: status", d.status, ST_OK);
  expect_eq("read retried while suspended: reset", nand_m.n_cmd[0][8'hFF], n_ff + 1);
  send_op(OPK_RESUME, 0, tag + 3);
  wait_done(OPK_RESUME, tag + 3, d);
  expect_eq("resume of a lost program: status", d.status, ST_OK);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("lost program: status", d.status, ST_TIMEOUT);
  expect_eq("lost program: no resume command", nand_m.n_cmd[0][8'hD2], n_res);
  repeat (2) @(posedge clk);
  expect_die_idle("lost program", 0);
  tag += 4;

  // ------------------------------------------------------------ die reset while suspended
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 7), .cws(0), .cnt(1), .slots('{s}));
  wait_rb(0, 1'b0);
  repeat (1000) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_eq("reset while suspended: susp_done", ds.susp_done, 0);
  n_res = nand_m.n_cmd[0][8'hD2];
  send_op(OPK_RESET, 0, tag + 2);
  wait_done(OPK_RESET, tag + 2, d);
  expect_eq("reset while suspended: reset status", d.status, ST_OK);
  send_op(OPK_RESUME, 0, tag + 3);
  wait_done(OPK_RESUME, tag + 3, d);
  expect_eq("resume after reset: status", d.status, ST_OK);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program lost to a reset: status", d.status, ST_TIMEOUT);
  expect_eq("program lost to a reset: no resume command", nand_m.n_cmd[0][8'hD2], n_res);
  repeat (2) @(posedge clk);
  expect_die_idle("program lost to a reset", 0);
  tag += 4;

  // The die takes a new program afterwards.
  nand_m.t_prog = 300;
  s = stage_cw(cw);
  send_op(OPK_PROGRAM, 0, tag, .row(row + 8), .cws(0), .cnt(1), .slots('{s}));
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program after the lost ones: status", d.status, ST_OK);
  check_page("program after the lost ones", 0, row + 8, 0, cw);
  tag++;
  // A read after the resets: it writes the read offset feature again, so the die leaves these
  // cases with its offset set known, as the later sections expect (the throughput window starts
  // at the first PHY data cycle, which a feature write would move ahead by a whole tR).
  send_op(OPK_READ, 0, tag, .row(row), .cws(0), .cnt(1));
  wait_cw(tag, 0, c);
  check_slot("read after the lost programs", c.slot, cwr);
  wait_done(OPK_READ, tag, d);
  expect_eq("read after the lost programs: status", d.status, ST_OK);
  tag++;
endtask
