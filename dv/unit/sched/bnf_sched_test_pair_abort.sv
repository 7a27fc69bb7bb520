// bnf_sched_test_pair_abort: an aborted command is never a pair's partner (the Die scheduler
// page, rule 8: a command aborted at any time before its operation is issued never reaches its
// die; "Multi-plane pairing", P3). On the sequencer of bnf_sched_test_pair, with scheduling
// disabled: host reads t0 (block 70, page 5, plane 0) and t1 (block 71, page 5, plane 1) of
// die 1, a pair by their addresses; t1 is aborted while both are queued. Expected: t0 goes
// alone (no successor either: an aborted read is none, C2), and t1 leaves with ABORTED.
class bnf_sched_test_pair_abort extends bnf_sched_test_pair;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  task run(output bit passed);
    start_run();
    repeat (5) step();
    plane2_st = ST_OK;
    send(0, RING_HOST_RD, OPK_READ, 1, 70, 5, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, 1, 71, 5, 2, 0, 0);
    step_drive();
    vif.qm_abort_valid = 1'b1;
    vif.qm_abort_tag   = TAG_W'(1);
    step_sample();
    step_drive();
    vif.qm_abort_valid = 1'b0;
    step_sample();
    exp_ops.push_back(op_code(OPK_READ, 0, 0, 0, CACHE_NONE));
    exp_st[1] = ST_ABORTED;
    run_phase("aborted partner");
    passed = (fail_reason == "");
  endtask
endclass
