// bnf_sched_test_pair_done: the die stays busy until the second half of a multi-plane done (the
// Die scheduler page, "Multi-plane pairing", P5: the partner's half does not end the die's busy
// state). On the sequencer of bnf_sched_test_pair, with scheduling disabled, die 0 gets host
// reads t3, t4, t5 (blocks 10, 12, 14, pages 1 to 3, plane 0: no pair, cache reads off), programs
// t0 (block 2, page 5, plane 0) and t1 (block 3, page 5, plane 1), a pair, and t2 (block 4, page
// 6) with no partner. sd_done_ready is held low from the start, so the three reads' dones and the
// pair's first half fill the four-entry done FIFO and the pair's second half waits. While a done
// is presented the sequencer shows the die's context free (the Channel sequencer page: the
// context is busy while the engine holds the operation; the done waits in the done register),
// so only the die's busy bit keeps t2 back. sd_done_ready goes high 60 cycles after the pair's
// done is first presented (the done input stage may take both halves at once; the second half
// then waits inside the scheduler, where the full done FIFO keeps it until the release).
// Expected: t3, t4, t5, the pair (t0, t1), then t2, every done OK and once, no operation for a
// die offered while that die's done is presented, and t2 not offered before the release (until
// then the pair's second half cannot be taken, so the die is still busy).
class bnf_sched_test_pair_done extends bnf_sched_test_pair;
  localparam int HOLD_CYCLES = 60;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  int pres_cyc;  // cycles since the pair's done was first presented
  bit pair_seen;  // the pair's done has been presented
  bit released;  // sd_done_ready high from now on

  // One cycle: the base sequencer's inputs, then the context-busy flags with the done register
  // (a context whose done is presented shows free) and the sd_done sink (low until the pair's
  // done has been presented for HOLD_CYCLES cycles); at the falling edge the handshakes and the
  // check of the die's busy bit: no operation for a die while its done is presented. Every
  // cycle of this test, run_phase's included, is this one.
  virtual task step();
    bit pres[NUM_CH];
    step_drive();
    for (int c = 0; c < NUM_CH; c++) begin
      pres[c] = presenting[c];
      if (presenting[c]) vif.cs_ctx_busy[c*DIES_PER_CH+op_ce[c]] = 1'b0;
    end
    if (presenting[0] && op_mp[0]) pair_seen = 1'b1;
    if (pair_seen) pres_cyc++;
    if (!released && pres_cyc > HOLD_CYCLES) released = 1'b1;
    vif.sd_done_ready = released;
    // step_sample waits for the falling edge; the check reads the same sampled values
    step_sample();
    for (int c = 0; c < NUM_CH; c++) begin
      if (pres[c] && vif.sd_op_valid[c] && int'(vif.sd_op_ce[c*CE_W+:CE_W]) == op_ce[c])
        fail($sformatf(
             "operation (tag %0d) offered for die %0d of channel %0d while its done is presented",
             int'(vif.sd_op_tag[c*TAG_W+:TAG_W]),
             op_ce[c],
             c
             ));
    end
    if (!released && vif.sd_op_valid[0] && int'(vif.sd_op_tag[0+:TAG_W]) == 2)
      fail("program t2 offered before the pair's second half could be taken (P5)");
  endtask

  task run(output bit passed);
    start_run();
    repeat (5) step();
    vif.cfg_cache_en = 1'b0;
    vif.sd_done_ready = 1'b0;
    plane2_st = ST_OK;
    send(3, RING_HOST_RD, OPK_READ, 0, 10, 1, 1, 0, 1);
    send(4, RING_HOST_RD, OPK_READ, 0, 12, 2, 1, 0, 1);
    send(5, RING_HOST_RD, OPK_READ, 0, 14, 3, 1, 0, 1);
    send(0, RING_HOST_WR, OPK_PROGRAM, 0, 2, 5, 1, 0, 0);
    send(1, RING_HOST_WR, OPK_PROGRAM, 0, 3, 5, 1, 0, 0);
    send(2, RING_HOST_WR, OPK_PROGRAM, 0, 4, 6, 1, 0, 0);
    exp_ops.push_back(op_code(OPK_READ, 3, 0, 0, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_READ, 4, 0, 0, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_READ, 5, 0, 0, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 0, 1, 1, CACHE_NONE));
    exp_ops.push_back(op_code(OPK_PROGRAM, 2, 0, 0, CACHE_NONE));
    pres_cyc  = 0;
    pair_seen = 1'b0;
    released  = 1'b0;
    run_phase("second half");
    if (fail_reason == "" && n_pairs != 1) fail($sformatf("%0d pairs, expected 1", n_pairs));
    passed = (fail_reason == "");
  endtask
endclass
