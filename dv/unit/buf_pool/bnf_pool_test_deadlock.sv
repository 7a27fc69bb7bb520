// bnf_pool_test_deadlock: the aging hold against recovery contexts that wait for re-reads
// (Buffer manager page, "Slot credits", "Progress reserve and freedom from deadlock").
// Phase 1: first reads (one slot each, not progress requests) on allocator 1 fill the pool; each
// slot becomes a recovery context that waits for a re-read, so every read slot in use is held
// by a waiting context. Allocator 1 then asks for three slots for a first read; it cannot fit
// and grows old. Only then do allocators 0 and 2 present the contexts' re-reads (one-slot
// progress requests). A re-read's slot arrives, 8 cycles later the context moves and frees its
// old slot; every third context needs a second re-read; 30 cycles after its last arrival a
// context reports and frees its slot. Phase 2: the pool is filled again, one re-read takes a
// reserve slot and arrives late, then a soft read (three-slot progress request) grows old
// while a further re-read waits behind it. Phase 3: write-pool requests (staged programs, one
// slot each) fill the pool; their slots stay held, as staged programs do while the die they
// wait for is busy with a first read that waits for slots; a first read of the read minimum's
// size must then be accepted without any free, and only after its slots have left do the
// programs go and free theirs. Checks from the specification's rules: first reads never leave
// fewer than PROG_MAX slots free, write-pool requests never fewer than the read minimum plus
// PROG_MAX (exactly SLOTS - READ_MIN - PROG_MAX are staged), every request completes (no
// deadlock) within a bound, the soft read is served before the re-read that came after it had
// grown old, grants go to the right allocator with unique slots, and every slot is free at the
// end.
class bnf_pool_test_deadlock;
  localparam int NA = 3;
  localparam int NF = 2;
  localparam int SLOTS = 16;
  localparam int SW = $clog2(SLOTS);
  localparam int MOVE_DELAY = 8;
  localparam int REPORT_DELAY = 30;
  localparam int PHASE_TIMEOUT = 4000;
  localparam int READ_MIN = 4;

  typedef struct {
    int n;
    bit prog;
    bit pool;  // write pool (a staged program)
    // context the request serves, -1 for a first read that opens contexts, -2 for a staged
    // program, -3 for phase 3's first read
    int ctx;
    int id;    // request number, for the order checks
  } req_t;

  virtual bnf_pool_tb_if #(
      .NA(NA),
      .NF(NF),
      .BUF_SLOTS(SLOTS)
  ) vif;
  int unsigned age_limit;
  int unsigned prog_max;
  int unsigned n_fail;
  int unsigned n_checks;
  longint unsigned cycle;
  // requests queued per allocator (the head is presented) and the running grant sequence
  req_t q[NA][$];
  int waited[NA];
  int due_owner;
  req_t due_req;
  int due_left;
  int due_slots[$];
  // slot shadow, frees to do at a cycle
  bit held[SLOTS];
  int to_free[NF][$];
  int free_at_slot[$];
  longint unsigned free_at_cycle[$];
  // contexts: current slot, re-reads still needed, live
  localparam int MAX_CTX = 64;
  int ctx_slot[MAX_CTX];
  int ctx_rereads[MAX_CTX];
  bit ctx_live[MAX_CTX];
  bit auto_reread;  // a context opened from now on asks for its re-read at once
  int n_ctx;
  int n_reported;
  // events to run at a cycle: 0 move (free the old slot), 1 report
  int ev_kind[$];
  int ev_ctx[$];
  int ev_slot[$];
  longint unsigned ev_cycle[$];
  // order of acceptances by request id
  int accepted_ids[$];
  int next_id;
  int big_done;
  int big_wait;
  bit late_arrival;
  // phase 3: staged programs' slots (held until the die is free), the first read served
  int staged[$];
  bit p3_read_done;

  function new(
  virtual bnf_pool_tb_if #(
      .NA(NA),
      .NF(NF),
      .BUF_SLOTS(SLOTS)
  ) vif,
               int unsigned age_limit, int unsigned prog_max);
    this.vif = vif;
    this.age_limit = age_limit;
    this.prog_max = prog_max;
  endfunction

  function void fail(string why);
    n_fail++;
    if (n_fail <= 10) $display("ERROR: buf_pool deadlock: %s (cycle %0d)", why, cycle);
  endfunction

  function int n_held();
    int h = 0;
    foreach (held[s]) if (held[s]) h++;
    foreach (to_free[f]) h += to_free[f].size();
    return h;
  endfunction

  function int push_req(int a, int n, bit prog, int ctx, bit pool = 1'b0);
    req_t r;
    r.n = n;
    r.prog = prog;
    r.pool = pool;
    r.ctx = ctx;
    r.id = next_id++;
    q[a].push_back(r);
    return r.id;
  endfunction

  function void release_slot(int s);
    if (!held[s]) fail($sformatf("slot %0d released while not held", s));
    held[s] = 1'b0;
    to_free[s%NF].push_back(s);
  endfunction

  function void drive();
    vif.cfg_pool_read_min = 8'(READ_MIN);
    for (int a = 0; a < NA; a++) begin
      vif.alloc_valid[a]  = (q[a].size() != 0);
      vif.alloc_pool[a]   = (q[a].size() != 0) ? q[a][0].pool : 1'b0;
      vif.alloc_prog[a]   = (q[a].size() != 0) ? q[a][0].prog : 1'b0;
      vif.alloc_n[a*4+:4] = 4'((q[a].size() != 0) ? q[a][0].n : 1);
    end
    for (int f = 0; f < NF; f++) begin
      vif.free_valid[f] = (to_free[f].size() != 0);
      vif.free_slot[f*SW+:SW] = (to_free[f].size() != 0) ? SW'(to_free[f][0]) : '0;
    end
  endfunction

  // A request's slots have all arrived: a first read opens one context per slot, a re-read
  // arrives (the context moves after MOVE_DELAY), a soft read likewise with its three slots.
  function void granted(req_t r, int slots[$]);
    if (r.ctx == -2) begin
      foreach (slots[k]) staged.push_back(slots[k]);
    end else if (r.ctx == -3) begin
      p3_read_done = 1'b1;
      foreach (slots[k]) begin
        free_at_slot.push_back(slots[k]);
        free_at_cycle.push_back(cycle + 20);
      end
    end else if (r.ctx < 0) begin
      if (r.n == 1) begin
        ctx_slot[n_ctx] = slots[0];
        ctx_rereads[n_ctx] = (n_ctx % 3 == 0) ? 2 : 1;
        ctx_live[n_ctx] = 1'b1;
        if (auto_reread) begin
          ctx_rereads[n_ctx] = 1;
          request_reread(n_ctx);
        end
        n_ctx++;
      end else begin
        // the large first read: its codewords decode and leave after a while
        big_done = 1;
        foreach (slots[k]) begin
          free_at_slot.push_back(slots[k]);
          free_at_cycle.push_back(cycle + 20);
        end
      end
    end else begin
      ev_kind.push_back(0);
      ev_ctx.push_back(r.ctx);
      ev_slot.push_back(slots[0]);
      ev_cycle.push_back(cycle + ((late_arrival && r.n == 1) ? 120 : MOVE_DELAY));
      late_arrival = 1'b0;
      // the soft read's two extra slots stay with the context until it reports
      for (int k = 1; k < slots.size(); k++) begin
        free_at_slot.push_back(slots[k]);
        free_at_cycle.push_back(cycle + MOVE_DELAY + REPORT_DELAY);
      end
    end
  endfunction

  // Re-read requests of the waiting contexts, alternating over allocators 0 and 2.
  function void request_reread(int c);
    void'(push_req((c % 2 == 0) ? 0 : 2, 1, 1'b1, c));
  endfunction

  function void run_events();
    for (int k = ev_cycle.size() - 1; k >= 0; k--) begin
      if (ev_cycle[k] != cycle) continue;
      if (ev_kind[k] == 0) begin
        int c = ev_ctx[k];
        release_slot(ctx_slot[c]);
        ctx_slot[c] = ev_slot[k];
        ctx_rereads[c]--;
        if (ctx_rereads[c] > 0) begin
          request_reread(c);
        end else begin
          ev_kind.push_back(1);
          ev_ctx.push_back(c);
          ev_slot.push_back(0);
          ev_cycle.push_back(cycle + REPORT_DELAY);
        end
      end else begin
        release_slot(ctx_slot[ev_ctx[k]]);
        ctx_live[ev_ctx[k]] = 1'b0;
        n_reported++;
      end
      ev_kind.delete(k);
      ev_ctx.delete(k);
      ev_slot.delete(k);
      ev_cycle.delete(k);
    end
    for (int k = free_at_cycle.size() - 1; k >= 0; k--) begin
      if (free_at_cycle[k] != cycle) continue;
      release_slot(free_at_slot[k]);
      free_at_slot.delete(k);
      free_at_cycle.delete(k);
    end
  endfunction

  function void sample ();
    int acc = -1;
    if (due_left != 0) begin
      n_checks++;
      if (vif.agnt_valid != (NA'(1) << due_owner))
        fail($sformatf("agnt %b, expected allocator %0d", vif.agnt_valid, due_owner));
      if (held[vif.agnt_slot]) fail($sformatf("slot %0d granted while held", vif.agnt_slot));
      held[vif.agnt_slot] = 1'b1;
      due_slots.push_back(int'(vif.agnt_slot));
      due_left--;
      if (due_left == 0) granted(due_req, due_slots);
    end else if (vif.agnt_valid != '0) begin
      fail($sformatf("agnt %b without an allocation", vif.agnt_valid));
    end
    for (int a = 0; a < NA; a++) begin
      if (vif.alloc_valid[a] && vif.alloc_ready[a]) begin
        if (acc >= 0) fail("two allocations accepted in one cycle");
        acc = a;
      end
    end
    for (int a = 0; a < NA; a++) if (q[a].size() != 0 && a != acc) waited[a]++;
    if (acc >= 0) begin
      req_t r = q[acc].pop_front();
      n_checks++;
      // a request that is not a progress request leaves the reserve (frees still in flight
      // count as held here, so this bound is looser than the pool's own)
      if (r.pool && SLOTS - n_held() < r.n + READ_MIN + int'(prog_max))
        fail($sformatf("write of %0d accepted with %0d free", r.n, SLOTS - n_held()));
      else if (!r.prog && SLOTS - n_held() < r.n + int'(prog_max))
        fail($sformatf("first read of %0d accepted with %0d free", r.n, SLOTS - n_held()));
      if (r.n == 3 && !r.prog) big_wait = waited[acc];
      waited[acc] = 0;
      accepted_ids.push_back(r.id);
      due_owner = acc;
      due_req   = r;
      due_left  = r.n;
      due_slots.delete();
    end
    for (int f = 0; f < NF; f++) begin
      if (vif.free_valid[f] && vif.free_ready[f]) void'(to_free[f].pop_front());
    end
  endfunction

  task step();
    @(negedge vif.clk);
    run_events();
    drive();
    #4;
    sample ();
    cycle++;
  endtask

  function bit idle();
    if (n_reported != n_ctx) return 1'b0;
    foreach (q[a]) if (q[a].size() != 0) return 1'b0;
    if (due_left != 0 || free_at_cycle.size() != 0 || ev_cycle.size() != 0) return 1'b0;
    if (staged.size() != 0) return 1'b0;
    foreach (to_free[f]) if (to_free[f].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // First reads on allocator 1; only SLOTS - PROG_MAX of them may be accepted while no slot is
  // freed (the pool keeps the progress reserve).
  task fill(int want);
    int base = n_ctx;
    for (int k = 0; k < want; k++) void'(push_req(1, 1, 1'b0, -1));
    repeat (want * 4 + 3 * age_limit) step();
    n_checks++;
    if (n_ctx - base != SLOTS - int'(prog_max))
      fail($sformatf(
           "%0d first reads accepted, expected %0d (reserve %0d)",
           n_ctx - base,
           SLOTS - int'(prog_max),
           prog_max
           ));
  endtask

  task wait_idle(int p);
    int t = 0;
    while (!idle() && t < PHASE_TIMEOUT) begin
      step();
      t++;
    end
    n_checks++;
    if (!idle())
      fail($sformatf(
           "phase %0d: deadlock, %0d of %0d contexts reported after %0d cycles",
           p,
           n_reported,
           n_ctx,
           t
           ));
    repeat (10) step();
  endtask

  task phase1();
    fill(SLOTS - int'(prog_max));
    void'(push_req(1, 3, 1'b0, -1));
    repeat (age_limit + 4) step();
    n_checks++;
    if (big_done != 0) fail("the three-slot request was accepted without free slots");
    for (int c = 0; c < n_ctx; c++) request_reread(c);
    wait_idle(1);
    n_checks++;
    if (big_done == 0) fail("phase 1: the three-slot request was never served");
    $display(
        "MEASURE buf_pool deadlock phase 1: %0d contexts, three-slot first read waited %0d cycles",
        n_ctx, big_wait);
  endtask

  task phase2();
    int base = n_ctx;
    int soft_id;
    int late_id;
    int soft_pos = -1;
    int late_pos = -1;
    // one first read more than fits: it stays presented (an old request that is not a
    // progress request) and opens its context once slots come back
    fill(SLOTS - int'(prog_max) + 1);
    auto_reread  = 1'b1;
    // one re-read takes a reserve slot and arrives late
    late_arrival = 1'b1;
    request_reread(base);
    ctx_rereads[base] = 1;
    repeat (4) step();
    // a soft read for the next context (three slots, progress) grows old, then a re-read
    ctx_rereads[base+1] = 1;
    soft_id = push_req(2, 3, 1'b1, base + 1);
    repeat (age_limit + 4) step();
    ctx_rereads[base+2] = 1;
    late_id = push_req(0, 1, 1'b1, base + 2);
    for (int c = base + 3; c < base + SLOTS - int'(prog_max); c++) begin
      ctx_rereads[c] = 1;
      request_reread(c);
    end
    wait_idle(2);
    foreach (accepted_ids[k]) begin
      if (accepted_ids[k] == soft_id) soft_pos = k;
      if (accepted_ids[k] == late_id) late_pos = k;
    end
    n_checks++;
    if (soft_pos < 0 || late_pos < 0 || soft_pos > late_pos)
      fail($sformatf(
           "phase 2: the old soft read (accepted at %0d) did not go before the re-read %0d",
           soft_pos,
           late_pos
           ));
  endtask

  // Staged programs fill the write pool and wait for a die that a first read of the read
  // minimum's size holds; the first read must fit without a free (the write pool leaves the
  // read minimum and the reserve); once its codewords have left, the programs run and free
  // their slots, and the staging requests still presented are served.
  task phase3();
    int n_wr = SLOTS;
    int t = 0;
    int t_read;
    for (int k = 0; k < n_wr; k++) void'(push_req(2, 1, 1'b0, -2, 1'b1));
    repeat (n_wr * 4 + 3 * age_limit) step();
    n_checks++;
    if (staged.size() != SLOTS - READ_MIN - int'(prog_max))
      fail($sformatf(
           "phase 3: %0d programs staged, expected %0d (read minimum %0d, reserve %0d)",
           staged.size(),
           SLOTS - READ_MIN - int'(prog_max),
           READ_MIN,
           prog_max
           ));
    void'(push_req(1, READ_MIN, 1'b0, -3));
    while (!p3_read_done && t < PHASE_TIMEOUT) begin
      step();
      t++;
    end
    t_read = t;
    n_checks++;
    if (!p3_read_done)
      fail($sformatf(
           "phase 3: deadlock, a first read of %0d slots not served with %0d programs staged",
           READ_MIN,
           staged.size()
           ));
    // the first read's codewords leave (20 cycles), then the die is free for the programs
    repeat (40) step();
    while (staged.size() != 0) release_slot(staged.pop_front());
    while (!idle() && t < 2 * PHASE_TIMEOUT) begin
      step();
      if (staged.size() != 0) release_slot(staged.pop_front());
      t++;
    end
    n_checks++;
    if (!idle()) fail("phase 3: the staging requests were not all served");
    $display("MEASURE buf_pool deadlock phase 3: first read of %0d served after %0d cycles",
             READ_MIN, t_read);
    repeat (10) step();
  endtask

  task run();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    drive();
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    repeat (SLOTS + 4) @(negedge vif.clk);
    phase1();
    phase2();
    phase3();
    n_checks++;
    if (int'(vif.sts_pool_free) != SLOTS)
      fail($sformatf("%0d slots free at the end, expected %0d", vif.sts_pool_free, SLOTS));
    if (bnf_chk_pkg::chk_errors != 0)
      fail($sformatf("bound checker: %s", bnf_chk_pkg::chk_first_msg));
    if (n_fail == 0 && n_checks == 0) fail("nothing checked");
    if (n_fail == 0) begin
      $display("TEST PASSED: buf_pool_deadlock");
      $finish;
      return;
    end
    $display("TEST FAILED: buf_pool_deadlock: %0d failures", n_fail);
    $fatal(1, "buf_pool_deadlock failed");
  endtask
endclass
