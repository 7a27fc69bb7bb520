// xor_mix: stripe programs, parity programs and rebuild reads mixed with host reads and with
// suspends of the members' programs (Cross-die XOR parity, "Ordering and flow control";
// Die scheduler, suspend).
//
// Pages of two codewords (PAGE_CFG 2), a few bit errors per codeword. Stripe A (P pages on P
// dies, channel first, P = 8 or the number of dies) is programmed first. Then, with a program
// time of 20,000 PHY cycles, stripe B's members go to the same dies (another block) one by
// one, and once each member's program is in its array time, a host read of the page of stripe A
// on its die and, every other member, a rebuild read of the next page of stripe A (whose list
// names that die), so that host reads and member reads find their dies programming and suspend
// them; B's parity program follows its members. Every completion,
// parity page and rebuilt or read sector is checked by the scoreboard against the model (the
// array reads of a page that a rebuild's member read shares are not checked). The test fails
// when no program was suspended (the mix missed its purpose). Then die F is marked failed (its
// reads noise) and its page of stripe B is rebuilt while host reads of the other pages of B
// are outstanding.
class bnf_test_xor_mix extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_mix", env);
  endfunction

  virtual task body();
    int pp;
    int dies[$];
    bnf_desc ma[$];
    bnf_desc pa;
    bnf_desc mb[$];
    bnf_desc pb;
    bnf_desc pages_a[$];
    bnf_desc ps[$];
    bnf_desc d;
    bnf_tlm_pred p;
    longint unsigned la;
    int susp0;
    int susp1;
    int f;
    int n_rb;
    env.set_array_times(600, 2500, 3000);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = 3;
    env.fw.cw_per_page = 2;
    xor_init();
    if (failed()) return;
    pp = (NUM_DIES < 8) ? NUM_DIES : 8;
    stripe_dies(0, pp, dies);
    // Stripe A
    submit_stripe(dies[0:pp-2], dies[pp-1], env.make_row(100, 0), 0, ma, pa);
    settle(2_000_000, "stripe A");
    if (failed()) return;
    foreach (ma[i]) pages_a.push_back(ma[i]);
    pages_a.push_back(pa);
    // Stripe B's members on programming dies, host reads and rebuilds of stripe A behind them
    foreach (env.dies[k]) env.dies[k].t_prog = 20000;
    susp0 = 0;
    foreach (env.dies[k]) susp0 += env.dies[k].n_suspends;
    mb.delete();
    n_rb = 0;
    for (int i = 0; i < pp - 1; i++) begin
      bnf_desc t;
      d = new_member(dies[i], env.make_row(102, 0), 1 % XOR_NCTX);
      env.submit(d);
      mb.push_back(d);
      // the member's program is in its array time after its staging and data-in
      env.wait_cycles(10000);
      t = pages_a[i];
      env.submit(env.new_read(RING_HOST_RD, t.die, int'(t.row), 0, 2));
      if (rebuild_on && (i % 2) == 0) begin
        t = pages_a[i+1];
        others(ma, pa, t, ps);
        la = write_list(ps);
        d  = new_rebuild(t.die, int'(t.row), 0, 2, la, ps.size());
        env.submit(d);
        p = find_pred(d);
        if (p != null) check_rebuild_model(p, t, ma);
        n_rb++;
      end
    end
    pb = new_parity(dies[pp-1], env.make_row(102, 0), 1 % XOR_NCTX, pp - 1);
    env.submit(pb);
    settle(4_000_000, "stripe B among reads and rebuilds");
    if (failed()) return;
    susp1 = 0;
    foreach (env.dies[k]) susp1 += env.dies[k].n_suspends;
    bnf_report::info(1, name, $sformatf(
                     "%0d suspends, %0d rebuilds during stripe B", susp1 - susp0, n_rb));
    if (susp1 == susp0) fail("no program was suspended: the mix missed its purpose");
    foreach (env.dies[k]) env.dies[k].t_prog = 2500;
    check_ctx_free("after stripe B");
    if (!rebuild_on) return;
    // Die F fails; its page of B is rebuilt among host reads of the other pages of B
    f = dies[1];
    env.err.set_die_fail(f, DF_UNCORR);
    others(mb, pb, mb[1], ps);
    foreach (ps[i])
      if ((i % 2) == 0) env.submit(env.new_read(RING_HOST_RD, ps[i].die, int'(ps[i].row), 0, 2));
    la = write_list(ps);
    d  = new_rebuild(f, int'(mb[1].row), 0, 2, la, ps.size());
    env.submit(d);
    p = find_pred(d);
    if (p != null) check_rebuild_model(p, mb[1], mb);
    foreach (ps[i])
      if ((i % 2) == 1) env.submit(env.new_read(RING_HOST_RD, ps[i].die, int'(ps[i].row), 0, 2));
    settle(2_000_000, "rebuild of the failed die among host reads");
    env.err.set_die_fail(f, DF_NONE);
    if (failed()) return;
    check_ctx_free("at the end");
  endtask

endclass
