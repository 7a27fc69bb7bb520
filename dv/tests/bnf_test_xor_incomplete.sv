// xor_incomplete: parity programs of incomplete stripes, broken contexts, the member count's
// limit and the XOR descriptor rules (Cross-die XOR parity, sections Function, Member list,
// Descriptor and completion fields, Registers, Error log).
//
// Pages of one codeword (PAGE_CFG 1). Each phase leaves every context free:
// 1. a parity program expecting more members than its context took, and one expecting fewer:
//    STRIPE_INCOMPLETE, nothing programmed (the die holds no data for the page), logged;
// 2. a member whose host data read answers SLVERR: HOST_RD_ERR, its context broken
//    (XOR_CTX_STATE), so the parity program expecting every member, and one expecting only the
//    staged ones, end STRIPE_INCOMPLETE;
// 3. the same context then carries a complete stripe: its parity page is checked on the die and
//    one member is rebuilt from it (REBUILT); then a stripe with two pages on one die, one of
//    them rebuilt from a list that names the rebuild's own die (valid: REBUILT);
// 4. 32 members in one context: the count stops at 31 (XOR_CTX_STATE) and the 32nd breaks the
//    context, so the parity program expecting 31 ends STRIPE_INCOMPLETE;
// 5. rebuild reads whose list fetch answers SLVERR or DECERR (HOST_RD_ERR, member index FFh)
//    or whose list holds invalid entries (a die not below NUM_CH * DIES_PER_CH, reserved bits
//    of word 0 and of word 1, at boot-2ch a code not below NUM_CODES; INVALID with the lowest
//    invalid entry's index: 0, 1 or 2); the scoreboard checks that none of them wrote to the
//    host;
// 6. descriptors that break the XOR rules, each INVALID: a mode on the wrong opcode, a context
//    not below XOR_CTX, a count where none belongs and none where one does, a rebuild with a
//    context, a misaligned or stray list address, reserved word 8 bits, and any XOR mode with
//    XOR_CTRL xor_en cleared.
// XOR_ERR_CNT against the model's counts of incomplete stripes and failed member stagings;
// every error-log record compared with the model's after each phase.
class bnf_test_xor_incomplete extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_incomplete", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc d;
    bnf_desc ps[$];
    bnf_tlm_pred p;
    longint unsigned la;
    logic [31:0] v;
    int blk;
    env.set_array_times(600, 1500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 1;
    xor_init();
    if (failed()) return;
    calibrate();
    stripe_dies(0, (NUM_DIES < 8) ? NUM_DIES : 8, dies);
    // 1. counts that differ from the expected one
    for (int k = 0; k < 2; k++) begin
      int nm;
      nm = 2 + k;
      mem.delete();
      for (int i = 0; i < nm; i++) begin
        d = new_member(dies[i], env.make_row(80, k), k % XOR_NCTX);
        env.submit(d);
        mem.push_back(d);
      end
      par = new_parity(dies[nm], env.make_row(80, k), k % XOR_NCTX, (k == 0) ? nm + 1 : nm - 1);
      env.submit(par);
      settle(1_000_000, "parity program of an incomplete stripe");
      if (failed()) return;
      if (env.dies[par.die].is_programmed(int'(par.row)))
        fail($sformatf("STRIPE_INCOMPLETE parity %s programmed its page", par.sprint()));
    end
    check_ctx_free("after the incomplete stripes");
    check_log("incomplete stripes");
    // 2. a member that fails its staging breaks its context
    for (int k = 0; k < 2; k++) begin
      mem.delete();
      for (int i = 0; i < 3; i++) begin
        d = new_member(dies[i], env.make_row(81, k), 0);
        if (i == 1)
          env.mem.add_err_range(d.daddr + 2 * AXI_SB, d.daddr + 3 * AXI_SB, 2'b10, 1'b1, 1'b0);
        env.submit(d);
        mem.push_back(d);
      end
      settle(1_000_000, "members with a failed staging");
      env.mem.clear_err_ranges();
      if (failed()) return;
      check_ctx_state(0, "after a failed member staging");
      par = new_parity(dies[3], env.make_row(81, k), 0, (k == 0) ? 3 : 2);
      env.submit(par);
      settle(1_000_000, "parity program of a broken context");
      if (failed()) return;
    end
    check_ctx_free("after the broken contexts");
    check_log("broken contexts");
    // 3. a complete stripe in the same context
    submit_stripe('{dies[0], dies[1], dies[2]}, dies[3], env.make_row(82, 0), 0, mem, par);
    settle(1_000_000, "complete stripe after the incomplete ones");
    if (failed()) return;
    if (rebuild_on) begin
      others(mem, par, mem[1], ps);
      la = write_list(ps);
      d  = new_rebuild(mem[1].die, int'(mem[1].row), 0, 1, la, ps.size());
      env.submit(d);
      p = find_pred(d);
      if (p != null) check_rebuild_model(p, mem[1], mem);
      settle(1_000_000, "rebuild from the complete stripe");
      if (failed()) return;
      // 3b. a stripe with two pages on one die: the list of the rebuild of one of them names
      // the rebuild's own die (a valid entry: the page lets entries name any die)
      mem.delete();
      d = new_member(dies[0], env.make_row(85, 0), 0);
      env.submit(d);
      mem.push_back(d);
      d = new_member(dies[0], env.make_row(85, 1), 0);
      env.submit(d);
      mem.push_back(d);
      d = new_member(dies[1], env.make_row(85, 0), 0);
      env.submit(d);
      mem.push_back(d);
      par = new_parity(dies[2], env.make_row(85, 0), 0, 3);
      env.submit(par);
      settle(1_000_000, "stripe with two pages on one die");
      if (failed()) return;
      others(mem, par, mem[0], ps);
      la = write_list(ps);
      d  = new_rebuild(mem[0].die, int'(mem[0].row), 0, 1, la, ps.size());
      env.submit(d);
      p = find_pred(d);
      if (p != null) check_rebuild_model(p, mem[0], mem);
      settle(1_000_000, "rebuild from a list naming its own die");
      if (failed()) return;
    end else begin
      settle(1_000_000, "complete stripe");
    end
    // 4. the member count's limit: 31 members count, the 32nd breaks the context
    mem.delete();
    blk = 83;
    for (int i = 0; i < 32; i++) begin
      d = new_member(dies[i%dies.size()], env.make_row(blk, i / dies.size()), 1 % XOR_NCTX);
      env.submit(d);
      mem.push_back(d);
      if (i == 30) begin
        settle(3_000_000, "31 members");
        if (failed()) return;
        check_ctx_state(1 % XOR_NCTX, "after 31 members");
      end
    end
    settle(1_000_000, "32 members");
    if (failed()) return;
    check_ctx_state(1 % XOR_NCTX, "after 32 members");
    par = new_parity(dies[0], env.make_row(blk, 31), 1 % XOR_NCTX, 31);
    env.submit(par);
    settle(1_000_000, "parity program after 32 members");
    if (failed()) return;
    check_ctx_free("after the member limit");
    check_log("member limit");
    // 5. rebuild reads whose list cannot be used
    others(mem, par, mem[0], ps);
    ps = ps[0:2];
    la = write_list(ps);
    if (rebuild_on) begin
      env.mem.add_err_range(la, la + 8, 2'b10, 1'b1, 1'b0);
      submit_rebuild_exp(mem[0], la, ST_HOST_RD_ERR, 8'hFF);
      settle(1_000_000, "rebuild whose list fetch fails");
      env.mem.clear_err_ranges();
      if (failed()) return;
      // DECERR on the second entry of a list of valid entries
      la = write_list(ps);
      env.mem.add_err_range(la + 8, la + 16, 2'b11, 1'b1, 1'b0);
      submit_rebuild_exp(mem[0], la, ST_HOST_RD_ERR, 8'hFF);
      settle(1_000_000, "rebuild whose list fetch answers DECERR");
      env.mem.clear_err_ranges();
      if (failed()) return;
      // invalid entries, the lowest one's index: a die not below NUM_CH * DIES_PER_CH (entry
      // 2) and a reserved bit of word 1 (entry 1): index 1
      la = write_list(ps);
      env.mem.wr32(la + 8 * 2, {8'(NUM_DIES), 4'h0, ps[2].row});
      env.mem.wr32(la + 8 * 1 + 4, 32'h4);
      submit_rebuild_exp(mem[0], la, ST_INVALID, 8'h01);
      // a reserved bit of word 0 ([23:20]) at entry 1, a code not below NUM_CODES at entry 2
      // (boot-2ch: two codes): index 1
      la = write_list(ps);
      env.mem.wr32(la + 8 * 1, {8'(ps[1].die), 4'h8, ps[1].row});
      if (NUM_CODES < 4) env.mem.wr32(la + 8 * 2 + 4, 32'h3);
      submit_rebuild_exp(mem[0], la, ST_INVALID, 8'h01);
      // the top reserved bit of word 1 at entry 0: index 0
      la = write_list(ps);
      env.mem.wr32(la + 4, 32'h8000_0000);
      submit_rebuild_exp(mem[0], la, ST_INVALID, 8'h00);
      // only the last entry invalid (a die not below NUM_CH * DIES_PER_CH): index 2
      la = write_list(ps);
      env.mem.wr32(la + 8 * 2, {8'hFF, 4'h0, ps[2].row});
      submit_rebuild_exp(mem[0], la, ST_INVALID, 8'h02);
      settle(1_000_000, "rebuilds with invalid list entries");
      if (failed()) return;
      check_log("unusable lists");
    end
    // 6. descriptors against the XOR rules
    la = write_list(ps);
    d = env.new_read(RING_HOST_RD, dies[0], env.make_row(82, 0), 0, 1);
    d.xmode = XMODE_MEMBER;
    submit_invalid(d, "a member mode on a read");
    d = new_member(dies[0], env.make_row(84, 0), 0);
    d.xmode = XMODE_REBUILD;
    d.xcnt = 2;
    d.xlist = la;
    submit_invalid(d, "a rebuild mode on a program");
    d = new_member(dies[0], env.make_row(84, 0), XOR_NCTX);
    submit_invalid(d, "a context not below XOR_CTX");
    d = new_member(dies[0], env.make_row(84, 0), 0);
    d.xcnt = 1;
    submit_invalid(d, "a member with a count");
    d = new_parity(dies[0], env.make_row(84, 0), 0, 0);
    submit_invalid(d, "a parity program with a count of 0");
    d = new_rebuild(dies[0], env.make_row(82, 0), 0, 1, la, 0);
    submit_invalid(d, "a rebuild with a list of 0 entries");
    d = new_rebuild(dies[0], env.make_row(82, 0), 0, 1, la, 2);
    d.xctx = 1;
    submit_invalid(d, "a rebuild with a context");
    d = new_rebuild(dies[0], env.make_row(82, 0), 0, 1, la + 8, 2);
    submit_invalid(d, "a list address not 256-byte aligned");
    d = new_member(dies[0], env.make_row(84, 0), 0);
    d.xlist = la;
    submit_invalid(d, "a list address on a member");
    d = new_member(dies[0], env.make_row(84, 0), 0);
    d.rsvd[8] = 32'h0000_0008;
    submit_invalid(d, "word 8 bit 3");
    d = env.new_program(RING_HOST_WR, dies[0], env.make_row(84, 0));
    d.rsvd[8] = 32'h0001_0000;
    submit_invalid(d, "the sweep apply bit on a program");
    settle(1_000_000, "invalid descriptors");
    if (failed()) return;
    check_log("invalid descriptors");
    env.fw.xor_enable(1'b0);
    d = new_member(dies[0], env.make_row(84, 0), 0);
    submit_invalid(d, "a member with XOR disabled");
    d = new_rebuild(dies[0], env.make_row(82, 0), 0, 1, la, 2);
    submit_invalid(d, "a rebuild with XOR disabled");
    settle(1_000_000, "XOR disabled");
    if (failed()) return;
    check_log("XOR disabled");
    env.fw.rd(R_XOR_ERR_CNT, v);
    if (v != {16'(env.model.xr.n_member_fail), 16'(env.model.xr.n_sinc)})
      fail($sformatf(
           "XOR_ERR_CNT %08h, expected %0d failed member stagings, %0d incomplete",
           v,
           env.model.xr.n_member_fail,
           env.model.xr.n_sinc
           ));
    check_ctx_free("at the end");
  endtask

  // A rebuild of the first codeword of t from the 3-entry list at la, whose prediction must be
  // status st with member index idx.
  task submit_rebuild_exp(bnf_desc t, longint unsigned la, logic [7:0] st, logic [7:0] idx);
    bnf_desc d;
    d = new_rebuild(t.die, int'(t.row), 0, 1, la, 3);
    env.submit(d);
    expect_pred(d, st, idx);
  endtask

  task submit_invalid(bnf_desc d, string what);
    bnf_tlm_pred p;
    env.submit(d);
    p = find_pred(d);
    if (p != null && p.status != ST_INVALID)
      fail($sformatf("model: %s (%s) predicted %s, expected INVALID", what, d.sprint(), p.sprint()
           ));
  endtask

endclass
