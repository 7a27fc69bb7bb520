// bnf_pool_test: aging of allocation requests in the slot-credit pool (Buffer manager page,
// "Slot credits"). Allocator 0 asks for 6 slots again and again; allocators 1 and 2 keep asking
// for one or two slots, so that without aging they would take every slot as soon as it is freed
// and the large request would rarely fit. Granted slots are held 10 to 40 cycles and then freed
// on a random free port. Phase 1 runs everything in the read pool; phase 2 puts allocator 0 and
// allocator 1 in the write pool (read minimum 2) and allocator 2 in the read pool. Checks, from
// the specification's rules only (reads go first: a write-pool request is aged against the
// write pool only, so allocator 2's reads come with gaps in phase 2): every accepted allocation
// gets exactly its n slots on its own grant output, one per cycle from the next cycle, no slot is granted twice or freed while
// free; a request is passed by at most AGE_LIMIT + NA - 1 allocations (a write-pool request by
// write-pool allocations); the large request is served at least 20 times per phase; every slot
// is free again at the end. MEASURE lines give the large request's longest wait.
class bnf_pool_test;
  localparam int NA = 3;
  localparam int NF = 2;
  localparam int SLOTS = 16;
  localparam int SW = $clog2(SLOTS);
  localparam int BIG_N = 6;
  localparam int PHASE_CYCLES = 6000;

  virtual bnf_pool_tb_if #(
      .NA(NA),
      .NF(NF),
      .BUF_SLOTS(SLOTS)
  ) vif;
  int unsigned age_limit;
  int unsigned n_fail;
  int unsigned n_checks;
  longint unsigned cycle;
  // requests: presented, their n and pool, allocations that passed them, cycles waited
  bit req_on[NA];
  int req_n[NA];
  bit req_pool[NA];
  int passed[NA];
  int waited[NA];
  int gap[NA];  // cycles before the next request
  // grants due and slots held
  int due_owner;
  int due_left;
  bit held[SLOTS];
  longint unsigned release_at[SLOTS];
  int to_free[NF][$];
  // results
  int big_served;
  int big_max_wait;
  int big_max_passed;
  int phase;
  bit draining;  // no new requests

  function new(
  virtual bnf_pool_tb_if #(
      .NA(NA),
      .NF(NF),
      .BUF_SLOTS(SLOTS)
  ) vif,
               int unsigned age_limit);
    this.vif = vif;
    this.age_limit = age_limit;
  endfunction

  function void fail(string why);
    n_fail++;
    if (n_fail <= 10) $display("ERROR: buf_pool: %s (cycle %0d)", why, cycle);
  endfunction

  function void new_request(int a);
    req_on[a] = 1'b1;
    req_n[a] = (a == 0) ? BIG_N : $urandom_range(2, 1);
    req_pool[a] = (phase == 2) && (a != 2);
    passed[a] = 0;
    waited[a] = 0;
  endfunction

  function void drive();
    vif.cfg_pool_read_min = 8'd2;
    for (int a = 0; a < NA; a++) begin
      vif.alloc_valid[a]  = req_on[a];
      vif.alloc_pool[a]   = req_pool[a];
      vif.alloc_prog[a]   = 1'b0;
      vif.alloc_n[a*4+:4] = 4'(req_on[a] ? req_n[a] : 1);
    end
    for (int f = 0; f < NF; f++) begin
      vif.free_valid[f] = (to_free[f].size() != 0);
      vif.free_slot[f*SW+:SW] = (to_free[f].size() != 0) ? SW'(to_free[f][0]) : '0;
    end
  endfunction

  // Samples the handshakes of the coming rising edge and the grants of the last one.
  function void sample ();
    int acc = -1;
    // grants of earlier acceptances
    if (due_left != 0) begin
      n_checks++;
      if (vif.agnt_valid != (NA'(1) << due_owner))
        fail($sformatf("agnt %b, expected allocator %0d", vif.agnt_valid, due_owner));
      if (held[vif.agnt_slot]) fail($sformatf("slot %0d granted while held", vif.agnt_slot));
      held[vif.agnt_slot] = 1'b1;
      release_at[vif.agnt_slot] = cycle + $urandom_range(40, 10);
      due_left--;
    end else if (vif.agnt_valid != '0) begin
      fail($sformatf("agnt %b without an allocation", vif.agnt_valid));
    end
    // acceptance
    for (int a = 0; a < NA; a++) begin
      if (vif.alloc_valid[a] && vif.alloc_ready[a]) begin
        if (acc >= 0) fail("two allocations accepted in one cycle");
        acc = a;
      end
    end
    for (int a = 0; a < NA; a++) begin
      if (!req_on[a]) continue;
      if (a == acc) begin
        if (a == 0) begin
          big_served++;
          if (waited[a] > big_max_wait) big_max_wait = waited[a];
          if (passed[a] > big_max_passed) big_max_passed = passed[a];
        end
        req_on[a] = 1'b0;
        gap[a] = (a == 0) ?
            $urandom_range(20, 5) : ((a == 2 && phase == 2) ? $urandom_range(40, 10) : 0);
      end else begin
        waited[a]++;
        if (acc >= 0 && (!req_pool[a] || req_pool[acc])) begin
          passed[a]++;
          n_checks++;
          if (passed[a] > int'(age_limit) + NA - 1)
            fail($sformatf(
                 "request of allocator %0d (n %0d, pool %0d) passed %0d times",
                 a,
                 req_n[a],
                 req_pool[a],
                 passed[a]
                 ));
        end
      end
    end
    if (acc >= 0) begin
      if (due_left != 0) fail("allocation accepted during a grant sequence");
      due_owner = acc;
      due_left  = req_n[acc];
    end
    // frees taken
    for (int f = 0; f < NF; f++) begin
      if (vif.free_valid[f] && vif.free_ready[f]) void'(to_free[f].pop_front());
    end
  endfunction

  // Slots whose hold time is over go to a free port; new requests after their gap.
  function void advance();
    for (int s = 0; s < SLOTS; s++) begin
      if (held[s] && release_at[s] == cycle) begin
        held[s] = 1'b0;
        to_free[$urandom_range(NF-1)].push_back(s);
      end
    end
    for (int a = 0; a < NA; a++) begin
      if (!req_on[a] && !draining) begin
        if (gap[a] == 0) new_request(a);
        else gap[a]--;
      end
    end
  endfunction

  task run_phase(int p);
    int served0 = big_served;
    phase = p;
    draining = 1'b0;
    big_max_wait = 0;
    big_max_passed = 0;
    for (int a = 0; a < NA; a++) begin
      req_on[a] = 1'b0;
      gap[a] = 0;
    end
    repeat (PHASE_CYCLES) begin
      @(negedge vif.clk);
      advance();
      drive();
      #4;
      sample ();
      cycle++;
    end
    // drain: no new requests; the presented ones must still be served
    draining = 1'b1;
    repeat (400) begin
      @(negedge vif.clk);
      advance();
      drive();
      #4;
      sample ();
      cycle++;
    end
    n_checks++;
    for (int a = 0; a < NA; a++)
      if (req_on[a]) fail($sformatf("phase %0d: request of allocator %0d never served", p, a));
    $display("%s", $sformatf({"MEASURE buf_pool phase %0d: %0d-slot request served %0d times, ",
                              "longest wait %0d cycles, passed by at most %0d allocations ",
                              "(bound %0d)"}, p, BIG_N, big_served - served0, big_max_wait,
                               big_max_passed, age_limit + NA - 1));
    n_checks++;
    if (big_served - served0 < 20)
      fail($sformatf(
           "phase %0d: the %0d-slot request was served only %0d times",
           p,
           BIG_N,
           big_served - served0
           ));
  endtask

  task run();
    vif.rst_n = 1'b1;
    #1;
    vif.rst_n = 1'b0;
    drive();
    repeat (4) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    // the free list fills one slot per cycle
    repeat (SLOTS + 4) @(negedge vif.clk);
    run_phase(1);
    run_phase(2);
    repeat (60) begin
      @(negedge vif.clk);
      advance();
      drive();
      #4;
      sample ();
      cycle++;
    end
    n_checks++;
    if (int'(vif.sts_pool_free) != SLOTS)
      fail($sformatf("%0d slots free at the end, expected %0d", vif.sts_pool_free, SLOTS));
    if (bnf_chk_pkg::chk_errors != 0)
      fail($sformatf("bound checker: %s", bnf_chk_pkg::chk_first_msg));
    if (n_fail == 0 && n_checks == 0) fail("nothing checked");
    if (n_fail == 0) begin
      $display("TEST PASSED: buf_pool");
      $finish;
      return;
    end
    $display("TEST FAILED: buf_pool: %0d failures", n_fail);
    $fatal(1, "buf_pool failed");
  endtask
endclass
