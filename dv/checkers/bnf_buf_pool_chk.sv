// bnf_buf_pool_chk: bound checker of bnf_buf_pool.
//
// Keeps a shadow bit per slot (granted or free) and fails on granting a granted slot, on
// freeing a free slot and on a free list pushed while full. Checks that an allocation is
// accepted only when it fits its pool and leaves the progress reserve (all or none), that
// exactly n slots follow on the allocator's agnt starting the cycle after acceptance, the
// allocate and free handshakes (valid and payload held until ready, except that a read-pool
// request that is not a progress request may be withdrawn; n from 1 to 8, a progress request
// in the read pool with n <= PROG_MAX), one-hot grants and the status bound. Aging:
// counts the allocations that pass a waiting request (any for a progress request, those that
// are not progress requests for another read request, write-pool ones for a write-pool
// request) and fails past AGE_LIMIT + NA - 1; the holder admits only what its class allows;
// a progress request that fits is never held back while no progress request holds or is old.
// The properties of the slot-credit proof (dv/formal/bnf_buf_pool_formal.sv) as concurrent SVA
// on the slot shadow: a slot on agnt is not granted, the free stage holds no granted slot and
// not the slot on agnt, at most one allocator sees a slot, and free list + free stage + agnt +
// granted slots = BUF_SLOTS once the list is filled (none lost).
module bnf_buf_pool_chk #(
    parameter int NA        = 9,
    parameter int NF        = 11,
    parameter int BUF_SLOTS = 128,
    parameter int NWR       = 13,
    parameter int PW        = 3,
    parameter int AGE_LIMIT = 64,
    parameter int PROG_MAX  = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [                  NA-1:0] alloc_valid,
    input logic [                  NA-1:0] alloc_ready,
    input logic [                  NA-1:0] alloc_pool,
    input logic [                NA*4-1:0] alloc_n,
    input logic [                  NA-1:0] alloc_prog,
    input logic [                  NA-1:0] agnt_valid,
    input logic [   $clog2(BUF_SLOTS)-1:0] agnt_slot,
    input logic [                  NF-1:0] free_valid,
    input logic [                  NF-1:0] free_ready,
    input logic [NF*$clog2(BUF_SLOTS)-1:0] free_slot,
    input logic [                     7:0] cfg_pool_read_min,
    input logic [     $clog2(BUF_SLOTS):0] sts_pool_free,
    input logic [     $clog2(BUF_SLOTS):0] pl_fl_count,
    input logic                            pl_fl_wr_valid,
    input logic                            pl_fl_wr_ready,
    input logic                            pl_init_done,
    input logic                            pl_fs_valid_q,
    input logic [   $clog2(BUF_SLOTS)-1:0] pl_fs_slot_q,
    input logic                            pl_hold_live,
    input logic [                  NA-1:0] pl_hold_q,
    input logic [                  NA-1:0] pl_old
);

  import bnf_chk_pkg::chk_fail;

  localparam int SW = $clog2(BUF_SLOTS);

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  bit granted[BUF_SLOTS];
  int owner;
  int left;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (granted[s]) granted[s] <= 1'b0;
      owner <= -1;
      left  <= 0;
    end else if (seen_reset) begin
      // grants of the running sequence: one per cycle while slots are due, none otherwise
      if (left != 0) begin
        if (agnt_valid != (NA'(1) << owner)) begin
          chk_fail($sformatf(
                   "%m: agnt %b, expected allocator %0d (%0d more)", agnt_valid, owner, left));
        end
        if (granted[agnt_slot]) chk_fail($sformatf("%m: slot %0d granted twice", agnt_slot));
        granted[agnt_slot] <= 1'b1;
      end else if (agnt_valid != '0) begin
        chk_fail($sformatf("%m: agnt %b without an accepted allocation", agnt_valid));
      end
      left <= (left != 0) ? left - 1 : 0;
      // acceptance
      for (int a = 0; a < NA; a++) begin
        if (alloc_valid[a] && alloc_ready[a]) begin
          int n;
          int need;
          n = int'(alloc_n[a*4+:4]);
          if (alloc_pool[a]) need = n + int'(cfg_pool_read_min) + PROG_MAX;
          else need = n + (alloc_prog[a] ? 0 : PROG_MAX);
          if (int'(pl_fl_count) < need)
            chk_fail($sformatf(
                     "%m: allocation of %0d (pool %0d) accepted with %0d free",
                     n,
                     alloc_pool[a],
                     pl_fl_count
                     ));
          if (left > 1) chk_fail($sformatf("%m: allocation accepted during a grant sequence"));
          owner <= a;
          left  <= n;
        end
      end
      // frees
      for (int f = 0; f < NF; f++) begin
        if (free_valid[f] && free_ready[f]) begin
          if (!granted[free_slot[f*SW+:SW]])
            chk_fail($sformatf("%m: free of slot %0d, which is not granted", free_slot[f*SW+:SW]));
          granted[free_slot[f*SW+:SW]] <= 1'b0;
        end
      end
    end
  end

  for (genvar a = 0; a < NA; a++) begin : g_alloc
    // A read-pool request that is not a progress request (a channel's first read) may be
    // withdrawn: its read gives its die back. Every other request is held until ready.
    a_alloc_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        alloc_valid[a] && !alloc_ready[a] |=> !alloc_valid[a] || $stable(
        {alloc_pool[a], alloc_prog[a], alloc_n[a*4+:4]}
    ))
    else chk_fail($sformatf("%m: allocation request %0d changed before ready", a));

    a_alloc_keep :
    assert property (@(posedge clk) disable iff (chk_off)
        alloc_valid[a] && !alloc_ready[a] && (alloc_pool[a] || alloc_prog[a]) |=> alloc_valid[a])
    else chk_fail($sformatf("%m: allocation request %0d dropped before ready", a));

    a_alloc_n :
    assert property (@(posedge clk) disable iff (chk_off)
        alloc_valid[a] |-> alloc_n[a*4+:4] >= 1 && alloc_n[a*4+:4] <= 8)
    else chk_fail($sformatf("%m: allocation of %0d slots", alloc_n[a*4+:4]));

    a_prog_req :
    assert property (@(posedge clk) disable iff (chk_off)
        alloc_valid[a] && alloc_prog[a] |-> !alloc_pool[a] && int'(alloc_n[a*4+:4]) <= PROG_MAX)
    else
      chk_fail($sformatf(
               "%m: progress request %0d: pool %0d, n %0d", a, alloc_pool[a], alloc_n[a*4+:4]));
  end

  for (genvar f = 0; f < NF; f++) begin : g_free
    a_free_hold :
    assert property (@(posedge clk) disable iff (chk_off)
        free_valid[f] && !free_ready[f] |=> free_valid[f] && $stable(
        free_slot[f*SW+:SW]
    ))
    else chk_fail($sformatf("%m: free %0d dropped or changed before ready", f));
  end

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(alloc_ready))
  else chk_fail($sformatf("%m: several allocations accepted at once"));

  a_free_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(free_ready))
  else chk_fail($sformatf("%m: several frees accepted at once"));

  a_ready_to_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      ((alloc_ready & ~alloc_valid) == '0) && ((free_ready & ~free_valid) == '0))
  else chk_fail($sformatf("%m: ready without valid"));

  // Bounded passing: allocations accepted while a request waits. A progress request counts
  // every other allocation, another read request those that are not progress requests, a
  // write-pool request the write-pool ones.
  logic [NA-1:0] prog_rd;
  logic [NA-1:0] counted [NA];
  assign prog_rd = alloc_prog & ~alloc_pool;
  always_comb begin
    for (int a = 0; a < NA; a++) begin
      if (alloc_pool[a]) counted[a] = alloc_ready & alloc_pool;
      else if (prog_rd[a]) counted[a] = alloc_ready;
      else counted[a] = alloc_ready & ~prog_rd;
      counted[a][a] = 1'b0;
    end
  end

  int passed[NA];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (passed[a]) passed[a] <= 0;
    end else if (seen_reset) begin
      for (int a = 0; a < NA; a++) begin
        if (!alloc_valid[a] || alloc_ready[a]) begin
          passed[a] <= 0;
        end else if (counted[a] != '0) begin
          if (passed[a] + 1 > AGE_LIMIT + NA - 1)
            chk_fail($sformatf(
                     "%m: request %0d (pool %0d, progress %0d, n %0d) passed by %0d allocations",
                     a,
                     alloc_pool[a],
                     alloc_prog[a],
                     alloc_n[a*4+:4],
                     passed[a] + 1
                     ));
          passed[a] <= passed[a] + 1;
        end
      end
    end
  end

  // What the live holder admits besides itself, by its class.
  logic [NA-1:0] hold_adm;
  assign hold_adm = ((pl_hold_q & prog_rd) != '0) ? '0 :
      (((pl_hold_q & alloc_pool) != '0) ? ~alloc_pool : prog_rd);

  a_hold_excl :
  assert property (@(posedge clk) disable iff (chk_off) pl_hold_live && (alloc_ready != '0) |->
      (alloc_ready == pl_hold_q) || ((alloc_ready & ~hold_adm) == '0))
  else chk_fail($sformatf("%m: allocation %b accepted past the holder %b", alloc_ready, pl_hold_q));

  // A progress request that fits is served at once unless a progress request holds or is old
  // (then one of those goes first) or a grant sequence runs: a hold of any other request never
  // holds it back.
  logic prog_fits;
  always_comb begin
    prog_fits = 1'b0;
    for (int a = 0; a < NA; a++) begin
      if (alloc_valid[a] && prog_rd[a] && int'(pl_fl_count) >= int'(alloc_n[a*4+:4]))
        prog_fits = 1'b1;
    end
  end

  a_prog_not_blocked :
  assert property (@(posedge clk) disable iff (chk_off) pl_init_done && (left <= 1) && prog_fits
      && ((pl_old & prog_rd) == '0) && !(pl_hold_live && ((pl_hold_q & prog_rd) != '0)) |->
      alloc_ready != '0)
  else chk_fail($sformatf("%m: a fitting progress request was held back (hold %b)", pl_hold_q));

  a_list_room :
  assert property (@(posedge clk) disable iff (chk_off) pl_fl_wr_valid |-> pl_fl_wr_ready)
  else chk_fail($sformatf("%m: free list pushed while full"));

  a_status :
  assert property (@(posedge clk) disable iff (chk_off) int'(sts_pool_free) <= BUF_SLOTS)
  else chk_fail($sformatf("%m: %0d free slots reported", sts_pool_free));

  a_init :
  assert property (@(posedge clk) disable iff (chk_off) !pl_init_done |-> alloc_ready == '0
      && free_ready == '0)
  else chk_fail($sformatf("%m: handshake accepted before the free list was filled"));

  // Slot shadow as a vector, for the counts of the properties below.
  logic        [BUF_SLOTS-1:0] granted_vec;
  int unsigned                 granted_cnt;
  always_comb begin
    for (int i = 0; i < BUF_SLOTS; i++) granted_vec[i] = granted[i];
  end
  assign granted_cnt = $countones(granted_vec);

  a_grant_fresh :
  assert property (@(posedge clk) disable iff (chk_off)
      agnt_valid != '0 |-> !granted_vec[agnt_slot])
  else chk_fail($sformatf("%m: slot %0d on agnt while granted", agnt_slot));

  a_agnt_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(agnt_valid))
  else chk_fail($sformatf("%m: agnt %b to several allocators", agnt_valid));

  a_fs_not_granted :
  assert property (@(posedge clk) disable iff (chk_off)
      pl_fs_valid_q |-> !granted_vec[pl_fs_slot_q])
  else chk_fail($sformatf("%m: free stage holds slot %0d, which is granted", pl_fs_slot_q));

  a_fs_ag_differ :
  assert property (@(posedge clk) disable iff (chk_off)
      !(pl_fs_valid_q && agnt_valid != '0 && pl_fs_slot_q == agnt_slot))
  else chk_fail($sformatf("%m: slot %0d in the free stage and on agnt", agnt_slot));

  a_slots_total :
  assert property (@(posedge clk) disable iff (chk_off) pl_init_done |->
      int'(pl_fl_count) + int'(pl_fs_valid_q) + int'(agnt_valid != '0) + granted_cnt == BUF_SLOTS)
  else
    chk_fail($sformatf(
             "%m: %0d free, %0d in the free stage, %0d on agnt, %0d granted slots",
             pl_fl_count,
             pl_fs_valid_q,
             agnt_valid != '0,
             granted_cnt
             ));

endmodule

bind bnf_buf_pool bnf_buf_pool_chk #(
    .NA       (NA),
    .NF       (NF),
    .BUF_SLOTS(BUF_SLOTS),
    .NWR      (NWR),
    .PW       (PW),
    .AGE_LIMIT(AGE_LIMIT),
    .PROG_MAX (PROG_MAX)
) u_bnf_buf_pool_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc_valid      (alloc_valid),
    .alloc_ready      (alloc_ready),
    .alloc_pool       (alloc_pool),
    .alloc_n          (alloc_n),
    .alloc_prog       (alloc_prog),
    .agnt_valid       (agnt_valid),
    .agnt_slot        (agnt_slot),
    .free_valid       (free_valid),
    .free_ready       (free_ready),
    .free_slot        (free_slot),
    .cfg_pool_read_min(cfg_pool_read_min),
    .sts_pool_free    (sts_pool_free),
    .pl_fl_count      (pl_fl_count),
    .pl_fl_wr_valid   (pl_fl_wr_valid),
    .pl_fl_wr_ready   (pl_fl_wr_ready),
    .pl_init_done     (pl_init_done),
    .pl_fs_valid_q    (pl_fs_valid_q),
    .pl_fs_slot_q     (pl_fs_slot_q),
    .pl_hold_live     (pl_hold_live),
    .pl_hold_q        (pl_hold_q),
    .pl_old           (pl_old)
);
