// bnf_test_base: what every top-level test shares.
//
// execute() starts the environment, resets the block through its ports, runs the test's
// body() and the end-of-test checks (every command completed, scoreboard clean). An error
// watch ends the run as soon as any component, checker or the test itself has failed.
// report() prints exactly one result line; the harness exits non-zero when failed().
// A test made of independent phases may run them as parts: +PART=<k> runs the test's set-up
// and then only the phases of part k (in_part), each with its own checks; without +PART every
// phase runs, in order.
virtual class bnf_test_base;

  string  name;
  bnf_env env;
  bit     fail_flag;
  string  fail_msg;
  bit     reported;
  int     part;

  function new(string name, bnf_env env);
    this.name = name;
    this.env  = env;
    part      = plusarg_int("PART", -1);
  endfunction

  // Whether the phases of part k run in this run.
  function bit in_part(int k);
    return part < 0 || part == k;
  endfunction

  pure virtual task body();

  function void fail(string why);
    if (!fail_flag) fail_msg = why;
    fail_flag = 1'b1;
    bnf_report::info(0, name, {"failure: ", why});
  endfunction

  // A test step that reads internal signals of bnf_top fails in the gate-level run (BNF_GLS):
  // the netlist has no internal names, so the step is left out there.
  function void gls_unavailable(string what);
    fail({what, ": reads internal signals of bnf_top, which the gate-level netlist does not have"});
  endfunction

  function bit failed();
    return fail_flag || bnf_report::n_errors != 0 || bnf_chk_pkg::chk_errors != 0;
  endfunction

  function string reason();
    if (bnf_chk_pkg::chk_errors != 0 && bnf_report::n_errors == 0 && !fail_flag)
      return {"checker: ", bnf_chk_pkg::chk_first_msg};
    if (bnf_report::n_errors != 0 && !fail_flag) return bnf_report::first_error;
    return fail_msg;
  endfunction

  function void report();
    string who;
    if (reported) return;
    reported = 1'b1;
    who = (part < 0) ? name : $sformatf("%s part %0d", name, part);
    $display("%s%s", $sformatf("SUMMARY %s: %0d completions, %0d sectors and %0d pages checked, ",
                               who, env.sb.n_cpl, env.sb.n_sectors_checked, env.sb.n_pages_checked),
             $sformatf("%0d env errors, %0d checker errors, core cycle %0d", bnf_report::n_errors,
                       bnf_chk_pkg::chk_errors, env.ctl_vif.cycle));
    if (failed()) $display("TEST FAILED: %s: %s", who, reason());
    else $display("TEST PASSED: %s", who);
  endfunction

  task error_watch();
    forever begin
      env.wait_cycles(64);
      if (failed()) begin
        // Let the messages of the same cycle come out, then stop.
        env.wait_cycles(4);
        report();
        bnf_report::write_coverage();
        $fatal(1, "test failed");
      end
    end
  endtask

  task execute();
    env.start();
    fork
      error_watch();
    join_none
    env.reset(40);
    body();
    if (!failed()) env.sb.final_check();
    if (!failed() && env.fw.initialized) check_slots();
  endtask

  // With every command completed the buffer holds no slot: the free count must come back to
  // BUF_SLOTS (a slot that leaks stays taken).
  task check_slots();
    int n;
    env.wait_cycles(400);
    env.fw.pool_free(n);
    if (n != BUF_SLOTS)
      fail($sformatf("%0d buffer slots free with no command outstanding, expected %0d", n, BUF_SLOTS
           ));
  endtask

  // Firmware initialization; a failure here (the block not answering) ends the test.
  task init_env();
    env.init();
    if (failed()) return;
    bnf_report::info(1, name, $sformatf("initialized at core cycle %0d", env.ctl_vif.cycle));
  endtask

  // Submits d and waits for its completion.
  task run_one(bnf_desc d, int unsigned max_cycles = 2_000_000);
    bit ok;
    env.submit(d);
    env.wait_cid(d.cid, max_cycles, ok);
    if (!ok) fail($sformatf("no completion for %s within %0d cycles", d.sprint(), max_cycles));
  endtask

  task wait_all(int unsigned max_cycles);
    bit ok;
    env.wait_idle(max_cycles, ok);
    if (!ok)
      fail($sformatf(
           "%0d commands without completion after %0d cycles (first: %s)",
           env.sb.pend.size(),
           max_cycles,
           env.sb.pend[0].d.sprint()
           ));
  endtask

  // The i-th die in channel-first order: die i / NUM_CH of channel i % NUM_CH. Commands given
  // to the dies in this order keep every channel busy from the start; in index order the
  // first channel's dies would take the tags and write slots first.
  function int die_striped(int i);
    return (i % NUM_CH) * DIES_PER_CH + i / NUM_CH;
  endfunction

  function int plusarg_int(string name, int dflt);
    int v;
    if ($value$plusargs({name, "=%d"}, v)) return v;
    return dflt;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Backdoor into the codeword buffer, for the write-path CRC tests: a hierarchical reference
  // into bank 0's RAM wrapper (Buffer manager, "Parameters and derived sizes", bank mapping).
  // Bank 0 holds word w0 = (BUF_BANKS - s mod BUF_BANKS) mod BUF_BANKS of slot s, a word of the
  // sector data, at address s * BUF_WPB + w0 / BUF_BANKS.
  // ------------------------------------------------------------------------------------------
  localparam int BUF_WPS = BC_MAX * Z_MAX / AXI_DW;
  localparam int BUF_WPB = BUF_WPS / BUF_BANKS;

  function int buf_word0(int s);
    return (BUF_BANKS - s % BUF_BANKS) % BUF_BANKS;
  endfunction

  function logic [AXI_DW-1:0] buf_expect_word(bnf_desc d, int w);
    logic [AXI_DW-1:0] v;
    for (int b = 0; b < AXI_SB; b++) v[8*b+:8] = d.data[AXI_SB*w+b];
    return v;
  endfunction

  // The slot whose bank 0 word holds sector 0 of d, or -1.
  function int buf_find_slot(bnf_desc d);
`ifdef BNF_GLS
    gls_unavailable("buf_find_slot");
    return -1;
`else
    for (int s = 0; s < BUF_SLOTS; s++) begin
      int a;
      a = s * BUF_WPB + buf_word0(s) / BUF_BANKS;
      if (bnf_tb.u_dut.u_buf.g_bank[0].u_bank.u_ram.g_flops.rb_mem_q[a] === buf_expect_word(
              d, buf_word0(s)
          ))
        return s;
    end
    return -1;
`endif
  endfunction

  // Flips one data bit of slot's bank 0 word. The shadow copies of the RAM checker and of the
  // buffer's data checker take the same fault, so they keep checking everything else.
  function void buf_flip_bit(int slot);
`ifdef BNF_GLS
    gls_unavailable("buf_flip_bit");
`else
    int a;
    logic [AXI_DW-1:0] w;
    a = slot * BUF_WPB + buf_word0(slot) / BUF_BANKS;
    w = bnf_tb.u_dut.u_buf.g_bank[0].u_bank.u_ram.g_flops.rb_mem_q[a];
    w[0] = ~w[0];
    bnf_tb.u_dut.u_buf.g_bank[0].u_bank.u_ram.g_flops.rb_mem_q[a] = w;
    if (bnf_tb.u_dut.u_buf.g_bank[0].u_bank.u_ram.u_bnf_ram_1p_chk.model.exists(a))
      bnf_tb.u_dut.u_buf.g_bank[0].u_bank.u_ram.u_bnf_ram_1p_chk.model[a] = w;
    if (bnf_tb.u_dut.u_buf.u_bnf_buf_chk.shadow.exists(slot * BUF_WPS + buf_word0(slot)))
      bnf_tb.u_dut.u_buf.u_bnf_buf_chk.shadow[slot*BUF_WPS+buf_word0(slot)] = w;
    bnf_report::info(1, name, $sformatf(
                     "slot %0d word %0d: one bit flipped at core cycle %0d",
                     slot,
                     buf_word0(
                         slot
                     ),
                     env.ctl_vif.cycle
                     ));
`endif
  endfunction

endclass
