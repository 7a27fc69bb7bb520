// bnf_sched_test_cache: directed test of cache-read chains of one block and of the
// read-after-read release (the Die scheduler page, rules 2 and 3, "Cache-read chaining" C2 to
// C4 and C8), with cfg_mp_en and cfg_cache_en on. It uses the sequencer, the command sender and
// the phase runner of bnf_sched_test_pair (one operation per channel, a done 20 cycles after
// it is taken) and checks, besides the operations in order and every done status, the successor
// row of every operation (nrow_vld, and nrow when valid). Phases on die 1, each read cw_cnt 2,
// queued with scheduling disabled (expected from the page's rules):
//   one block: t0 .. t3 host reads of block 20, pages 1 to 4. Each waits only for the issue of
//     the one before (read after read), so it is its successor: t0 FIRST (nrow t1), t1 NEXT
//     (nrow t2), t2 NEXT (nrow t3), t3 LAST.
//   not the head's: background read b0 (block 32, no-cache flag), host reads h0 (block 30) and
//     h1 (block 32, waits for b0). h1 is behind h0 but waits for a read of the other queue, so
//     it is no successor of h0, and b0 cannot chain: h0, b0, h1 all CACHE_NONE.
//   other queue: background read b0 (block 42), host reads h0 (block 40) and h1 (block 42,
//     waits for b0). h0's successor is b0 (the other queue's head), b0's is h1 (the host head,
//     which waits only for b0): h0 FIRST (nrow b0), b0 NEXT (nrow h1), h1 LAST.
//   program behind: host reads t0, t1, program t2, host read t3, all of block 50: t0 FIRST
//     (nrow t1), t1 LAST (t3 waits for the program), t2, t3.
//   window: host reads h0 (block 70, plane 0), h1 (block 71, plane 1), h2 (block 72, plane 0),
//     h3 (block 73, plane 1), pages 1 to 4 (no pairs). h0's successor is h2, two places behind
//     it on its plane (C2), taken from behind the head h1 (C4): h0 FIRST (nrow h2), h2 LAST,
//     then h1 FIRST (nrow h3), h3 LAST.
//   window of the other queue: host read h0 (block 80, plane 0), background reads b0 (block
//     81, plane 1), b1 (block 82, plane 0): h0 FIRST (nrow b1), b1 from behind b0 LAST, b0
//     CACHE_NONE.
//   aged: host reads h0 (block 90, plane 0), h1 (block 91, plane 1), h2 (block 92, plane 0),
//     h3 (block 94, plane 0), pages 5 to 8, queued with an age limit of one unit and left for
//     300 cycles, so every entry is aged: h0's successors on its plane would pass the aged h1,
//     so none is named (C2): h0 and h1 CACHE_NONE, then h2 FIRST (nrow h3), h3 LAST.
//   re-reads in front: host reads h0 (block 100, plane 0), h1 (block 101, plane 1), h2 (block
//     103, plane 1), h3 (block 102, plane 0), pages 1 to 4, operations of 300 cycles. h0's
//     successor is h3 at position 3. While h0 is on the die, two re-reads of h0 (its die, the
//     host-read class) go to the front of the queue (R8): the queue is the two re-reads, h1,
//     h2, h3, and its window (C2) the first re-read, h1, h2, h3 (the one behind the head is
//     left out). h3 is the chain read (C4), from behind the head, and closes the chain: h0
//     FIRST (nrow h3), h3 LAST, the re-reads CACHE_NONE, then h1 FIRST (nrow h2), h2 LAST.
//   chain behind the re-reads: host reads h0 (block 120, plane 0), h1 (block 121, plane 1), h2
//     (block 122, plane 0), h3 (block 124, plane 0), pages 1 to 4, operations of 300 cycles.
//     h0's successor is h2. While h0 is on the die, two re-reads of h0 go to the front of the
//     queue: the queue is the two re-reads, h1, h2, h3, its window the first re-read, h1, h2,
//     h3, so h2, the chain read, has h3 for successor and the chain goes on (C2, C4): h0 FIRST
//     (nrow h2), h2 NEXT (nrow h3), h3 LAST, the re-reads CACHE_NONE, then h1 CACHE_NONE.
//   re-read in front of the other queue: host read h0 (block 110, page 1, plane 0), background
//     reads b1 (block 111, page 2), b2 (block 113, page 3), b3 (block 115, page 4), all on plane
//     1, and b4 (block 112, page 5, plane 0), operations of 300 cycles. h0's successor is b4,
//     at position 3 of the background-read queue. While h0 is on the die, one re-read of b1
//     (the background-read class) goes to the front of that queue, in front of its first-read
//     head, which moves b4 out of its window (the re-read, b1, b2, b3), and neither window
//     holds a chain read: b4, the named successor, is the chain read by its entry state (C4),
//     from behind the head, and closes the chain: h0 FIRST (nrow b4), b4 LAST, the re-read
//     CACHE_NONE, then b1 FIRST (nrow b2), b2 NEXT (nrow b3), b3 LAST.
//   pair: host reads h0 (block 60, page 5, plane 0), h1 (block 61, page 5, plane 1), h2 (block
//     60, page 6), background read b3 (block 61, page 6), operations of 300 cycles. h0 and h1
//     pair; their issue releases h2 (behind h0) and b3 (behind the partner h1). b3, the head of
//     its queue, is aborted 10 cycles after the pair is taken: it must leave with ABORTED before
//     the pair's done; h2 goes alone.
class bnf_sched_test_cache extends bnf_sched_test_pair;
  int exp_nrow  [$];  // per operation: (1 << 20) | nrow when nrow_vld, else 0
  int got_nrow  [$];
  int done_order[$];  // tags in the order of their sd_done

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  static function int row_of(int blk, int page);
    return (blk << 8) | page;
  endfunction

  // Expected operation with its successor row (-1: nrow_vld = 0)
  function void expect_op(int kind, int tag, bit mp, int tag2, int cache, int nrow);
    exp_ops.push_back(op_code(kind, tag, mp, tag2, cache));
    exp_nrow.push_back((nrow >= 0) ? ((1 << 20) | nrow) : 0);
  endfunction

  // The successor row of every operation the unit hands over (the handshake that
  // bnf_sched_test_pair's sequencer samples at the same falling edge).
  task sample_nrow();
    forever begin
      @(negedge vif.clk);
      if (vif.sd_done_valid && vif.sd_done_ready) done_order.push_back(int'(vif.sd_done_tag));
      for (int c = 0; c < NUM_CH; c++) begin
        if (vif.sd_op_valid[c] && vif.sd_op_ready[c]) begin
          got_nrow.push_back(
              vif.sd_op_nrow_vld[c] ? ((1 << 20) | int'(vif.sd_op_nrow[c*20+:20])) : 0);
        end
      end
    end
  endtask

  task phase(string ph);
    int n_exp;
    n_exp = exp_nrow.size();
    run_phase(ph);
    if (got_nrow.size() != n_exp)
      fail($sformatf("%s: %0d successor rows, expected %0d", ph, got_nrow.size(), n_exp));
    for (int i = 0; i < n_exp && i < got_nrow.size(); i++) begin
      if (got_nrow[i] != exp_nrow[i]) begin
        fail($sformatf(
             "%s: operation %0d: nrow_vld %0d nrow %h, expected nrow_vld %0d nrow %h",
             ph,
             i,
             got_nrow[i] >> 20,
             got_nrow[i] & 20'hFFFFF,
             exp_nrow[i] >> 20,
             exp_nrow[i] & 20'hFFFFF
             ));
        break;
      end
    end
    exp_nrow.delete();
    got_nrow.delete();
  endtask

  // Abort tag t (one cycle of qm_abort) 10 cycles after the phase's first operation is taken.
  task abort_after_first_op(int t);
    while (got_ops.size() == 0) @(posedge vif.clk);
    repeat (10) @(posedge vif.clk);
    #1;
    vif.qm_abort_valid = 1'b1;
    vif.qm_abort_tag   = TAG_W'(t);
    @(posedge vif.clk);
    #1;
    vif.qm_abort_valid = 1'b0;
  endtask

  // n re-reads of tag t (die, row), each on context i, offered 10 cycles after the phase's
  // first operation is taken.
  task rr_after_first_op(int t, int die, int row, int n);
    while (got_ops.size() == 0) @(posedge vif.clk);
    repeat (10) @(posedge vif.clk);
    for (int i = 0; i < n; i++) begin
      #1;
      vif.rc_rd_valid = 1'b1;
      vif.rc_rd_tag   = TAG_W'(t);
      vif.rc_rd_ctx   = CTX_W'(i);
      vif.rc_rd_die   = $bits(vif.rc_rd_die)'(die);
      vif.rc_rd_row   = 20'(row);
      vif.rc_rd_cw    = 3'd0;
      vif.rc_rd_code  = 2'd0;
      vif.rc_rd_oset  = 4'd1;
      vif.rc_rd_soft  = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (vif.rc_rd_ready) break;
      end
      @(posedge vif.clk);
    end
    #1;
    vif.rc_rd_valid = 1'b0;
  endtask

  // Tag t's sd_done came first in this phase.
  function void check_first_done(int t, string ph);
    if (done_order.size() == 0 || done_order[0] != t)
      fail($sformatf(
           "%s: tag %0d done not first (%0d dones, first tag %0d)",
           ph,
           t,
           done_order.size(),
           (done_order.size() > 0) ? done_order[0] : -1
           ));
  endfunction

  task run(output bit passed);
    int d;
    start_run();
    fork
      sample_nrow();
    join_none
    repeat (5) step();
    d = 1;
    plane2_st = ST_OK;
    // one block
    for (int t = 0; t < 4; t++) send(t, RING_HOST_RD, OPK_READ, d, 20, 1 + t, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(20, 2));
    expect_op(OPK_READ, 1, 0, 0, CACHE_NEXT, row_of(20, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_NEXT, row_of(20, 4));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    phase("one block");
    // not the head's successor
    send(0, RING_BG, OPK_READ, d, 32, 0, 2, 0, 1);
    send(1, RING_HOST_RD, OPK_READ, d, 30, 1, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 32, 1, 2, 0, 0);
    expect_op(OPK_READ, 1, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 2, 0, 0, CACHE_NONE, -1);
    phase("not the head's");
    // the other queue's head, and the host head waiting for it
    send(0, RING_BG, OPK_READ, d, 42, 0, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 40, 1, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 42, 1, 2, 0, 0);
    expect_op(OPK_READ, 1, 0, 0, CACHE_FIRST, row_of(42, 0));
    expect_op(OPK_READ, 0, 0, 0, CACHE_NEXT, row_of(42, 1));
    expect_op(OPK_READ, 2, 0, 0, CACHE_LAST, -1);
    phase("other queue");
    // a program behind two reads of its block
    send(0, RING_HOST_RD, OPK_READ, d, 50, 1, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 50, 2, 2, 0, 0);
    send(2, RING_HOST_WR, OPK_PROGRAM, d, 50, 3, 1, 0, 0);
    send(3, RING_HOST_RD, OPK_READ, d, 50, 4, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(50, 2));
    expect_op(OPK_READ, 1, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_PROGRAM, 2, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 3, 0, 0, CACHE_NONE, -1);
    phase("program behind");
    // a successor further back in the window, taken from behind the head
    for (int t = 0; t < 4; t++) send(t, RING_HOST_RD, OPK_READ, d, 70 + t, 1 + t, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(72, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_FIRST, row_of(73, 4));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    phase("window");
    // the successor behind the other queue's head
    send(0, RING_HOST_RD, OPK_READ, d, 80, 1, 2, 0, 0);
    send(1, RING_BG, OPK_READ, d, 81, 2, 2, 0, 0);
    send(2, RING_BG, OPK_READ, d, 82, 3, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(82, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_NONE, -1);
    phase("window of the other queue");
    // no successor from behind an aged entry
    vif.cfg_age_limit = 16'd1;
    for (int t = 0; t < 4; t++)
      send(t, RING_HOST_RD, OPK_READ, d, (t == 3) ? 94 : 90 + t, 5 + t, 2, 0, 0);
    repeat (300) step();
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 2, 0, 0, CACHE_FIRST, row_of(94, 8));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    phase("aged");
    vif.cfg_age_limit = 16'hFFFF;
    // re-reads queued in front of the named successor move it out of the window
    send(0, RING_HOST_RD, OPK_READ, d, 100, 1, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 101, 2, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 103, 3, 2, 0, 0);
    send(3, RING_HOST_RD, OPK_READ, d, 102, 4, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(102, 4));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_FIRST, row_of(103, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_LAST, -1);
    op_time = 300;
    fork
      rr_after_first_op(0, d, row_of(100, 1), 2);
    join_none
    phase("re-reads in front");
    op_time = 20;
    // the chain goes on with the first reads behind the re-reads
    send(0, RING_HOST_RD, OPK_READ, d, 120, 1, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 121, 2, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 122, 3, 2, 0, 0);
    send(3, RING_HOST_RD, OPK_READ, d, 124, 4, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(122, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_NEXT, row_of(124, 4));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 0, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_NONE, -1);
    op_time = 300;
    fork
      rr_after_first_op(0, d, row_of(120, 1), 2);
    join_none
    phase("chain behind the re-reads");
    op_time = 20;
    // a re-read in front of the other queue's first-read head moves the named successor out
    // of the window
    send(0, RING_HOST_RD, OPK_READ, d, 110, 1, 2, 0, 0);
    send(1, RING_BG, OPK_READ, d, 111, 2, 2, 0, 0);
    send(2, RING_BG, OPK_READ, d, 113, 3, 2, 0, 0);
    send(3, RING_BG, OPK_READ, d, 115, 4, 2, 0, 0);
    send(4, RING_BG, OPK_READ, d, 112, 5, 2, 0, 0);
    expect_op(OPK_READ, 0, 0, 0, CACHE_FIRST, row_of(112, 5));
    expect_op(OPK_READ, 4, 0, 0, CACHE_LAST, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_NONE, -1);
    expect_op(OPK_READ, 1, 0, 0, CACHE_FIRST, row_of(113, 3));
    expect_op(OPK_READ, 2, 0, 0, CACHE_NEXT, row_of(115, 4));
    expect_op(OPK_READ, 3, 0, 0, CACHE_LAST, -1);
    op_time = 300;
    fork
      rr_after_first_op(1, d, row_of(111, 2), 1);
    join_none
    phase("re-read in front of the other queue");
    op_time = 20;
    // a pair's issue releases the reads behind both of its entries
    send(0, RING_HOST_RD, OPK_READ, d, 60, 5, 2, 0, 0);
    send(1, RING_HOST_RD, OPK_READ, d, 61, 5, 2, 0, 0);
    send(2, RING_HOST_RD, OPK_READ, d, 60, 6, 2, 0, 0);
    send(3, RING_BG, OPK_READ, d, 61, 6, 2, 0, 0);
    expect_op(OPK_READ, 0, 1, 1, CACHE_NONE, -1);
    expect_op(OPK_READ, 2, 0, 0, CACHE_NONE, -1);
    exp_st[3] = ST_ABORTED;
    op_time   = 300;
    done_order.delete();
    fork
      abort_after_first_op(3);
    join_none
    phase("pair");
    op_time = 20;
    check_first_done(3, "pair");
    $display("MEASURE %s_%s pairs %0d chained_reads %0d", name, CFG_NAME, n_pairs, n_chained);
    passed = (fail_reason == "");
  endtask
endclass
