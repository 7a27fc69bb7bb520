// bnf_flash_smoke_susp_wd: suspend withdrawal cases of the flash smoke test, included in the
// body of bnf_flash_smoke_tb and called by the directed sequence (specification: "Channel
// sequencer", "Engines and die state", "Suspend and resume", "Die state output"; "Interfaces",
// sd_rd_wait and cs_done). The scheduler may send OPK_SUSPEND before the operation's busy wait;
// the engine acts only in its main busy wait with no data segment of the channel outstanding,
// and then sends the suspend command only while the die's read-waiting flag (sd_rd_wait) is
// set; with the flag clear it withdraws the suspend: no command, a done of kind OPK_SUSPEND
// with status ABORTED and susp_done = 0, the active-engine bit back on the operation's engine,
// the busy wait going on under the operation's own time-out budget. Expected outcomes come from
// the reference function bnf_fs_ref::susp_expect, die states from bnf_fs_ref::die_state.
// - a program sent the suspend in its data-in, the flag cleared before the data-in ends:
//   withdrawn; a second suspend with the flag set holds it, the resume completes it;
// - the same program stuck busy: it still times out within its limit after the withdrawal;
// - the flag set throughout: the suspend command follows the program's confirm;
// - a multi-plane program sent the suspend in plane one's data-in, the flag cleared in plane
//   two's: withdrawn at plane two's busy wait; with the flag set: 84h after the 10h;
// - an erase sent the suspend in its command phase, the flag clear: withdrawn; set: held;
// - an erase whose busy wait begins while a data-out of another die is outstanding: the
//   decision waits for that data segment's SYNC, so a flag cleared during the transfer
//   withdraws the suspend (and the stuck erase still times out within its limit); with the flag
//   set the suspend command enters the micro-op stream only after that SYNC;
// - a program whose data-in ends as another die's data-out is requested: the suspend command
//   never enters the micro-op stream while that data segment is in flight;
// - an erase stuck busy once with its suspend command sent times out and is retried: the
//   suspend is sent again on the retry, flag clear or not, and holds it;
// - after a withdrawal the die state shows the operation in the active engine, and a read
//   sent after the program's done runs in it normally.
// Die 0 throughout, die 1 for the multi-plane program and for the data-out of another die.

// The status byte the responder returns for a die that has taken the suspend command: ready,
// array ready and the suspend bit (2, as cfg_stat_susp_bit here).
localparam bit [7:0] WD_ST_SUSPENDED = 8'hE4;
localparam int WD_DIN_PROG = 1;  // the responder's data-in mode of a program (bnf_fs_nand)

// Command micro-ops and SYNC returns with their core cycles, for the ordering checks.
longint wd_uop_t[D][256];  // core cycle of the latest command micro-op per die and byte, -1 none
int wd_uop_n[D][256];  // command micro-ops per die and byte
longint wd_sync_t[$];  // core cycle of every SYNC return
int wd_sync_ce[$];  // and its die
longint wd_dout_t[$];  // core cycle of every data-out micro-op
int wd_dout_ce[$];  // and its die

initial begin
  for (int d = 0; d < D; d++) begin
    for (int b = 0; b < 256; b++) begin
      wd_uop_t[d][b] = -1;
      wd_uop_n[d][b] = 0;
    end
  end
end

always @(posedge clk) begin
  if (rst_n && cs_uop_valid && cs_uop_ready && (cs_uop_type == UOP_CMD)) begin
    wd_uop_t[cs_uop_ce][cs_uop_arg[7:0]] <= cycle;
    wd_uop_n[cs_uop_ce][cs_uop_arg[7:0]] <= wd_uop_n[cs_uop_ce][cs_uop_arg[7:0]] + 1;
  end
  if (rst_n && ph_sync_valid) begin
    wd_sync_t.push_back(cycle);
    wd_sync_ce.push_back(int'(ph_sync_ce));
  end
  if (rst_n && cs_uop_valid && cs_uop_ready && (cs_uop_type == UOP_DOUT)) begin
    wd_dout_t.push_back(cycle);
    wd_dout_ce.push_back(int'(cs_uop_ce));
  end
end

// Sets the die's read-waiting flag from the next clock edge on.
task automatic set_rd_wait(input int die, input bit v);
  @(posedge clk);
  sd_rd_wait[die] <= v;
  @(posedge clk);
endtask

// Waits until the die's program data-in is under way (address taken, data words arriving).
task automatic wait_din(input int die, input int max_cycles = 100000);
  int n;
  n = 0;
  while (!(nand_m.in_mode[die] == WD_DIN_PROG && nand_m.col[die] >= 64) && n < max_cycles) begin
    @(posedge clk);
    n++;
  end
  if (n >= max_cycles) fail($sformatf("die %0d: no program data-in", die));
endtask

// Waits until the die has received more than n0 commands of byte b.
task automatic wait_cmd(input int die, input bit [7:0] b, input int n0,
                        input int max_cycles = 100000);
  int n;
  n = 0;
  while (nand_m.n_cmd[die][b] <= n0 && n < max_cycles) begin
    @(posedge clk);
    n++;
  end
  if (n >= max_cycles) fail($sformatf("die %0d: no command %02h", die, b));
endtask

// Core cycle of the n-th SYNC return (from 1) of `die` from index `from` of the SYNC log, -1 if
// there is none yet.
function automatic longint wd_sync_nth(input int die, input int from, input int n);
  int k;
  k = 0;
  for (int i = from; i < wd_sync_t.size(); i++) begin
    if (wd_sync_ce[i] == die) begin
      k++;
      if (k == n) return wd_sync_t[i];
    end
  end
  return -1;
endfunction

// Core cycle of the first data-out micro-op of `die` from index `from` of the data-out log, -1 if
// there is none yet.
function automatic longint wd_dout_first(input int die, input int from);
  for (int i = from; i < wd_dout_t.size(); i++) if (wd_dout_ce[i] == die) return wd_dout_t[i];
  return -1;
endfunction

// The suspend op's done and the die's suspend commands against the reference outcome (n_susp0:
// the die's suspend commands before the suspend op; sent_before: one more went to the die for
// this suspend op before the engine acted on it again, after an erase's time-out retry).
function automatic void expect_susp(input string what, input done_t ds, input bit finished,
                                    input bit rd_wait, input int die, input int n_susp0,
                                    output bit held, input bit sent_before = 1'b0);
  bit       sent;
  bit [7:0] status;
  bit       susp_done;
  bnf_fs_ref::susp_expect(finished, rd_wait, sent_before, WD_ST_SUSPENDED, int'(cfg_stat_susp_bit),
                          sent, status, susp_done, held);
  expect_eq({what, ": suspend done status"}, ds.status, status);
  expect_eq({what, ": suspend done susp_done"}, ds.susp_done, susp_done);
  expect_eq({what, ": suspend done offline"}, ds.offline, 0);
  expect_eq({what, ": suspend commands"}, nand_m.n_cmd[die][cfg_opc_suspend],
            n_susp0 + int'(sent_before) + int'(sent));
endfunction

// The die state word of `die` against the reference.
function automatic void expect_die_state(input string what, input int die, input bit act,
                                         input int act_kind, input bit oth, input int oth_kind);
  expect_eq({what, ": die state"}, cs_die_state[16*die+:16], bnf_fs_ref::die_state(
            act, 4'(act_kind), oth, 4'(oth_kind), 1'b0, 1'b0));
endfunction

// Resumes the die's operation when the suspend op's done reports it held (status OK, susp_done
// = 0), whatever the reference expected, so that a failed case does not leave the die suspended
// for the next one.
task automatic resume_held(input string what, input int die, input done_t ds, input int rtag);
  done_t d;
  if (ds.status == ST_OK && !ds.susp_done) begin
    send_op(OPK_RESUME, die, rtag);
    wait_done(OPK_RESUME, rtag, d);
    expect_eq({what, ": resume status"}, d.status, ST_OK);
  end
endtask

task automatic susp_wd_tests(inout int tag);
  localparam int NCW = (D >= 4) ? 4 : 2;  // codewords of the single-plane programs
  done_t        d;
  done_t        ds;
  cw_t          c;
  bit     [7:0] pg   [NCW][];
  bit     [7:0] cw   [ ];
  bit     [7:0] cw2  [ ];
  bit     [7:0] ff   [ ];
  int           sl   [ ];
  int           s;
  int           s2;
  int           row;
  int           n84;
  int           n10;
  int           n11;
  int           n60;
  int           nd0;
  int           nff;
  int           n80;
  int           ne0;
  int           n06;
  int           n30;
  int           dq0;
  int           sy0;
  bit           held;
  longint       t0;
  longint       t1;
  longint       t_es;
  longint       t_p1;
  longint       t_p2;

  nand_m.t_ccs = cfg_t_ccs;
  nand_m.t_prog = 3000;
  nand_m.t_bers = 3000;
  cfg_to_prog = 16'd64;
  cfg_to_erase = 16'd64;
  sl = new[NCW];

  // ------------------------------------------------------------ program: withdrawn in data-in
  row = 20'h02000;
  for (int i = 0; i < NCW; i++) begin
    bnf_fs_ref::make_cw(CWB, 0, cw);
    pg[i] = cw;
    sl[i] = stage_cw(cw);
  end
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  n10 = nand_m.n_cmd[0][8'h10];
  send_op(OPK_PROGRAM, 0, tag, .row(row), .cws(0), .cnt(NCW), .slots(sl));
  wait_din(0);
  send_op(OPK_SUSPEND, 0, tag + 1);
  repeat (100) @(posedge clk);
  // The read that asked for the suspend leaves while the data-in still runs.
  set_rd_wait(0, 1'b0);
  if (nand_m.n_cmd[0][8'h10] != n10) fail("withdrawal in data-in: the data-in ended too early");
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_susp("withdrawal in data-in", ds, 0, 0, 0, n84, held);
  expect_eq("withdrawal in data-in: one confirm", nand_m.n_cmd[0][8'h10], n10 + 1);
  if (ds.t <= wd_uop_t[0][8'h10]) fail("withdrawal in data-in: suspend done before the confirm");
  repeat (2) @(posedge clk);
  expect_die_state("withdrawal in data-in", 0, 1, OPK_PROGRAM, 0, 0);
  expect_eq("withdrawal in data-in: context busy", cs_ctx_busy[0], 1);
  resume_held("withdrawal in data-in", 0, ds, tag + 4);
  // A read that arrives later suspends the program: its one suspend was not spent.
  set_rd_wait(0, 1'b1);
  repeat (500) @(posedge clk);
  send_op(OPK_SUSPEND, 0, tag + 2);
  wait_done(OPK_SUSPEND, tag + 2, ds);
  expect_susp("suspend after a withdrawal", ds, 0, 1, 0, n84, held);
  repeat (2) @(posedge clk);
  expect_die_state("suspend after a withdrawal", 0, 0, 0, 1, OPK_PROGRAM);
  resume_held("suspend after a withdrawal", 0, ds, tag + 3);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("program with a withdrawn suspend: status", d.status, ST_OK);
  for (int i = 0; i < NCW; i++) begin
    cw = pg[i];
    check_page("program with a withdrawn suspend", 0, row, i, cw);
  end
  repeat (2) @(posedge clk);
  expect_die_idle("program with a withdrawn suspend", 0);
  tag += 5;

  // ------------------------------------------------------------ program: time-out budget
  // Stuck busy, cfg_to_prog = 4: the time-out comes 4,096 to 5,120 cycles into the busy wait,
  // withdrawal or not (the busy timer is neither stopped nor restarted by it).
  bnf_fs_ref::make_cw(CWB, 0, cw);
  s = stage_cw(cw);
  cfg_to_prog = 16'd4;
  nand_m.stuck_ops[0] = 1;
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  n80 = nand_m.n_cmd[0][8'h80];
  nff = nand_m.n_cmd[0][8'hFF];
  send_op(OPK_PROGRAM, 0, tag, .row(row + 1), .cws(0), .cnt(1), .slots('{s}));
  wait_din(0);
  send_op(OPK_SUSPEND, 0, tag + 1);
  repeat (50) @(posedge clk);
  set_rd_wait(0, 1'b0);
  wait_rb(0, 1'b0);
  t0 = cycle;
  wait_cmd(0, 8'hFF, nff, 20000);
  t1 = cycle;
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_susp("withdrawal, stuck program", ds, 0, 0, 0, n84, held);
  if (ds.t > t1) fail("withdrawal, stuck program: suspend done after the time-out reset");
  resume_held("withdrawal, stuck program", 0, ds, tag + 2);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("withdrawal, stuck program: status", d.status, ST_TIMEOUT);
  expect_eq("withdrawal, stuck program: offline", d.offline, 0);
  expect_eq("withdrawal, stuck program: not retried", nand_m.n_cmd[0][8'h80], n80 + 1);
  if (t1 - t0 < 4 * 1024 || t1 - t0 > 5 * 1024 + 256) begin
    fail($sformatf(
         "withdrawal, stuck program: time-out reset %0d cycles into the busy time", t1 - t0));
  end
  $display("INFO withdrawal, stuck program: time-out reset %0d cycles into the busy time", t1 - t0);
  set_rd_wait(0, 1'b1);
  cfg_to_prog = 16'd64;
  repeat (2) @(posedge clk);
  expect_die_idle("withdrawal, stuck program", 0);
  tag += 3;

  // ------------------------------------------------------------ program: the flag stays set
  row = 20'h02100;
  for (int i = 0; i < NCW; i++) begin
    bnf_fs_ref::make_cw(CWB, 0, cw);
    pg[i] = cw;
    sl[i] = stage_cw(cw);
  end
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  n10 = nand_m.n_cmd[0][8'h10];
  send_op(OPK_PROGRAM, 0, tag, .row(row), .cws(0), .cnt(NCW), .slots(sl));
  wait_din(0);
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_susp("suspend in data-in", ds, 0, 1, 0, n84, held);
  expect_eq("suspend in data-in: one confirm", nand_m.n_cmd[0][8'h10], n10 + 1);
  if (nand_m.t_cmd[0][cfg_opc_suspend] <= nand_m.t_cmd[0][8'h10]) begin
    fail("suspend in data-in: suspend command before the program's confirm");
  end
  $display("INFO suspend in data-in: suspend command %0d PHY cycles after the confirm",
           nand_m.t_cmd[0][cfg_opc_suspend] - nand_m.t_cmd[0][8'h10]);
  repeat (2) @(posedge clk);
  expect_die_state("suspend in data-in", 0, !held, OPK_PROGRAM, held, OPK_PROGRAM);
  resume_held("suspend in data-in", 0, ds, tag + 2);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("suspend in data-in: program status", d.status, ST_OK);
  for (int i = 0; i < NCW; i++) begin
    cw = pg[i];
    check_page("suspend in data-in", 0, row, i, cw);
  end
  repeat (2) @(posedge clk);
  expect_die_idle("suspend in data-in", 0);
  tag += 3;

  // ------------------------------------------------------------ multi-plane program
  // The suspend sent in plane one's data-in; the engine does not act in plane one's tDBSY, so
  // the flag cleared in plane two's data-in withdraws it at plane two's busy wait.
  for (int set = 0; set < 2; set++) begin
    bnf_fs_ref::make_cw(CWB, 0, cw);
    bnf_fs_ref::make_cw(CWB, 0, cw2);
    s   = stage_cw(cw);
    s2  = stage_cw(cw2);
    row = 20'h02800 + set;
    n84 = nand_m.n_cmd[1][cfg_opc_suspend];
    n10 = nand_m.n_cmd[1][8'h10];
    n11 = nand_m.n_cmd[1][8'h11];
    send_op(OPK_PROGRAM, 1, tag, .row(row), .cws(0), .cnt(1), .slots('{s}), .mp(1), .tag2(tag + 1),
            .row2(row + 20'h00100), .cws2(0), .cnt2(1), .slots2('{s2}));
    wait_din(1);
    send_op(OPK_SUSPEND, 1, tag + 2);
    wait_cmd(1, 8'h11, n11);
    wait_din(1);
    if (set == 0) set_rd_wait(1, 1'b0);
    if (nand_m.n_cmd[1][8'h10] != n10) fail("mp program suspend: plane two's data-in ended early");
    wait_done(OPK_SUSPEND, tag + 2, ds);
    expect_susp($sformatf("mp program suspend, flag %0d", set), ds, 0, set, 1, n84, held);
    expect_eq("mp program suspend: plane two's confirm", nand_m.n_cmd[1][8'h10], n10 + 1);
    if (ds.t <= wd_uop_t[1][8'h10]) fail("mp program suspend: suspend done before the 10h");
    if (set == 1 && nand_m.t_cmd[1][cfg_opc_suspend] <= nand_m.t_cmd[1][8'h10]) begin
      fail("mp program suspend: suspend command before plane two's confirm");
    end
    repeat (2) @(posedge clk);
    expect_die_state("mp program suspend", 1, !held, OPK_PROGRAM, held, OPK_PROGRAM);
    resume_held("mp program suspend", 1, ds, tag + 3);
    set_rd_wait(1, 1'b1);
    wait_done(OPK_PROGRAM, tag, d);
    expect_eq("mp program suspend: status", d.status, ST_OK);
    expect_eq("mp program suspend: mp", d.mp, 1);
    expect_eq("mp program suspend: plane codes", d.data, 32'h0);
    check_page("mp program suspend plane one", 1, row, 0, cw);
    check_page("mp program suspend plane two", 1, row + 20'h00100, 0, cw2);
    repeat (2) @(posedge clk);
    expect_die_idle("mp program suspend", 1);
    tag += 4;
  end

  // ------------------------------------------------------------ erase: command phase
  // A page in the block, then the erase with the suspend right behind it (before its D0h).
  for (int set = 0; set < 2; set++) begin
    row = 20'h02500 + 20'h00200 * set;
    nand_m.t_prog = 300;
    bnf_fs_ref::make_cw(CWB, 0, cw);
    s = stage_cw(cw);
    send_op(OPK_PROGRAM, 0, tag, .row(row), .cws(0), .cnt(1), .slots('{s}));
    wait_done(OPK_PROGRAM, tag, d);
    expect_eq("erase suspend: page program status", d.status, ST_OK);
    nand_m.t_prog = 3000;
    tag++;
    n84 = nand_m.n_cmd[0][cfg_opc_suspend];
    nd0 = nand_m.n_cmd[0][8'hD0];
    if (set == 0) set_rd_wait(0, 1'b0);
    send_op(OPK_ERASE, 0, tag, .row(row));
    send_op(OPK_SUSPEND, 0, tag + 1);
    expect_eq("erase suspend: sent in the command phase", nand_m.n_cmd[0][8'hD0], nd0);
    wait_done(OPK_SUSPEND, tag + 1, ds);
    expect_susp($sformatf("erase suspend, flag %0d", set), ds, 0, set, 0, n84, held);
    expect_eq("erase suspend: one confirm", nand_m.n_cmd[0][8'hD0], nd0 + 1);
    if (ds.t <= wd_uop_t[0][8'hD0]) fail("erase suspend: suspend done before the confirm");
    repeat (2) @(posedge clk);
    expect_die_state("erase suspend", 0, !held, OPK_ERASE, held, OPK_ERASE);
    resume_held("erase suspend", 0, ds, tag + 2);
    set_rd_wait(0, 1'b1);
    wait_done(OPK_ERASE, tag, d);
    expect_eq("erase suspend: status", d.status, ST_OK);
    if (nand_m.pages.exists(nand_m.pkey(0, row))) fail("erase suspend: page not erased");
    repeat (2) @(posedge clk);
    expect_die_idle("erase suspend", 0);
    tag += 3;
  end

  // ------------------------------------------------------------ erase behind a data-out
  // Die 1 reads one codeword per plane (two data segments). The erase of die 0 is sent during
  // plane one's data-out: its command follows that data-out on the bus, and plane two's data
  // segment is granted before the erase's SYNC returns, so the erase enters its busy wait with
  // a data segment of the channel outstanding. Flag clear (and the erase stuck busy once,
  // cfg_to_erase = 4): cleared during plane two's data-out, after the erase's busy wait began,
  // it withdraws the suspend, and the erase times out within its own limit and is retried.
  // Flag set: the suspend command enters the micro-op stream after plane two's data SYNC.
  for (int set = 0; set < 2; set++) begin
    // The retry of the stuck erase ends within the limit; the held erase outlasts the transfer.
    nand_m.t_bers = (set == 0) ? 1000 : 4000;
    row = 20'h02600 + 20'h00200 * set;
    n84 = nand_m.n_cmd[0][cfg_opc_suspend];
    n60 = nand_m.n_cmd[0][8'h60];
    nff = nand_m.n_cmd[0][8'hFF];
    ne0 = nand_m.n_cmd[1][8'hE0];
    n06 = wd_uop_n[1][8'h06];
    sy0 = wd_sync_t.size();
    if (set == 0) begin
      cfg_to_erase = 16'd4;
      nand_m.stuck_ops[0] = 1;
    end
    send_op(OPK_READ, 1, tag, .row(20'h02200), .cws(0), .cnt(1), .mp(1), .tag2(tag + 1),
            .row2(20'h02300), .cws2(0), .cnt2(1));
    wait_cmd(1, 8'hE0, ne0);
    repeat (200) @(posedge clk);
    send_op(OPK_ERASE, 0, tag + 2, .row(row));
    send_op(OPK_SUSPEND, 0, tag + 3);
    wait_rb(0, 1'b0);
    t0 = cycle;
    repeat (300) @(posedge clk);
    if (wd_sync_nth(1, sy0, 4) >= 0) fail("erase behind a data-out: plane two's data-out ended");
    if (set == 0) set_rd_wait(0, 1'b0);
    wait_done(OPK_SUSPEND, tag + 3, ds);
    // The scenario: the erase's SYNC came back after plane two's data segment was granted
    // (its 06h micro-op emitted) and before that segment's SYNC.
    t_es = wd_sync_nth(0, sy0, 1);
    t_p1 = wd_sync_nth(1, sy0, 3);
    t_p2 = wd_sync_nth(1, sy0, 4);
    expect_eq("erase behind a data-out: 06h micro-ops", wd_uop_n[1][8'h06], n06 + 2);
    if (!(t_p1 >= 0 && wd_uop_t[1][8'h06] > t_p1 && wd_uop_t[1][8'h06] < t_es && t_p2 > t_es)) begin
      fail($sformatf(
           "erase behind a data-out: not reached (SYNCs %0d %0d %0d, 06h %0d)",
           t_p1,
           t_es,
           t_p2,
           wd_uop_t[1][8'h06]
           ));
    end
    expect_susp($sformatf("erase behind a data-out, flag %0d", set), ds, 0, set, 0, n84, held);
    if (ds.t < t_p2) fail("erase behind a data-out: suspend resolved before the data SYNC");
    if (set == 0) begin
      wait_cmd(0, 8'hFF, nff, 20000);
      t1 = cycle;
      if (t1 - t0 < 4 * 1024 || t1 - t0 > 5 * 1024 + 256) begin
        fail($sformatf(
             "erase behind a data-out: time-out reset %0d cycles into the busy time", t1 - t0));
      end
      $display("INFO erase behind a data-out: time-out reset %0d cycles into the busy time",
               t1 - t0);
    end
    if (set == 1) begin
      if (wd_uop_t[0][cfg_opc_suspend] <= t_p2) begin
        fail("erase behind a data-out: suspend command queued behind the data-out");
      end
      $display("INFO erase behind a data-out: suspend command %0d cycles after the data SYNC",
               wd_uop_t[0][cfg_opc_suspend] - t_p2);
      repeat (2) @(posedge clk);
      expect_die_state("erase behind a data-out", 0, 0, 0, 1, OPK_ERASE);
    end
    resume_held("erase behind a data-out", 0, ds, tag + 4);
    wait_done(OPK_READ, tag, d);
    expect_eq("erase behind a data-out: read status", d.status, ST_OK);
    expect_eq("erase behind a data-out: read mp", d.mp, 1);
    for (int p = 0; p < 2; p++) begin
      bnf_fs_ref::prbs_mask(cfg_rand_seed, 20'(20'h02200 + 20'h00100 * p), 3'd0, CWB, ff);
      foreach (ff[i]) ff[i] = 8'hFF ^ ff[i];
      wait_cw(tag + p, 0, c);
      check_slot($sformatf("erase behind a data-out: plane %0d", p), c.slot, ff);
    end
    wait_done(OPK_ERASE, tag + 2, d);
    expect_eq("erase behind a data-out: erase status", d.status, ST_OK);
    if (set == 0) begin
      expect_eq("erase behind a data-out: time-out resets", nand_m.n_cmd[0][8'hFF], nff + 1);
      expect_eq("erase behind a data-out: erase retried", nand_m.n_cmd[0][8'h60], n60 + 2);
      cfg_to_erase = 16'd64;
      set_rd_wait(0, 1'b1);
    end
    repeat (2) @(posedge clk);
    expect_die_idle("erase behind a data-out", 0);
    tag += 5;
  end

  // ------------------------------------------------------------ program, data-out waiting
  // Die 1's read ends its array time during die 0's data-in, so its data-out waits for the bus
  // and is requested when the program's data segment ends, in the cycles where the program's
  // engine reaches its busy wait and acts on its suspend. Whichever comes first, the suspend
  // command never enters the micro-op stream while that data segment is in flight (granted,
  // its SYNC not back): the suspend is decided either before the data segment is granted, or
  // after its SYNC.
  nand_m.t_r = 1500;
  row = 20'h02E00;
  for (int i = 0; i < NCW; i++) begin
    bnf_fs_ref::make_cw(CWB, 0, cw);
    pg[i] = cw;
    sl[i] = stage_cw(cw);
  end
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  n30 = nand_m.n_cmd[1][8'h30];
  sy0 = wd_sync_t.size();
  dq0 = wd_dout_t.size();
  send_op(OPK_READ, 1, tag, .row(20'h02200), .cws(0), .cnt(2));
  wait_cmd(1, 8'h30, n30);
  send_op(OPK_PROGRAM, 0, tag + 1, .row(row), .cws(0), .cnt(NCW), .slots(sl));
  wait_din(0);
  send_op(OPK_SUSPEND, 0, tag + 2);
  wait_done(OPK_SUSPEND, tag + 2, ds);
  expect_susp("suspend with a data-out waiting", ds, 0, 1, 0, n84, held);
  // The scenario: the read's data-out segment was granted after the program's data SYNC and
  // within a few cycles of it.
  t_es = wd_sync_nth(0, sy0, 1);
  t_p1 = wd_dout_first(1, dq0);
  t_p2 = wd_sync_nth(1, sy0, 2);
  if (!(t_es >= 0 && t_p1 > t_es && t_p1 < t_es + 100 && t_p2 > t_p1)) begin
    fail($sformatf(
         "suspend with a data-out waiting: not reached (program SYNC %0d, data-out %0d, SYNC %0d)",
         t_es,
         t_p1,
         t_p2
         ));
  end
  if (wd_uop_t[0][cfg_opc_suspend] > t_p1 && wd_uop_t[0][cfg_opc_suspend] < t_p2) begin
    fail("suspend with a data-out waiting: suspend command queued behind the data-out");
  end
  $display(
      "INFO suspend with a data-out waiting: suspend command %0d cycles after the data-in's SYNC",
      wd_uop_t[0][cfg_opc_suspend] - t_es);
  resume_held("suspend with a data-out waiting", 0, ds, tag + 3);
  wait_done(OPK_PROGRAM, tag + 1, d);
  expect_eq("suspend with a data-out waiting: program status", d.status, ST_OK);
  for (int i = 0; i < NCW; i++) begin
    cw = pg[i];
    check_page("suspend with a data-out waiting", 0, row, i, cw);
  end
  wait_done(OPK_READ, tag, d);
  expect_eq("suspend with a data-out waiting: read status", d.status, ST_OK);
  bnf_fs_ref::prbs_mask(cfg_rand_seed, 20'h02200, 3'd0, CWB, ff);
  foreach (ff[i]) ff[i] = 8'hFF ^ ff[i];
  wait_cw(tag, 0, c);
  check_slot("suspend with a data-out waiting: read", c.slot, ff);
  bnf_fs_ref::prbs_mask(cfg_rand_seed, 20'h02200, 3'd1, CWB, ff);
  foreach (ff[i]) ff[i] = 8'hFF ^ ff[i];
  wait_cw(tag, 1, c);
  check_slot("suspend with a data-out waiting: read", c.slot, ff);
  nand_m.t_r = 200;
  repeat (2) @(posedge clk);
  expect_die_idle("suspend with a data-out waiting", 0);
  tag += 4;

  // ------------------------------------------------------------ erase retried, suspend sent
  // The erase is stuck busy once: its suspend command goes out at the busy wait, the die
  // neither suspends nor becomes ready, and the erase times out and is retried with the suspend
  // unresolved. The flag, cleared after that first command, does not withdraw the suspend on
  // the retry: the command has gone to the bus for this suspend op, so it is sent again and
  // holds the retried erase.
  nand_m.t_bers = 1000;
  cfg_to_erase = 16'd4;
  nand_m.stuck_ops[0] = 1;
  row = 20'h02C00;
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  n60 = nand_m.n_cmd[0][8'h60];
  nff = nand_m.n_cmd[0][8'hFF];
  send_op(OPK_ERASE, 0, tag, .row(row));
  send_op(OPK_SUSPEND, 0, tag + 1);
  wait_cmd(0, cfg_opc_suspend, n84);
  set_rd_wait(0, 1'b0);
  wait_cmd(0, 8'hFF, nff, 20000);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_susp("suspend sent before an erase retry", ds, 0, 0, 0, n84, held, 1'b1);
  expect_eq("suspend sent before an erase retry: time-out resets", nand_m.n_cmd[0][8'hFF], nff + 1);
  expect_eq("suspend sent before an erase retry: erases", nand_m.n_cmd[0][8'h60], n60 + 2);
  repeat (2) @(posedge clk);
  expect_die_state("suspend sent before an erase retry", 0, !held, OPK_ERASE, held, OPK_ERASE);
  resume_held("suspend sent before an erase retry", 0, ds, tag + 2);
  set_rd_wait(0, 1'b1);
  wait_done(OPK_ERASE, tag, d);
  expect_eq("suspend sent before an erase retry: erase status", d.status, ST_OK);
  cfg_to_erase = 16'd64;
  repeat (2) @(posedge clk);
  expect_die_idle("suspend sent before an erase retry", 0);
  tag += 3;

  // ------------------------------------------------------------ die state after a withdrawal
  row = 20'h02A00;
  bnf_fs_ref::make_cw(CWB, 0, cw);
  s   = stage_cw(cw);
  n84 = nand_m.n_cmd[0][cfg_opc_suspend];
  send_op(OPK_PROGRAM, 0, tag, .row(row), .cws(0), .cnt(1), .slots('{s}));
  wait_din(0);
  send_op(OPK_SUSPEND, 0, tag + 1);
  set_rd_wait(0, 1'b0);
  wait_done(OPK_SUSPEND, tag + 1, ds);
  expect_susp("active engine after a withdrawal", ds, 0, 0, 0, n84, held);
  repeat (2) @(posedge clk);
  expect_die_state("active engine after a withdrawal", 0, 1, OPK_PROGRAM, 0, 0);
  resume_held("active engine after a withdrawal", 0, ds, tag + 3);
  set_rd_wait(0, 1'b1);
  wait_done(OPK_PROGRAM, tag, d);
  expect_eq("active engine after a withdrawal: program status", d.status, ST_OK);
  check_page("active engine after a withdrawal", 0, row, 0, cw);
  repeat (2) @(posedge clk);
  expect_die_idle("active engine after a withdrawal", 0);
  send_op(OPK_READ, 0, tag + 2, .row(row), .cws(0), .cnt(1));
  t0 = cycle;
  while (!cs_die_state[0] && cycle - t0 < 1000) @(posedge clk);
  expect_die_state("read after a withdrawal", 0, 1, OPK_READ, 0, 0);
  wait_cw(tag + 2, 0, c);
  check_slot("read after a withdrawal", c.slot, cw);
  wait_done(OPK_READ, tag + 2, d);
  expect_eq("read after a withdrawal: status", d.status, ST_OK);
  repeat (2) @(posedge clk);
  expect_die_idle("read after a withdrawal", 0);
  tag += 4;

  nand_m.t_prog = 300;
  nand_m.t_bers = 300;
endtask
