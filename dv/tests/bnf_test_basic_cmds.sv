// basic_cmds: register reset values and the maintenance commands through the rings.
//
// Before any write: every register with a specified reset value reads it, and an unmapped
// offset, a misaligned address and a write to a read-only register answer PSLVERR. After the
// firmware's set-up, on every die through the erase/maintenance ring: reset, read ID at 00h and
// 20h, read status, set features and get features back at a vendor address, get features of
// the read offset (its power-on value); then a program on one die per channel followed by the
// erase of its block (the die must then hold nothing in the block) and a read status. The
// reference model predicts every completion's status and result bytes.
class bnf_test_basic_cmds extends bnf_test_base;

  function new(bnf_env env);
    super.new("basic_cmds", env);
  endfunction

  // One command per die at once, then wait for all of them.
  task per_die(logic [7:0] opc, logic [7:0] faddr, bit use_fdata);
    bnf_desc d;
    for (int die = 0; die < NUM_DIES; die++) begin
      d = env.new_desc(opc, RING_MAINT, die);
      d.faddr = faddr;
      if (use_fdata) d.fdata = {8'(die), 8'hC3, 8'h3C, 8'(die * 7 + 1)};
      env.submit(d);
    end
    wait_all(400_000);
  endtask

  task check_registers();
    string bad[$];
    logic [31:0] v;
    bit err;
    env.fw.check_defaults(bad);
    foreach (bad[i]) bnf_report::info(0, name, bad[i]);
    if (bad.size() != 0)
      fail($sformatf("%0d registers differ from their reset values, first: %s", bad.size(), bad[0]
           ));
    env.apb.read(16'h0FF0, v, err);
    if (!err) fail("read of unmapped offset 0FF0h did not answer PSLVERR");
    env.apb.read(16'h0002, v, err);
    if (!err) fail("read of misaligned address 0002h did not answer PSLVERR");
    env.apb.write(R_ID, 32'h1234_5678, 4'hF, err);
    if (!err) fail("write to read-only ID did not answer PSLVERR");
    env.apb.read(R_ID, v, err);
    if (err || v != 32'h424E_4643) fail($sformatf("ID reads %08h after a refused write", v));
  endtask

  virtual task body();
    bnf_desc d;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    check_registers();
    if (failed()) return;
    init_env();
    if (failed()) return;
    per_die(DOP_RESET, 8'h00, 1'b0);
    per_die(DOP_READ_ID, 8'h00, 1'b0);
    per_die(DOP_READ_ID, 8'h20, 1'b0);
    per_die(DOP_READ_STATUS, 8'h00, 1'b0);
    per_die(DOP_SET_FEAT, 8'h10, 1'b1);
    per_die(DOP_GET_FEAT, 8'h10, 1'b0);
    per_die(DOP_GET_FEAT, 8'h89, 1'b0);
    if (failed()) return;
    // Program then erase one block per channel.
    for (int c = 0; c < NUM_CH; c++) begin
      int die;
      int row;
      die = c * DIES_PER_CH + (c % DIES_PER_CH);
      row = env.make_row(16 + 2 * c, 3);
      d   = env.new_program(RING_HOST_WR, die, row);
      env.submit(d);
    end
    wait_all(1_000_000);
    for (int c = 0; c < NUM_CH; c++) begin
      int die;
      die = c * DIES_PER_CH + (c % DIES_PER_CH);
      d   = env.new_erase(RING_MAINT, die, env.make_row(16 + 2 * c, 0));
      env.submit(d);
    end
    wait_all(1_000_000);
    for (int c = 0; c < NUM_CH; c++) begin
      d = env.new_desc(DOP_READ_STATUS, RING_MAINT, c * DIES_PER_CH + (c % DIES_PER_CH));
      env.submit(d);
    end
    wait_all(400_000);
    if (failed()) return;
    if (env.sb.n_cpl != 7 * NUM_DIES + 3 * NUM_CH)
      fail($sformatf("%0d completions, expected %0d", env.sb.n_cpl, 7 * NUM_DIES + 3 * NUM_CH));
    for (int dd = 0; dd < NUM_DIES; dd++) begin
      if (env.dies[dd].n_resets == 0) fail($sformatf("die %0d saw no reset command", dd));
    end
  endtask

endclass
