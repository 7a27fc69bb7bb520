// xor_double_fail: a rebuild with a second failed member ends uncorrectable, with the failing
// member's index in the completion and the error log (Cross-die XOR parity, "Rebuild read"
// step 4, "Error log").
//
// The die model's failed-die modes first, on host reads (XOR disabled): a page of die A read
// with A failed as noise goes through the whole ladder and ends UNCORR; a page of die B read
// with B failed stuck busy times out through its retries (TIMEOUT, die offline), a read of it
// then ends DIE_OFFLINE, and a die reset brings it back. Then one stripe of P pages (P - 1
// members and the parity, P = 4) is programmed with XOR enabled, its member on die F marked
// failed as noise, and the page of F rebuilt three times: with a second member failed as
// noise (its member read runs the whole ladder: UNCORR, that member's index), with a second
// member failed stuck busy (its member read times out: UNCORR, that member's index, and its
// die offline until a reset), and with both failed, the stuck one earlier in the list than the
// other (UNCORR with the lower index). A last rebuild with every member sound completes
// REBUILT. Every completion, member index and word 1 comes from the reference model; every
// error-log record is read out and compared field by field (the member index in bits
// [95:88]), DIE_ERR after the noise phases. The ladder is kept short for run time (one retry
// step, four min-sum iterations, read time-out limit 2, one retry), as the model is told.
class bnf_test_xor_double_fail extends bnf_test_xor_base;

  function new(bnf_env env);
    super.new("xor_double_fail", env);
  endfunction

  virtual task body();
    int da;
    int db;
    int dies[$];
    int f;
    int g;
    int h;
    bnf_desc mem[$];
    bnf_desc par;
    bnf_desc target;
    bnf_desc ps[$];
    bnf_desc q[$];
    bnf_desc d;
    bnf_tlm_pred p;
    longint unsigned la;
    int ig;
    int ih;
    env.set_array_times(600, 2500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    env.fw.retry_steps = 1;
    env.fw.ms_max_iter = 4;
    env.fw.to_read = 2;
    env.fw.retry_max = 1;
    init_env();
    if (failed()) return;
    calibrate();
    // Host reads of failed dies (XOR disabled)
    da = die_striped(1);
    db = die_striped(2);
    run_one(env.new_program(RING_HOST_WR, da, env.make_row(70, 0)));
    run_one(env.new_program(RING_HOST_WR, db, env.make_row(70, 0)));
    if (failed()) return;
    env.err.set_die_fail(da, DF_UNCORR);
    env.err.set_die_fail(db, DF_STUCK);
    d = env.new_read(RING_HOST_RD, da, env.make_row(70, 0), 0, 2);
    run_one(d);
    if (failed()) return;
    if (env.cpl_of[int'(d.cid)].status() != ST_UNCORR) fail("read of the noise die not UNCORR");
    d = env.new_read(RING_HOST_RD, db, env.make_row(70, 0), 0, 1);
    run_one(d);
    if (failed()) return;
    if (env.cpl_of[int'(d.cid)].status() != ST_TIMEOUT) fail("read of the stuck die not TIMEOUT");
    run_one(env.new_read(RING_HOST_RD, db, env.make_row(70, 0), 0, 1));
    env.err.set_die_fail(da, DF_NONE);
    env.err.set_die_fail(db, DF_NONE);
    run_one(env.new_desc(DOP_RESET, RING_MAINT, db));
    run_one(env.new_read(RING_HOST_RD, db, env.make_row(70, 0), 0, 2));
    if (failed()) return;
    check_log("host reads of failed dies");
    check_die_err("host reads of failed dies");
    if (failed()) return;
    // One stripe, XOR enabled
    env.fw.xor_enable(1'b1);
    check_xor_info();
    stripe_dies(0, 4, dies);
    f = dies[0];
    g = dies[1];
    h = dies[2];
    submit_stripe('{dies[0], dies[1], dies[2]}, dies[3], env.make_row(71, 0), 0, mem, par);
    settle(2_000_000, "stripe programmed");
    if (failed()) return;
    if (!rebuild_on) return;
    target = mem[0];
    others(mem, par, target, ps);
    env.err.set_die_fail(f, DF_UNCORR);
    // 1. a second member (g) failed as noise
    env.err.set_die_fail(g, DF_UNCORR);
    la = write_list(ps);
    d  = new_rebuild(f, int'(target.row), 0, 2, la, ps.size());
    env.submit(d);
    expect_member(d, 0);
    settle(3_000_000, "rebuild with a noise member");
    if (failed()) return;
    check_log("rebuild with a noise member");
    check_die_err("rebuild with a noise member");
    env.err.set_die_fail(g, DF_NONE);
    // 2. a second member (h) stuck busy, the list reversed (h at index 1)
    env.err.set_die_fail(h, DF_STUCK);
    q = ps;
    q.reverse();
    la = write_list(q);
    d  = new_rebuild(f, int'(target.row), 0, 1, la, q.size());
    env.submit(d);
    expect_member(d, 1);
    settle(3_000_000, "rebuild with a stuck member");
    if (failed()) return;
    check_log("rebuild with a stuck member");
    run_one(env.new_desc(DOP_RESET, RING_MAINT, h));
    // 3. both failed, the list ordered h (stuck), parity, g (noise): the lower index is h's
    env.err.set_die_fail(g, DF_UNCORR);
    q.delete();
    ig = -1;
    ih = -1;
    foreach (ps[i]) if (ps[i].die == h) q.push_back(ps[i]);
    foreach (ps[i]) if (ps[i].die != h && ps[i].die != g) q.push_back(ps[i]);
    foreach (ps[i]) if (ps[i].die == g) q.push_back(ps[i]);
    foreach (q[i]) begin
      if (q[i].die == g) ig = i;
      if (q[i].die == h) ih = i;
    end
    la = write_list(q);
    d  = new_rebuild(f, int'(target.row), 1, 1, la, q.size());
    env.submit(d);
    expect_member(d, (ih < ig) ? ih : ig);
    settle(3_000_000, "rebuild with two failed members");
    if (failed()) return;
    check_log("rebuild with two failed members");
    env.err.set_die_fail(g, DF_NONE);
    env.err.set_die_fail(h, DF_NONE);
    run_one(env.new_desc(DOP_RESET, RING_MAINT, h));
    // 4. every member sound again
    la = write_list(ps);
    d  = new_rebuild(f, int'(target.row), 0, 2, la, ps.size());
    env.submit(d);
    p = find_pred(d);
    if (p != null) check_rebuild_model(p, target, mem);
    settle(2_000_000, "rebuild with sound members");
    if (failed()) return;
    check_log("rebuild with sound members");
    env.err.set_die_fail(f, DF_NONE);
    check_ctx_free("at the end");
  endtask

  // The model's prediction of rebuild d must be UNCORR with member index idx (a check of the
  // test's own set-up; the scoreboard checks the completion against the prediction).
  function void expect_member(bnf_desc d, int idx);
    bnf_tlm_pred p;
    p = find_pred(d);
    if (p == null) return;
    if (p.status != ST_UNCORR || p.member != 8'(idx))
      fail($sformatf(
           "model: rebuild %s predicted %s, expected UNCORR with member %0d",
           d.sprint(),
           p.sprint(),
           idx
           ));
  endfunction

endclass
