// xor_reset: a reset of the block under stripe and rebuild traffic leaves every stripe context
// free and the rebuild engine idle (Cross-die XOR parity, "Abort and reset").
//
// Pages of one codeword (PAGE_CFG 1), stripes of three pages (two members and the parity).
// Before the reset: stripe S (context 0) is programmed complete; then context 0 takes two more
// members (accumulating, count 2), context 1 takes one member whose host data read is held by
// the memory (3,000 cycles) and a parity program that waits for it in the DMA, and (unless
// +XOR_REBUILD=0) a rebuild read of a page of S runs with many bit errors at every offset, so
// that its member reads run the whole ladder. rst_n and every phy_rst_n are asserted together
// a random 200 .. 1,200 cycles after the rebuild's submission. The commands in flight are lost
// (no completion may follow); the pages they programmed become unknown to the model. Right
// after the reset, before any set-up: XOR_CTX_STATE reads 0 for every context, XOR_INFO gives
// XOR_CTX and rebuild engine idle, XOR_ERR_CNT and XOR_REB_CNT read 0. After the set-up and a
// reset of every die: a stripe in each of contexts 0 and 1, whose parity programs expect only
// the new members (a context left holding a count, a broken flag or data from before the
// reset makes the parity STRIPE_INCOMPLETE or its page differ from the model's image on the
// die), and a rebuild of a page of the new stripe of context 0 (REBUILT, its sectors checked).
// Every context free at the end, and every buffer slot free (the base test).
class bnf_test_xor_reset extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_reset", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc ms[$];
    bnf_desc ps_s;
    bnf_desc m;
    bnf_desc par;
    bnf_desc rb;
    bnf_desc ps[$];
    bnf_desc mem[$];
    bnf_tlm_pred dropped[$];
    longint unsigned la;
    logic [31:0] v;
    int lat_min;
    int lat_max;
    int n_ar0;
    int nd;
    bit rb_open;
    env.set_array_times(600, 1500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 1;
    env.mem.ready_pct = 100;
    lat_min = env.mem.rd_lat_min;
    lat_max = env.mem.rd_lat_max;
    xor_init();
    if (failed()) return;
    stripe_dies(0, (NUM_DIES < 8) ? NUM_DIES : 8, dies);
    nd = dies.size();
    // Stripe S, complete
    submit_stripe('{dies[0], dies[1]}, dies[2], env.make_row(120, 0), 0, ms, ps_s);
    settle(1_000_000, "stripe S");
    if (failed()) return;
    // Traffic cut by the reset: context 0 accumulating, context 1's parity waiting
    env.submit(new_member(dies[0], env.make_row(121, 0), 0));
    env.submit(new_member(dies[1], env.make_row(121, 0), 0));
    settle(1_000_000, "two members of context 0");
    if (failed()) return;
    check_ctx_state(0, "context 0 accumulating");
    n_ar0 = env.mem.n_ar;
    env.mem.rd_lat_min = 3000;
    env.mem.rd_lat_max = 3000;
    m = new_member(dies[2%nd], env.make_row(121, 0), 1);
    env.submit(m);
    for (int t = 0; t < 2000 && env.mem.n_ar < n_ar0 + 2; t++) env.wait_cycles(10);
    env.mem.rd_lat_min = lat_min;
    env.mem.rd_lat_max = lat_max;
    if (env.mem.n_ar < n_ar0 + 2) begin
      fail($sformatf("the host data read of %s never started", m.sprint()));
      return;
    end
    par = new_parity(dies[3%nd], env.make_row(121, 0), 1, 1);
    env.submit(par);
    rb_open = 1'b0;
    if (rebuild_on) begin
      others(ms, ps_s, ms[0], ps);
      la = write_list(ps);
      env.err.mode = ERR_FIXED;
      for (int o = -8; o <= 8; o++) env.err.fixed_n[o] = 600;
      rb = new_rebuild(ms[0].die, int'(ms[0].row), 0, 1, la, ps.size());
      env.submit(rb);
      rb_open = 1'b1;
    end
    env.wait_cycles(env.rng.range(200, 1200));
    if (env.completed.exists(int'(par.cid)) || env.completed.exists(int'(m.cid)))
      fail("the held member or the parity program completed before the reset: window lost");
    if (rb_open && env.completed.exists(int'(rb.cid)))
      fail("the rebuild read completed before the reset: window lost");
    if (failed()) return;
    env.reset(60);
    env.sb.drop_pending(dropped);
    foreach (dropped[i])
      if (dropped[i].d.opc == DOP_PROGRAM)
        env.model.mark_unknown(dropped[i].d.die, int'(dropped[i].d.row));
    env.fw.forget_state();
    env.model.forget_die_state();
    env.err.mode = ERR_ZERO;
    env.err.fixed_n.delete();
    bnf_report::info(1, name, $sformatf("reset with %0d commands in flight", dropped.size()));
    if (dropped.size() < 2) fail($sformatf("%0d commands in flight at the reset", dropped.size()));
    // Right after the reset
    check_ctx_free("right after the reset");
    env.fw.rd(R_XOR_INFO, v);
    if (int'(v[3:0]) != XOR_NCTX || v[8] !== 1'b0)
      fail($sformatf(
           "after the reset: XOR_INFO %08h, expected %0d contexts and the rebuild %s",
           v,
           XOR_NCTX,
           "engine idle"
           ));
    env.fw.rd(R_XOR_ERR_CNT, v);
    if (v != 32'h0) fail($sformatf("after the reset: XOR_ERR_CNT %08h, expected 0", v));
    env.fw.rd(R_XOR_REB_CNT, v);
    if (v != 32'h0) fail($sformatf("after the reset: XOR_REB_CNT %08h, expected 0", v));
    if (failed()) return;
    // Set-up again, every die reset (their operations were cut)
    init_env();
    if (failed()) return;
    for (int d = 0; d < NUM_DIES; d++) env.submit(env.new_desc(DOP_RESET, RING_MAINT, d));
    wait_all(1_000_000);
    if (failed()) return;
    check_ctx_free("after the set-up");
    // New stripes in the contexts that held traffic
    submit_stripe('{dies[0], dies[1]}, dies[2], env.make_row(122, 0), 0, mem, par);
    submit_stripe('{dies[1], dies[2]}, dies[3%nd], env.make_row(123, 0), 1, ps, m);
    settle(1_000_000, "stripes after the reset");
    if (failed()) return;
    check_ctx_free("after the stripes");
    if (rebuild_on) begin
      bnf_tlm_pred p;
      bnf_desc q[$];
      others(mem, par, mem[1], q);
      la = write_list(q);
      rb = new_rebuild(mem[1].die, int'(mem[1].row), 0, 1, la, q.size());
      env.submit(rb);
      p = find_pred(rb);
      if (p != null) check_rebuild_model(p, mem[1], mem);
      settle(1_000_000, "rebuild after the reset");
      if (failed()) return;
      env.fw.rd(R_XOR_REB_CNT, v);
      if (v != 32'h1) fail($sformatf("XOR_REB_CNT %08h, expected 1 rebuilt, none failed", v));
    end
    check_ctx_free("at the end");
  endtask

endclass
