// xor_rebuild_tags: more rebuild reads outstanding than the tag table has tags (Cross-die XOR
// parity, "Rebuild read" and "Tags of member reads").
//
// Rebuild reads are processed one at a time in tag allocation order, a later one waiting with
// its tag, and each member read holds a tag of its own, taken under the rebuild's ring's rules.
// The test fills the host-read ring with rebuild reads so that, as far as the ring's rules let
// them, rebuilds waiting with their tags hold every tag the ring can take while the first one
// needs tags for its member reads: every rebuild must still complete (the requirements: no
// hang), REBUILT, its sectors checked by the scoreboard. Pages of one codeword (PAGE_CFG 1), no
// read errors; one stripe of P pages (P - 1 members and the parity, P = 8 or the number of
// dies); NUM_TAGS + 4 rebuild reads of the stripe's pages, the targets in turn, each from the
// list of the other P - 1 pages (in either order), submitted back to back; then XOR_REB_CNT
// counts them all and XOR_INFO shows the engine idle.
class bnf_test_xor_rebuild_tags extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_rebuild_tags", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc pages[$];
    int n_rb;
    int pp;
    logic [31:0] v;
    env.set_array_times(600, 1500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 1;
    xor_init();
    if (failed()) return;
    pp = (NUM_DIES < 8) ? NUM_DIES : 8;
    stripe_dies(0, pp, dies);
    submit_stripe(dies[0:pp-2], dies[pp-1], env.make_row(130, 0), 0, mem, par);
    settle(2_000_000, "stripe");
    if (failed()) return;
    if (!rebuild_on) return;
    foreach (mem[i]) pages.push_back(mem[i]);
    pages.push_back(par);
    n_rb = NUM_TAGS + 4;
    for (int k = 0; k < n_rb; k++) begin
      bnf_desc t;
      bnf_desc ps[$];
      bnf_desc d;
      bnf_tlm_pred p;
      longint unsigned la;
      t = pages[k%pages.size()];
      others(mem, par, t, ps);
      if ((k % 2) == 1) ps.reverse();
      la = write_list(ps);
      d  = new_rebuild(t.die, int'(t.row), 0, 1, la, ps.size());
      env.submit(d);
      p = find_pred(d);
      if (p != null) check_rebuild_model(p, t, mem);
    end
    settle(4_000_000, "rebuild reads beyond the tag count");
    if (failed()) return;
    if (env.sb.n_rebuilt_checked != n_rb)
      fail($sformatf(
           "%0d rebuild reads completed REBUILT as predicted, expected %0d",
           env.sb.n_rebuilt_checked,
           n_rb
           ));
    env.fw.rd(R_XOR_REB_CNT, v);
    if (v != 32'(n_rb))
      fail($sformatf("XOR_REB_CNT %08h, expected %0d rebuilt and none failed", v, n_rb));
    env.fw.rd(R_XOR_INFO, v);
    if (v[8] !== 1'b0) fail($sformatf("XOR_INFO %08h: the rebuild engine busy at the end", v));
    check_ctx_free("at the end");
  endtask

endclass
