// xor_abort: aborts of stripe members, parity programs and rebuild reads (Cross-die XOR
// parity, "Abort and reset").
//
// Pages of one codeword (PAGE_CFG 1), stripes of three pages (two members and the parity).
// 1. During accumulation: a member's host data read is held 3,000 cycles (XOR_CTX_STATE:
//    accumulating, count 1, one member job record) and the member is aborted while its data
//    is outstanding: ABORTED once, its context broken (XOR_CTX_STATE), and the parity program
//    of that stripe ends STRIPE_INCOMPLETE.
// 2. During the parity staging: a member's host data read is held, the parity program of its
//    context waits for it in the DMA (XOR_CTX_STATE: state parity, count 1, one member job
//    record) and is aborted there (ABORTED, nothing programmed, the context cleared), then
//    the held member is aborted too (ABORTED, the context broken by its staging failure, or
//    free when that failure came before the parity's clear: the page does not order the two);
//    the next parity program of the context ends STRIPE_INCOMPLETE. (An abort during the
//    parity's readout itself, a window of IW cycles per sector, is not produced.)
// 3. While member reads sit in the decoders: every read has many bit errors at every offset
//    (the whole ladder runs), a rebuild read is aborted once a min-sum job of a member read has
//    started: ABORTED once, member index FFh; the engine is idle afterwards (XOR_INFO) and a
//    rebuild of the same page without errors completes REBUILT.
// After each phase every context is free and the model's stripe is complete again: a last
// stripe's parity page is checked on the die and rebuilt from.
class bnf_test_xor_abort extends bnf_test_xor_base;

  int n_aborted;
  int lat_min;  // the memory's read latency outside the held windows
  int lat_max;

  function new(bnf_env env);
    super.new("xor_abort", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc m0;
    bnf_desc m1;
    bnf_desc d;
    bnf_desc ps[$];
    bnf_tlm_pred p;
    longint unsigned la;
    logic [31:0] v;
    bit ok;
    env.set_array_times(600, 1500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 1;
    env.mem.ready_pct = 100;
    lat_min = env.mem.rd_lat_min;
    lat_max = env.mem.rd_lat_max;
    xor_init();
    if (failed()) return;
    stripe_dies(0, (NUM_DIES < 8) ? NUM_DIES : 8, dies);
    // 1. a member aborted while its host data is outstanding
    m0 = new_member(dies[0], env.make_row(90, 0), 0);
    run_one(m0);
    if (failed()) return;
    m1 = new_member(dies[1], env.make_row(90, 0), 0);
    submit_held(m1, ok);
    if (!ok) return;
    // accumulating: one member counted, the held one in a DMA job record
    check_ctx_word(0, 32'h0001_0101, "member held in its staging");
    abort_cmd(m1, 1'b0);
    if (failed()) return;
    env.model.xr.member_aborted(m1);
    wait_cid_ok(m1);
    check_ctx_state(0, "after the member abort");
    par = new_parity(dies[2], env.make_row(90, 0), 0, 2);
    run_one(par);
    settle(1_000_000, "parity after the member abort");
    if (failed()) return;
    check_ctx_free("after the member abort");
    // 2. a parity program aborted while it waits for a held member
    m0 = new_member(dies[0], env.make_row(91, 0), 0);
    run_one(m0);
    if (failed()) return;
    m1 = new_member(dies[1], env.make_row(91, 0), 0);
    submit_held(m1, ok);
    if (!ok) return;
    par = new_parity(dies[2], env.make_row(91, 0), 0, 2);
    env.submit(par);
    env.wait_cycles(400);
    if (env.completed.exists(int'(par.cid))) begin
      fail("the parity program completed before the member it waits for: the window was lost");
      return;
    end
    // the parity program's job record holds the context (state 2), the held member its own
    check_ctx_word(0, 32'h0001_0102, "parity program waiting for a held member");
    abort_cmd(par, 1'b0);
    abort_cmd(m1, 1'b0);
    if (failed()) return;
    env.model.xr.member_aborted(m1);
    wait_cid_ok(par);
    wait_cid_ok(m1);
    if (env.dies[par.die].is_programmed(int'(par.row)))
      fail("the parity program aborted in its wait programmed its page");
    check_two_aborts();
    run_one(new_parity(dies[2], env.make_row(91, 1), 0, 1));
    settle(1_000_000, "parity after the parity abort");
    if (failed()) return;
    check_ctx_free("after the parity abort");
    if (!rebuild_on) return;
    // 3. a rebuild aborted while its member reads are in the decoders
    submit_stripe('{dies[0], dies[1]}, dies[2], env.make_row(92, 0), 0, mem, par);
    settle(1_000_000, "stripe for the rebuild abort");
    if (failed()) return;
    others(mem, par, mem[0], ps);
    la = write_list(ps);
    env.err.mode = ERR_FIXED;
    for (int o = -8; o <= 8; o++) env.err.fixed_n[o] = 600;
    d = new_rebuild(mem[0].die, int'(mem[0].row), 0, 1, la, ps.size());
    env.submit(d);
    bnf_dec_mon_pkg::ev_q.delete();
    for (int t = 0; t < 40000 && !ms_job_seen(); t++) env.wait_cycles(8);
    if (!ms_job_seen()) begin
      fail("no member read of the rebuild reached the min-sum decoder");
      return;
    end
    abort_cmd(d, 1'b1);
    wait_cid_ok(d);
    settle(2_000_000, "rebuild abort");
    if (failed()) return;
    env.err.mode = ERR_ZERO;
    env.err.fixed_n.delete();
    env.fw.rd(R_XOR_INFO, v);
    if (v[8] !== 1'b0) fail($sformatf("XOR_INFO %08h: the rebuild engine busy after the abort", v));
    d = new_rebuild(mem[0].die, int'(mem[0].row), 0, 1, la, ps.size());
    env.submit(d);
    p = find_pred(d);
    if (p != null) check_rebuild_model(p, mem[0], mem);
    settle(1_000_000, "rebuild after the rebuild abort");
    if (failed()) return;
    check_ctx_free("at the end");
    env.fw.rd(R_XOR_ERR_CNT, v);
    if (v != {16'(env.model.xr.n_member_fail), 16'(env.model.xr.n_sinc)})
      fail($sformatf(
           "XOR_ERR_CNT %08h, expected %0d failed member stagings, %0d incomplete",
           v,
           env.model.xr.n_member_fail,
           env.model.xr.n_sinc
           ));
    if (n_aborted != 4) fail($sformatf("%0d commands aborted, expected 4", n_aborted));
  endtask

  // Submits member d with the memory's read latency at 3,000 cycles until its host data read
  // has been issued, then waits 200 cycles more; ok is 0 when the window was lost.
  task submit_held(bnf_desc d, output bit ok);
    int n_ar0;
    ok = 1'b0;
    n_ar0 = env.mem.n_ar;
    env.mem.rd_lat_min = 3000;
    env.mem.rd_lat_max = 3000;
    env.submit(d);
    for (int t = 0; t < 2000 && env.mem.n_ar < n_ar0 + 2; t++) env.wait_cycles(10);
    // the bursts already accepted keep their latency (and those of the same ID queue behind
    // them); the descriptors submitted next are fetched at the usual latency
    restore_latency();
    if (env.mem.n_ar < n_ar0 + 2) begin
      fail($sformatf("the host data read of %s never started", d.sprint()));
      return;
    end
    env.wait_cycles(200);
    if (env.completed.exists(int'(d.cid))) begin
      fail($sformatf("%s completed before its abort: the window was lost", d.sprint()));
      return;
    end
    ok = 1'b1;
  endtask

  // After the aborts of a waiting parity program and of the older member it waits for: the
  // page orders the parity's clear (at its abort) and the member's staging failure (breaks the
  // context) but not the two aborts' effects against each other, so the context is either
  // broken with no count (the clear first) or free (the failure first); anything else fails.
  // The model takes the state read, which changes nothing after it: the next parity program
  // of the context, expecting one member, ends STRIPE_INCOMPLETE either way.
  task check_two_aborts();
    logic [31:0] v;
    env.fw.xor_ctx_state(0, v);
    if (v == 32'h0) begin
      env.model.xr.clear(0);
      bnf_report::info(1, name, "after the parity abort: context 0 free (member failure first)");
    end else if (v != 32'h5) begin
      fail($sformatf("after the parity abort: XOR_CTX_STATE[0] %08h, expected 5 or 0", v));
    end
  endtask

  // XOR_CTX_STATE[c] against e, fields named on a mismatch: [1:0] state, [2] broken, [12:8]
  // count, [17:16] member programs holding a DMA job record (Cross-die XOR parity, Registers).
  task check_ctx_word(int c, logic [31:0] e, string when);
    logic [31:0] v;
    env.fw.xor_ctx_state(c, v);
    if (v != e)
      fail($sformatf(
           "%s: XOR_CTX_STATE[%0d] %08h (state %0d broken %0d count %0d member records %0d), %s",
           when,
           c,
           v,
           v[1:0],
           v[2],
           v[12:8],
           v[17:16],
           $sformatf(
               "expected %08h", e
           )
           ));
  endtask

  task restore_latency();
    env.mem.rd_lat_min = lat_min;
    env.mem.rd_lat_max = lat_max;
  endtask

  // Aborts d (found expected) and changes its prediction to the aborted completion: a program
  // not on its die, a rebuild read (member index FFh).
  task abort_cmd(bnf_desc d, bit is_rebuild);
    bit found;
    bnf_tlm_pred p;
    p = find_pred(d);
    env.fw.abort_cmd(d.cid, found);
    if (!found) begin
      fail($sformatf("abort of %s not found", d.sprint()));
      return;
    end
    if (p == null) begin
      fail($sformatf("abort of %s: no longer outstanding", d.sprint()));
      return;
    end
    if (is_rebuild) bnf_tlm_xor::rebuild_aborted(p);
    else bnf_tlm_abort::expect_aborted(env.model, p, 1'b0);
    n_aborted++;
  endtask

  task wait_cid_ok(bnf_desc d);
    bit ok;
    env.wait_cid(d.cid, 400_000, ok);
    if (!ok) fail($sformatf("no completion of the aborted %s", d.sprint()));
  endtask

  // Whether the monitor has recorded a min-sum job since the queue was emptied.
  function bit ms_job_seen();
    foreach (bnf_dec_mon_pkg::ev_q[i])
    if (bnf_dec_mon_pkg::ev_q[i].kind == bnf_dec_mon_pkg::DEV_MS_JOB) return 1'b1;
    return 1'b0;
  endfunction

endclass
