// bnf_fs_buf: buffer agent port model of one channel for the flash smoke test
// ("Interfaces", "Buffer agent port"): slot memory, free list with all-or-none
// allocation on the two lanes (first reads, recovery lane), one accepted per cycle and one grant
// sequence at a time, grants one per cycle after acceptance on the accepted lane, in-order read
// requests and data with
// random gaps, word writes, frees. Ready signals are random (ready_pct). It checks that writes
// and reads touch allocated slots only and that a slot is not freed twice.
class bnf_fs_buf #(
    int SLOT_W = 7,
    int WORD_W = 8,
    int W      = 128
);

  typedef virtual bnf_fs_buf_if #(
      .SLOT_W(SLOT_W),
      .WORD_W(WORD_W),
      .W     (W)
  ) vif_t;

  vif_t vif;

  int nslots;
  int ready_pct = 70;
  bit [W-1:0] mem[int];
  bit allocated[int];
  int free_q[$];
  int freed_log[$];
  int alloc_log[$];
  int agnt_q[$];
  bit agnt_rc_q[$];
  int rq_slot[$];
  int rq_word[$];
  int rq_len[$];
  int rd_left;
  int rd_slot;
  int rd_word;
  bit rd_vld;
  string errors[$];

  function new(vif_t vif, int nslots);
    this.vif    = vif;
    this.nslots = nslots;
    for (int s = 0; s < nslots; s++) free_q.push_back(s);
    rd_left = 0;
    rd_vld  = 0;
  endfunction

  function int key(int slot, int word);
    return (slot << 12) | word;
  endfunction

  // The test stages program data: take a slot from the free list as the DMA would.
  function int take_slot();
    int s;
    s = free_q.pop_front();
    allocated[s] = 1;
    return s;
  endfunction

  // The test consumes a read codeword as the DMA would: the slot returns to the free list.
  function void release_slot(int s);
    if (!allocated.exists(s)) err($sformatf("release of free slot %0d", s));
    allocated.delete(s);
    free_q.push_back(s);
  endfunction

  function void put_byte(int slot, int b, bit [7:0] v);
    bit [W-1:0] w;
    int k;
    k = key(slot, b / (W / 8));
    w = mem.exists(k) ? mem[k] : '0;
    w[(b%(W/8))*8+:8] = v;
    mem[k] = w;
  endfunction

  function bit [7:0] get_byte(int slot, int b);
    int k;
    k = key(slot, b / (W / 8));
    return mem.exists(k) ? mem[k][(b%(W/8))*8+:8] : 8'h00;
  endfunction

  function void err(string msg);
    errors.push_back($sformatf("buffer: %s", msg));
  endfunction

  function bit rnd();
    return ($urandom_range(99) < ready_pct);
  endfunction

  function void step();
    int n;
    bit accepted;
    // handshakes of the cycle that just ended
    if ((vif.alloc_valid && vif.alloc_ready) || (vif.rc_alloc_valid && vif.rc_alloc_ready)) begin
      bit rcv;
      rcv = vif.rc_alloc_valid && vif.rc_alloc_ready;
      if (rcv && vif.alloc_valid && vif.alloc_ready) err("allocations accepted on both lanes");
      n = rcv ? vif.rc_alloc_n : vif.alloc_n;
      if (!rcv && vif.alloc_pool !== 1'b0) err("allocation from the write pool");
      if (n < 1 || n > (rcv ? 3 : 8) || free_q.size() < n)
        err($sformatf("bad allocation of %0d (recovery lane %0d)", n, rcv));
      for (int i = 0; i < n && free_q.size() != 0; i++) begin
        agnt_q.push_back(free_q[0]);
        agnt_rc_q.push_back(rcv);
        allocated[free_q[0]] = 1;
        alloc_log.push_back(free_q.pop_front());
      end
    end
    if (vif.rreq_valid && vif.rreq_ready) begin
      if (!allocated.exists(vif.rreq_slot)) err($sformatf("read of free slot %0d", vif.rreq_slot));
      rq_slot.push_back(vif.rreq_slot);
      rq_word.push_back(vif.rreq_word);
      rq_len.push_back(int'(vif.rreq_len) + 1);
    end
    accepted = rd_vld && vif.rdat_ready;
    if (accepted) begin
      rd_left--;
      rd_word++;
      rd_vld = 0;
    end
    if (vif.wr_valid && vif.wr_ready) begin
      if (!allocated.exists(vif.wr_slot)) err($sformatf("write of free slot %0d", vif.wr_slot));
      mem[key(vif.wr_slot, vif.wr_word)] = vif.wr_data;
    end
    if (vif.free_valid && vif.free_ready) begin
      if (!allocated.exists(vif.free_slot)) err($sformatf("free of free slot %0d", vif.free_slot));
      else begin
        allocated.delete(vif.free_slot);
        free_q.push_back(vif.free_slot);
        freed_log.push_back(vif.free_slot);
      end
    end
    // next cycle's outputs
    if (agnt_q.size() != 0) begin
      bit rcv;
      rcv = agnt_rc_q.pop_front();
      vif.agnt_valid    <= !rcv;
      vif.rc_agnt_valid <= rcv;
      vif.agnt_slot     <= SLOT_W'(agnt_q.pop_front());
    end else begin
      vif.agnt_valid    <= 1'b0;
      vif.rc_agnt_valid <= 1'b0;
    end
    // One acceptance per cycle and none during a grant sequence; the recovery lane first.
    begin
      bit idle;
      bit rc_ok;
      idle = (agnt_q.size() == 0) && !(vif.alloc_valid && vif.alloc_ready) &&
          !(vif.rc_alloc_valid && vif.rc_alloc_ready);
      rc_ok = rnd() && idle && vif.rc_alloc_valid && (free_q.size() >= int'(vif.rc_alloc_n));
      vif.rc_alloc_ready <= rc_ok;
      vif.alloc_ready <= rnd() && idle && !rc_ok && (free_q.size() >= int'(vif.alloc_n));
    end
    vif.rreq_ready <= rnd();
    vif.wr_ready   <= rnd();
    vif.free_ready <= rnd();
    if (rd_left == 0 && rq_slot.size() != 0) begin
      rd_slot = rq_slot.pop_front();
      rd_word = rq_word.pop_front();
      rd_left = rq_len.pop_front();
    end
    if (!rd_vld && rd_left != 0 && rnd()) begin
      rd_vld = 1;
      vif.rdat_data <= mem.exists(key(rd_slot, rd_word)) ? mem[key(rd_slot, rd_word)] : '0;
      vif.rdat_last <= (rd_left == 1);
    end
    vif.rdat_valid <= rd_vld;
  endfunction

  task run();
    vif.alloc_ready <= 1'b0;
    vif.agnt_valid  <= 1'b0;
    vif.rc_alloc_ready <= 1'b0;
    vif.rc_agnt_valid  <= 1'b0;
    vif.agnt_slot   <= '0;
    vif.rreq_ready  <= 1'b0;
    vif.rdat_valid  <= 1'b0;
    vif.rdat_data   <= '0;
    vif.rdat_last   <= 1'b0;
    vif.wr_ready    <= 1'b0;
    vif.free_ready  <= 1'b0;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

endclass
