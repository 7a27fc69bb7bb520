// xor_rebuild_reserve: rebuild reads whose member reads find no tag under the reserve rule
// alone (the Cross-die XOR parity page, "Rebuild read" and "Tags of member reads"; Queue
// manager, "Tag allocation and decode").
//
// The erase/maintenance ring keeps a tag reserve of all but two tags (SQ3_ARB sq_tag_resv
// NUM_TAGS - 2) and stays idle; the host-read ring keeps none (SQ0_ARB sq_tag_resv 0). A stripe
// of three member pages and its parity page is programmed; then two rebuild reads of the parity
// page from the list of the three members are submitted, one on the host-read ring and one on
// the background ring. Under the reserve rule the two rebuild reads take the two tags the idle
// ring's reserve leaves, and the free tags do not outnumber that reserve. The requirements allow
// no hang: both rebuilds must complete REBUILT (their sectors in host memory checked by the
// scoreboard against the reference model, and the model's rebuilt sectors against the XOR of the
// programmed members) within the test's cycle limit; then XOR_REB_CNT counts two rebuilt and
// none failed, XOR_INFO shows the engine idle and every context is free.
class bnf_test_xor_rebuild_reserve extends bnf_test_xor_base;

  localparam int MAX_CYCLES = 100_000;

  function new(bnf_env env);
    super.new("xor_rebuild_reserve", env);
  endfunction

  virtual task body();
    int dies[$];
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc rb[$];
    longint unsigned la;
    logic [31:0] v;
    int resv3;
    env.set_array_times(600, 1500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    xor_init();
    if (failed()) return;
    stripe_dies(0, 4, dies);
    submit_stripe(dies[0:2], dies[3], env.make_row(140, 0), 0, mem, par);
    settle(1_000_000, "stripe");
    if (failed()) return;
    if (!rebuild_on) return;
    // Ring weights as at reset (8 for the host-read ring, 2 for the others).
    resv3 = NUM_TAGS - 2;
    env.fw.wr(env.fw.sq_reg(RING_HOST_RD, SQ_ARB), {8'h00, 8'd0, 8'h00, 8'd8});
    env.fw.wr(env.fw.sq_reg(RING_MAINT, SQ_ARB), {8'h00, resv3[7:0], 8'h00, 8'd2});
    la = write_list(mem);
    for (int k = 0; k < 2; k++) begin
      bnf_desc d;
      bnf_tlm_pred p;
      d = new_rebuild(par.die, int'(par.row), 0, env.fw.cw_per_page, la, mem.size());
      if (k == 1) d.ring = RING_BG;
      env.submit(d);
      rb.push_back(d);
      p = find_pred(d);
      if (p != null) check_rebuild_model(p, par, mem);
    end
    settle(MAX_CYCLES, $sformatf(
           "two rebuild reads with ring 3 reserving %0d of %0d tags", resv3, NUM_TAGS));
    if (failed()) return;
    if (env.sb.n_rebuilt_checked != 2)
      fail($sformatf(
           "%0d rebuild reads completed REBUILT as predicted, expected 2", env.sb.n_rebuilt_checked
           ));
    env.fw.rd(R_XOR_REB_CNT, v);
    if (v != 32'd2) fail($sformatf("XOR_REB_CNT %08h, expected 2 rebuilt and none failed", v));
    env.fw.rd(R_XOR_INFO, v);
    if (v[8] !== 1'b0) fail($sformatf("XOR_INFO %08h: the rebuild engine busy at the end", v));
    check_ctx_free("at the end");
  endtask

endclass
