// xor_reset_decode: the block is reset while a rebuild read has member reads in flight (Cross-die XOR
// parity, "Abort and reset": after a reset every context is free and the rebuild engine idle).
//
// A stripe of three one-codeword pages (two members and the parity, PAGE_CFG 1) is programmed,
// then a rebuild of the first member's page is submitted with many bit errors at every offset,
// so that its member reads run the whole ladder. Once a member read has a min-sum job and
// XOR_INFO [8] shows the engine busy, rst_n and every phy_rst_n are asserted: the rebuild is
// lost (it never completes). After the reset XOR_INFO [8] reads 0 and every context reads free
// before the block is set up again; after the set-up and a reset of every die, the same rebuild
// without read errors completes REBUILT (completion, member index, word 1 and sectors from the
// reference model), XOR_REB_CNT counts it alone and every context is free.
class bnf_test_xor_reset_decode extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_reset_decode", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc d;
    bnf_desc ps[$];
    bnf_tlm_pred p;
    bnf_tlm_pred dropped[$];
    longint unsigned la;
    logic [31:0] v;
    env.set_array_times(600, 2500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 1;
    xor_init();
    if (failed()) return;
    stripe_dies(0, 3, dies);
    submit_stripe('{dies[0], dies[1]}, dies[2], env.make_row(94, 0), 0, mem, par);
    settle(1_000_000, "stripe programmed");
    if (failed()) return;
    if (!rebuild_on) return;
    // The rebuild cut by the reset.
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
    env.fw.rd(R_XOR_INFO, v);
    if (v[8] !== 1'b1) fail($sformatf("XOR_INFO %08h with member reads in flight: engine idle", v));
    env.reset(60);
    env.sb.drop_pending(dropped);
    if (dropped.size() != 1 || dropped[0].d != d)
      fail($sformatf(
           "%0d commands outstanding at the reset, expected the rebuild alone", dropped.size()));
    env.fw.forget_state();
    env.model.forget_die_state();
    env.err.mode = ERR_ZERO;
    env.err.fixed_n.delete();
    // Before the set-up: the engine idle, every context free.
    env.fw.rd(R_XOR_INFO, v);
    if (v[8] !== 1'b0) fail($sformatf("XOR_INFO %08h after the reset: engine busy", v));
    for (int c = 0; c < XOR_NCTX; c++) begin
      env.fw.xor_ctx_state(c, v);
      if (v != 32'h0) fail($sformatf("after the reset: XOR_CTX_STATE[%0d] %08h, expected 0", c, v));
    end
    if (failed()) return;
    // Set-up again, every die reset (the member reads' operations were cut).
    xor_init();
    if (failed()) return;
    for (int k = 0; k < NUM_DIES; k++) env.submit(env.new_desc(DOP_RESET, RING_MAINT, k));
    settle(1_000_000, "dies reset");
    if (failed()) return;
    // The same rebuild, without read errors.
    d = new_rebuild(mem[0].die, int'(mem[0].row), 0, 1, la, ps.size());
    env.submit(d);
    p = find_pred(d);
    if (p != null) check_rebuild_model(p, mem[0], mem);
    settle(1_000_000, "rebuild after the reset");
    if (failed()) return;
    if (env.sb.n_rebuilt_checked != 1)
      fail($sformatf(
           "%0d rebuild reads completed REBUILT as predicted, expected 1", env.sb.n_rebuilt_checked
           ));
    env.fw.rd(R_XOR_REB_CNT, v);
    if (v != 32'h1) fail($sformatf("XOR_REB_CNT %08h, expected 1 rebuilt and none failed", v));
    check_ctx_free("at the end");
  endtask

  // Whether the monitor has recorded a min-sum job since the queue was emptied.
  function bit ms_job_seen();
    foreach (bnf_dec_mon_pkg::ev_q[i])
    if (bnf_dec_mon_pkg::ev_q[i].kind == bnf_dec_mon_pkg::DEV_MS_JOB) return 1'b1;
    return 1'b0;
  endfunction

endclass
