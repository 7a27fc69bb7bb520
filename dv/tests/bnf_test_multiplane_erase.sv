// multiplane_erase: erases of both planes' blocks of a die leave as one multi-plane erase.
//
// Die scheduler, "Multi-plane pairing" (P2: two erases of one die's queue on opposite planes,
// any page) and Channel sequencer, "Multi-plane commands" (60h-row-D1h, then 60h-row-D0h, the
// status of each plane by 78h). Pages are placed in blocks 2b and 2b + 1 of every die through the
// backdoor; per die a blocker erase keeps the die busy while the erase pairs queue. Expected:
// multi-plane erases on every die, each block erased (scoreboard: the pages read as erased
// after the completion). Then a plane failure (the die model's per-plane erase-fail knob, and
// the reference model's): only that block's erase completes with ERASE_FAIL, the block keeps
// its page (a read returns it), the other plane's block is erased.
class bnf_test_multiplane_erase extends bnf_test_mp_base;

  function new(bnf_env env);
    super.new("multiplane_erase", env);
  endfunction

  virtual task body();
    int mp0[NUM_DIES];
    int n_mp;
    bnf_desc d;
    env.set_array_times(400, 1500, 4000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    foreach (mp0[k]) mp0[k] = env.dies[k].n_mp_erase;
    for (int k = 0; k < NUM_DIES; k++) begin
      for (int j = 0; j < 2; j++)
      for (int pl = 0; pl < 2; pl++) preload(k, prow(200 + j, pl, env.rng.range(0, 255)));
      d = env.new_erase(RING_MAINT, k, env.make_row(50, 0));
      env.submit(d);
      for (int j = 0; j < 2; j++) begin
        for (int pl = 0; pl < 2; pl++) begin
          d = env.new_erase(RING_MAINT, k, prow(200 + j, pl, 0));
          env.submit(d);
        end
      end
    end
    wait_all(3_000_000);
    if (failed()) return;
    n_mp = 0;
    for (int k = 0; k < NUM_DIES; k++) begin
      int n;
      n = env.dies[k].n_mp_erase - mp0[k];
      n_mp += n;
      if (n < 1) fail($sformatf("die %0d: no multi-plane erase of 2 block pairs", k));
    end
    bnf_report::info(1, name, $sformatf(
                     "%0d multi-plane erases of %0d block pairs", n_mp, 2 * NUM_DIES));
    if (failed()) return;
    plane_fail(NUM_DIES - 1, 0);
    if (failed()) return;
    plane_fail(0, 1);
  endtask

  task plane_fail(int k, int bad);
    bnf_desc e[2];
    bnf_desc d;
    int rows[2];
    int mp0;
    int pf0;
    mp0 = env.dies[k].n_mp_erase;
    pf0 = env.dies[k].n_plane_fail;
    for (int pl = 0; pl < 2; pl++) begin
      rows[pl] = prow(220 + bad, pl, env.rng.range(0, 255));
      preload(k, rows[pl]);
    end
    env.dies[k].erase_fail_block[rows[bad]>>8] = 1'b1;
    env.model.erase_fail_key[env.model.key(k, rows[bad]&32'hFFF00)] = 1'b1;
    d = env.new_erase(RING_MAINT, k, env.make_row(52, 0));
    env.submit(d);
    for (int pl = 0; pl < 2; pl++) begin
      e[pl] = env.new_erase(RING_MAINT, k, rows[pl]);
      env.submit(e[pl]);
    end
    wait_all(2_000_000);
    if (failed()) return;
    if (env.dies[k].n_mp_erase == mp0)
      fail($sformatf("die %0d: the plane-failure pair did not leave as a multi-plane erase", k));
    if (env.dies[k].n_plane_fail != pf0 + 1)
      fail($sformatf("die %0d: %0d plane failures, expected 1", k, env.dies[k].n_plane_fail - pf0));
    if (!env.dies[k].is_programmed(rows[bad]))
      fail($sformatf("die %0d: the failed plane's block lost page %05h", k, rows[bad]));
    if (env.dies[k].is_programmed(rows[1-bad]))
      fail($sformatf("die %0d: the good plane's page %05h was not erased", k, rows[1-bad]));
    d = env.new_read(RING_HOST_RD, k, rows[bad], 0, env.fw.cw_per_page);
    run_one(d, 1_000_000);
  endtask

endclass
