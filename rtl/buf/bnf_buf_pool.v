// bnf_buf_pool: slot credits of the codeword buffer (free list, two pools).
//
// Function: a free list (bnf_fifo_sync of BUF_SLOTS entries) filled with every slot after reset,
//   one per cycle. A progress request (alloc_prog: a re-read or soft read of a live recovery
//   context, read pool, n <= PROG_MAX) fits when free >= n; any other request leaves PROG_MAX
//   slots: free >= n + PROG_MAX (read pool), free >= n + cfg_pool_read_min + PROG_MAX
//   (write pool). Fitting requests are arbitrated round robin and the winner is accepted when
//   no grant sequence runs; its n slots are popped in the acceptance cycle and the n - 1 cycles
//   after it, each shown on agnt the cycle after its pop (all or none).
// Aging: a request that has waited AGE_LIMIT cycles is old; one old request at a time holds
//   (round robin; progress, then other read, then write requests first). A progress holder
//   admits only itself, another read holder itself and progress requests, a write holder every
//   read request. Other requests pass a request at most AGE_LIMIT + NA - 1 times.
// Free: the free ports are arbitrated round robin into a one-entry free stage, which waits for
//   its write barrier (every write queued when it entered has been granted) before the slot
//   enters the free list, so a re-allocated slot never receives a stale write.
// Handshakes: alloc_ready and free_ready are the arbiter grants (they depend on valid).
// Status: sts_pool_free = free-list occupancy minus the slots of the running grant sequence.
`include "bnf_assert.vh"
module bnf_buf_pool #(
    parameter integer NA        = 9,
    parameter integer NF        = 11,
    parameter integer BUF_SLOTS = 128,
    parameter integer NWR       = 13,
    parameter integer PW        = 3,
    parameter integer AGE_LIMIT = 64,
    parameter integer PROG_MAX  = 3
) (
    // clock and reset
    input  wire                            clk,
    input  wire                            rst_n,
    // allocators
    input  wire [                  NA-1:0] alloc_valid,
    output wire [                  NA-1:0] alloc_ready,
    input  wire [                  NA-1:0] alloc_pool,
    input  wire [                NA*4-1:0] alloc_n,
    input  wire [                  NA-1:0] alloc_prog,
    output wire [                  NA-1:0] agnt_valid,
    output wire [   $clog2(BUF_SLOTS)-1:0] agnt_slot,
    // free ports
    input  wire [                  NF-1:0] free_valid,
    output wire [                  NF-1:0] free_ready,
    input  wire [NF*$clog2(BUF_SLOTS)-1:0] free_slot,
    // write FIFO occupancies and pops, for the free barrier
    input  wire [              NWR*PW-1:0] wr_pend,
    input  wire [                 NWR-1:0] wr_pop,
    // configuration and status
    input  wire [                     7:0] cfg_pool_read_min,
    output wire [     $clog2(BUF_SLOTS):0] sts_pool_free
);
  localparam integer SW = $clog2(BUF_SLOTS);
  localparam integer CW = SW + 1;
  localparam integer FW = 10;
  localparam [CW-1:0] SLOTS_C = BUF_SLOTS[CW-1:0];
  localparam [CW-1:0] CNT_ONE = 1;
  localparam [3:0] N_ONE = 4'd1;
  localparam [3:0] N_ZERO = 4'd0;
  localparam integer N_MAX = 8;
  localparam [FW-1:0] PROG_RES = PROG_MAX[FW-1:0];
  `BNF_ELAB_CHECK(g_chk_na, NA >= 2)
  `BNF_ELAB_CHECK(g_chk_nf, NF >= 2)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 8 && (1 << SW) == BUF_SLOTS && BUF_SLOTS <= 256)
  `BNF_ELAB_CHECK(g_chk_age, AGE_LIMIT >= 1 && AGE_LIMIT <= 255)
  // The reserve must cover the largest progress request and still let the largest other
  // request (8 slots) fit once every slot outside the reserve is free.
  `BNF_ELAB_CHECK(g_chk_prog, PROG_MAX >= 1 && PROG_MAX <= 8 && BUF_SLOTS >= PROG_MAX + N_MAX)
  localparam integer AW = 8;
  localparam [AW-1:0] AGE_OLD = AGE_LIMIT[AW-1:0];
  localparam [AW-1:0] AGE_ONE = 1;

  // Free list
  wire                  pl_fl_wr_valid;
  wire                  pl_fl_wr_ready;
  wire [        SW-1:0] pl_fl_wr_data;
  wire                  pl_fl_rd_valid;
  wire                  pl_fl_pop;
  wire [        SW-1:0] pl_fl_head;
  wire [        CW-1:0] pl_fl_count;
  // Initialization fill
  reg  [        CW-1:0] pl_init_q;
  wire                  pl_init_done;
  wire                  pl_init_push;
  // Aging and hold
  reg  [        AW-1:0] pl_age_q        [0:NA-1];
  reg  [        NA-1:0] pl_old;
  reg                   pl_hold_v_q;
  reg  [        NA-1:0] pl_hold_q;
  wire                  pl_hold_live;
  wire                  pl_hold_wr;
  wire                  pl_hold_pg;
  wire                  pl_hold_yield;
  wire [        NA-1:0] pl_hold_adm;
  wire [        NA-1:0] pl_pick_adm;
  wire                  pl_old_pg;
  wire                  pl_old_rd;
  wire                  pl_old_any;
  wire [        NA-1:0] pl_old_req;
  wire [        NA-1:0] pl_fit_mask;
  wire [        NA-1:0] pl_old_gnt;
  wire [$clog2(NA)-1:0] pl_old_idx;
  wire                  pl_hold_pick;
  wire                  pl_hold_done;
  // Allocation
  wire [        NA-1:0] pl_prog;
  wire [        FW-1:0] pl_cfg_min;
  wire [        FW-1:0] pl_fl_cnt;
  wire                  pl_fl_res;
  wire [        FW-1:0] pl_fl_avl;
  reg  [     NA*FW-1:0] pl_n_ext;
  reg  [     NA*FW-1:0] pl_need_wr;
  reg  [        NA-1:0] pl_fit_pg;
  reg  [        NA-1:0] pl_fit_rd;
  reg  [        NA-1:0] pl_fit_wr;
  reg  [        NA-1:0] pl_fit_raw;
  wire [        NA-1:0] pl_fit;
  wire [        NA-1:0] pl_al_gnt;
  wire [$clog2(NA)-1:0] pl_al_idx;
  wire                  pl_al_accept;
  reg  [           3:0] pl_rem_q;
  reg  [           3:0] pl_rem_nxt;
  reg  [$clog2(NA)-1:0] pl_owner_q;
  reg  [$clog2(NA)-1:0] pl_owner_sel;
  reg  [           3:0] pl_n_sel;
  reg  [        NA-1:0] pl_ag_valid_q;
  reg  [        SW-1:0] pl_ag_slot_q;
  reg  [        NA-1:0] pl_ag_valid_nxt;
  // Free stage
  wire [        NF-1:0] pl_fr_gnt;
  wire [$clog2(NF)-1:0] pl_fr_idx;
  wire                  pl_fr_any;
  reg                   pl_fs_valid_q;
  reg  [        SW-1:0] pl_fs_slot_q;
  wire                  pl_fs_push;
  wire                  pl_fs_accept;
  wire                  pl_fs_clear;
  reg  [        SW-1:0] pl_fr_slot_sel;

  // ---------------------------------------------------------------- initialization fill
  assign pl_init_done = (pl_init_q == SLOTS_C);
  assign pl_init_push = !pl_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_init_q <= {CW{1'b0}};
    end else if (pl_init_push) begin
      pl_init_q <= pl_init_q + CNT_ONE;
    end
  end

  // ---------------------------------------------------------------- free list
  assign pl_fl_wr_valid = pl_init_push || pl_fs_push;
  assign pl_fl_wr_data  = pl_init_push ? pl_init_q[SW-1:0] : pl_fs_slot_q;

  bnf_fifo_sync #(
      .WIDTH(SW),
      .DEPTH(BUF_SLOTS)
  ) u_free_list (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(pl_fl_wr_valid),
      .wr_ready(pl_fl_wr_ready),
      .wr_data (pl_fl_wr_data),
      .rd_valid(pl_fl_rd_valid),
      .rd_ready(pl_fl_pop),
      .rd_data (pl_fl_head),
      .count   (pl_fl_count)
  );

  // ---------------------------------------------------------------- allocation
  // Fit check per allocator against the registered occupancy (nobody else pops the list while
  // a grant sequence runs, and no sequence runs at acceptance). A request that is not a
  // progress request leaves PROG_MAX slots (the progress reserve); a write-pool request leaves
  // the read minimum on top of the reserve, so that staged programs, which need their dies,
  // never hold the slots that a first read holding one of those dies needs.
  // Timing: the reserve is taken off the registered occupancy (pl_fl_avl) in parallel with the
  // write-pool sum n + cfg_pool_read_min, so each fit is one compare after one add, and the
  // request's pool and progress flags only select among the compares.
  assign pl_prog    = alloc_prog & ~alloc_pool;
  assign pl_cfg_min = {{(FW - 8) {1'b0}}, cfg_pool_read_min};
  assign pl_fl_cnt  = {{(FW - CW) {1'b0}}, pl_fl_count};
  assign pl_fl_res  = (pl_fl_cnt >= PROG_RES);
  assign pl_fl_avl  = pl_fl_cnt - PROG_RES;

  integer a;
  always @* begin
    for (a = 0; a < NA; a = a + 1) begin
      pl_n_ext[a*FW+:FW] = {{(FW - 4) {1'b0}}, alloc_n[a*4+:4]};
      pl_need_wr[a*FW+:FW] = pl_n_ext[a*FW+:FW] + pl_cfg_min;
      pl_fit_pg[a] = (pl_fl_cnt >= pl_n_ext[a*FW+:FW]);
      pl_fit_rd[a] = pl_fl_res && (pl_fl_avl >= pl_n_ext[a*FW+:FW]);
      pl_fit_wr[a] = pl_fl_res && (pl_fl_avl >= pl_need_wr[a*FW+:FW]);
      pl_fit_raw[a] = alloc_valid[a]
          && (alloc_pool[a] ? pl_fit_wr[a] : (pl_prog[a] ? pl_fit_pg[a] : pl_fit_rd[a]));
    end
  end

  // Hold classes, highest first: progress, other read, write. A holder yields to an old
  // request of a higher class. A progress holder admits only itself; another read holder
  // admits itself and progress requests (a progress request is never held back by a request
  // that is not one); a write holder admits itself and every read request (reads go first,
  // and the read minimum keeps writes from taking their slots). In the cycle a holder is
  // picked no request of its class or a lower one is accepted, so the pick does not depend on
  // this cycle's acceptance.
  assign pl_hold_pg = |(pl_hold_q & pl_prog);
  assign pl_hold_wr = |(pl_hold_q & alloc_pool);
  assign pl_old_pg = |(pl_old & pl_prog);
  assign pl_old_rd = |(pl_old & ~alloc_pool);
  assign pl_old_any = |pl_old;
  assign pl_old_req    = pl_old_pg ? (pl_old & pl_prog) : (pl_old_rd ? (pl_old & ~alloc_pool)
      : pl_old);
  assign pl_hold_yield = pl_hold_wr ? pl_old_rd : (!pl_hold_pg && pl_old_pg);
  assign pl_hold_live = pl_hold_v_q && (|(alloc_valid & pl_hold_q)) && !pl_hold_yield;
  assign pl_hold_adm = pl_hold_pg ? {NA{1'b0}} : (pl_hold_wr ? ~alloc_pool : pl_prog);
  assign pl_pick_adm = pl_old_pg ? {NA{1'b0}} : (pl_old_rd ? pl_prog : ~alloc_pool);
  assign pl_fit_mask   = pl_hold_live ? (pl_hold_q | pl_hold_adm)
      : (pl_old_any ? pl_pick_adm : {NA{1'b1}});
  assign pl_fit = pl_fit_raw & pl_fit_mask;

  // ---------------------------------------------------------------- aging
  // Wait counters: cycles a request has been presented and not accepted (saturating).
  genvar g;
  generate
    for (g = 0; g < NA; g = g + 1) begin : g_age
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pl_age_q[g] <= {AW{1'b0}};
        end else if (!alloc_valid[g] || alloc_ready[g]) begin
          pl_age_q[g] <= {AW{1'b0}};
        end else if (pl_age_q[g] != AGE_OLD) begin
          pl_age_q[g] <= pl_age_q[g] + AGE_ONE;
        end
      end

      always @* begin
        pl_old[g] = alloc_valid[g] && (pl_age_q[g] == AGE_OLD);
      end
    end
  endgenerate

  // A holder is picked (round robin over the old requests) when no hold is live; the hold ends
  // when its request is accepted.
  assign pl_hold_pick = !pl_hold_live && pl_old_any;
  assign pl_hold_done = pl_hold_live && pl_al_accept;

  bnf_arb_rr #(
      .N(NA)
  ) u_arb_old (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pl_old_req),
      .gnt    (pl_old_gnt),
      .gnt_idx(pl_old_idx),
      .adv    (pl_hold_pick)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_hold_v_q <= 1'b0;
      pl_hold_q   <= {NA{1'b0}};
    end else if (pl_hold_pick) begin
      pl_hold_v_q <= 1'b1;
      pl_hold_q   <= pl_old_gnt;
    end else if (pl_hold_done || !pl_hold_live) begin
      pl_hold_v_q <= 1'b0;
      pl_hold_q   <= {NA{1'b0}};
    end
  end

  bnf_arb_rr #(
      .N(NA)
  ) u_arb_alloc (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (pl_fit),
      .gnt    (pl_al_gnt),
      .gnt_idx(pl_al_idx),
      .adv    (pl_al_accept)
  );

  assign pl_al_accept = pl_init_done && (pl_rem_q == N_ZERO) && (|pl_fit);
  assign alloc_ready  = pl_al_gnt & {NA{pl_al_accept}};

  integer b;
  always @* begin
    pl_n_sel = N_ZERO;
    for (b = 0; b < NA; b = b + 1) begin
      pl_n_sel = pl_n_sel | (alloc_n[b*4+:4] & {4{pl_al_gnt[b]}});
    end
  end

  // Grant sequence: the first pop in the acceptance cycle, then one per cycle.
  assign pl_fl_pop = pl_al_accept || (pl_rem_q != N_ZERO);

  always @* begin
    if (pl_al_accept) begin
      pl_rem_nxt = pl_n_sel - N_ONE;
    end else if (pl_rem_q != N_ZERO) begin
      pl_rem_nxt = pl_rem_q - N_ONE;
    end else begin
      pl_rem_nxt = pl_rem_q;
    end
  end

  always @* begin
    pl_owner_sel = pl_al_accept ? pl_al_idx : pl_owner_q;
  end

  integer c;
  always @* begin
    for (c = 0; c < NA; c = c + 1) begin
      pl_ag_valid_nxt[c] = pl_fl_pop && (pl_owner_sel == c[$clog2(NA)-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_rem_q      <= N_ZERO;
      pl_owner_q    <= {$clog2(NA) {1'b0}};
      pl_ag_valid_q <= {NA{1'b0}};
    end else begin
      pl_rem_q      <= pl_rem_nxt;
      pl_owner_q    <= pl_owner_sel;
      pl_ag_valid_q <= pl_ag_valid_nxt;
    end
  end

  always @(posedge clk) begin
    if (pl_fl_pop) begin
      pl_ag_slot_q <= pl_fl_head;
    end
  end

  assign agnt_valid = pl_ag_valid_q;
  assign agnt_slot  = pl_ag_slot_q;

  // ---------------------------------------------------------------- free stage
  bnf_arb_rr #(
      .N(NF)
  ) u_arb_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (free_valid),
      .gnt    (pl_fr_gnt),
      .gnt_idx(pl_fr_idx),
      .adv    (pl_fs_accept)
  );

  assign pl_fr_any    = |free_valid;
  assign pl_fs_push   = pl_fs_valid_q && pl_fs_clear;
  assign pl_fs_accept = pl_init_done && pl_fr_any && (!pl_fs_valid_q || pl_fs_push);
  assign free_ready   = pl_fr_gnt & {NF{pl_fs_accept}};

  integer d;
  always @* begin
    pl_fr_slot_sel = {SW{1'b0}};
    for (d = 0; d < NF; d = d + 1) begin
      pl_fr_slot_sel = pl_fr_slot_sel | (free_slot[d*SW+:SW] & {SW{pl_fr_gnt[d]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_fs_valid_q <= 1'b0;
    end else if (pl_fs_accept) begin
      pl_fs_valid_q <= 1'b1;
    end else if (pl_fs_push) begin
      pl_fs_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pl_fs_accept) begin
      pl_fs_slot_q <= pl_fr_slot_sel;
    end
  end

  bnf_buf_barrier #(
      .NWR(NWR),
      .PW (PW)
  ) u_barrier (
      .clk    (clk),
      .rst_n  (rst_n),
      .load   (pl_fs_accept),
      .wr_pend(wr_pend),
      .wr_pop (wr_pop),
      .clear  (pl_fs_clear)
  );

  // Free-list flags that only the checker uses: the list is never pushed full nor popped empty.
  wire pl_unused;
  assign pl_unused = ^{pl_fl_wr_ready, pl_fl_rd_valid, pl_fr_idx, pl_old_idx};

  assign sts_pool_free = pl_fl_count - {{(CW - 4) {1'b0}}, pl_rem_q};

endmodule
