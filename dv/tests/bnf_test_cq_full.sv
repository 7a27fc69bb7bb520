// cq_full: the completion ring fills when the host stops consuming; nothing is lost.
//
// The completion ring has 4 entries. In each round the firmware stops reading completions, more
// commands than ring entries run (maintenance commands on every die and reads of a programmed
// page), and the block must stop with the ring full (Queue manager, "Completion writer": full while
// tail + 1 = head): CQ_TAIL at head - 1, exactly 3 new entries in host memory carrying the
// expected phase, no entry counted lost. Then the firmware consumes again and every command
// completes exactly once. Several rounds make the tail wrap, and the phase bit (CQ_TAIL[16]
// and in the entries) must invert at each wrap.
class bnf_test_cq_full extends bnf_test_base;

  localparam int CQ_SIZE = 4;
  localparam int ROUNDS = 4;

  function new(bnf_env env);
    super.new("cq_full", env);
  endfunction

  // Entries in host memory from the firmware's head on that carry the phase of new entries.
  function int new_entries();
    int n;
    int h;
    bit ph;
    n  = 0;
    h  = env.fw.cq_head;
    ph = env.fw.cq_phase;
    for (int i = 0; i < CQ_SIZE; i++) begin
      logic [31:0] w0;
      w0 = env.mem.rd32(env.fw.cq_base + 16 * h);
      if (w0[24] !== ph) break;
      n++;
      h = (h + 1) % CQ_SIZE;
      if (h == 0) ph = ~ph;
    end
    return n;
  endfunction

  virtual task body();
    int row;
    int n_cmds;
    int n_before;
    logic [31:0] v;
    bnf_desc d;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 75);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 40;
    env.fw.cq_size = CQ_SIZE;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    row = env.make_row(77, 5);
    d   = env.new_program(RING_HOST_WR, 0, row);
    run_one(d);
    if (failed()) return;
    n_cmds = 3 * CQ_SIZE - 1;
    for (int r = 0; r < ROUNDS && !failed(); r++) begin
      int exp_tail;
      n_before = env.sb.n_cpl;
      env.fw.paused = 1'b1;
      env.wait_cycles(2 * env.fw.poll_interval);
      for (int i = 0; i < n_cmds; i++) begin
        if (i % 3 == 2) begin
          d = env.new_read(RING_HOST_RD, 0, row, i % 2, 1);
        end else begin
          d = env.new_desc((i & 1) ? DOP_READ_STATUS : DOP_READ_ID, RING_MAINT, i % NUM_DIES);
        end
        env.submit(d);
      end
      env.wait_cycles(60_000);
      exp_tail = (env.fw.cq_head + CQ_SIZE - 1) % CQ_SIZE;
      env.fw.rd(R_CQ_TAIL, v);
      if (int'(v[15:0]) != exp_tail)
        fail($sformatf(
             "round %0d: ring not stopped full: CQ_TAIL %0d, head %0d (expected %0d)",
             r,
             v[15:0],
             env.fw.cq_head,
             exp_tail
             ));
      if (v[31:17] != 0) fail($sformatf("round %0d: CQ_TAIL %08h counts lost entries", r, v));
      if (v[16] !== ((exp_tail < env.fw.cq_head) ? ~env.fw.cq_phase : env.fw.cq_phase))
        fail($sformatf(
             "round %0d: CQ_TAIL %08h: phase wrong for tail %0d (head %0d phase %0b)",
             r,
             v,
             exp_tail,
             env.fw.cq_head,
             env.fw.cq_phase
             ));
      if (new_entries() != CQ_SIZE - 1)
        fail($sformatf(
             "round %0d: %0d new entries in the full completion ring, expected %0d",
             r,
             new_entries(),
             CQ_SIZE - 1
             ));
      if (env.sb.n_cpl != n_before) fail("completions seen while the firmware was stopped");
      env.fw.paused = 1'b0;
      wait_all(1_000_000);
      if (failed()) return;
      if (env.sb.n_cpl != n_before + n_cmds)
        fail($sformatf(
             "round %0d: %0d completions for %0d commands", r, env.sb.n_cpl - n_before, n_cmds));
      env.fw.rd(R_CQ_TAIL, v);
      if (int'(v[15:0]) != env.fw.cq_head || v[16] !== env.fw.cq_phase || v[31:17] != 0)
        fail($sformatf(
             "round %0d: CQ_TAIL %08h, expected tail %0d phase %0b",
             r,
             v,
             env.fw.cq_head,
             env.fw.cq_phase
             ));
    end
  endtask

endclass
