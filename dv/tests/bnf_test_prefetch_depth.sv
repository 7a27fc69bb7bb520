// prefetch_depth: each ring holds at most PREFETCH fetched descriptors that have no tag yet.
//
// Long erases on ring 3 hold every tag the ring may take (NUM_TAGS less ring 0's reserve,
// Queue manager "Tag allocation and decode"), then more descriptors are posted on all four rings
// than can get a tag. With no tag free, a ring's fetched-but-unissued descriptors are counted from
// the AXI read bursts observed on its fetch ID (Queue manager, "Ring fetch": ID = ring, 512 /
// AXI_DW beats per descriptor). Expected once the fetch has settled: ring 3 fetched NUM_TAGS -
// reserve + PREFETCH, rings 1 and 2 (no reserve, so no tag) PREFETCH, ring 0 its reserve +
// PREFETCH; SQ_HEAD of each ring (the next slot the block will fetch) equals that count. Then every
// command completes with its predicted status and data.
class bnf_test_prefetch_depth extends bnf_test_base;

  localparam int BEATS_PER_DESC = 512 / AXI_DW;
  localparam int RESV0 = NUM_TAGS / 8;
  localparam int T_BERS = 12000;

  int fetched[NUM_RINGS];
  bit mon_on;

  function new(bnf_env env);
    super.new("prefetch_depth", env);
  endfunction

  task ar_monitor();
    forever begin
      @(env.axi_vif.cb);
      if (mon_on && env.axi_vif.cb.arvalid === 1'b1 && env.axi_vif.arready === 1'b1) begin
        int id;
        id = int'(env.axi_vif.cb.arid);
        if (id < NUM_RINGS) begin
          if ((int'(env.axi_vif.cb.arlen) + 1) % BEATS_PER_DESC != 0)
            fail($sformatf(
                 "descriptor burst of ring %0d with %0d beats", id, int'(env.axi_vif.cb.arlen) + 1
                 ));
          fetched[id] += (int'(env.axi_vif.cb.arlen) + 1) / BEATS_PER_DESC;
        end
      end
    end
  endtask

  virtual task body();
    int n_rd_dies;
    int exp[NUM_RINGS];
    int n_post[NUM_RINGS];
    logic [31:0] v;
    bnf_desc d;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.fw.cw_per_page = 2;
    // The erases must hold their dies while the reads queue behind them, so the reads may not
    // suspend them (SCHED_CTRL susp_en off; the suspend tests cover suspend).
    env.fw.susp_en = 1'b0;
    init_env();
    if (failed()) return;
    n_rd_dies = (NUM_DIES < 4) ? NUM_DIES : 4;
    for (int k = 0; k < n_rd_dies; k++) begin
      d = env.new_program(RING_HOST_WR, k, env.make_row(10, 0));
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    foreach (fetched[r]) fetched[r] = 0;
    mon_on = 1'b1;
    fork
      ar_monitor();
    join_none
    env.set_array_times(400, 1500, T_BERS);
    exp[RING_MAINT] = NUM_TAGS - RESV0 + PREFETCH;
    exp[RING_HOST_WR] = PREFETCH;
    exp[RING_BG] = PREFETCH;
    exp[RING_HOST_RD] = RESV0 + PREFETCH;
    n_post[RING_MAINT] = exp[RING_MAINT] + 3;
    for (int i = 0; i < n_post[RING_MAINT]; i++) begin
      d = env.new_erase(RING_MAINT, i % NUM_DIES, env.make_row(100 + 2 * (i / NUM_DIES), 0));
      env.submit(d);
    end
    env.wait_cycles(3000);
    n_post[RING_HOST_WR] = exp[RING_HOST_WR] + 2;
    for (int i = 0; i < n_post[RING_HOST_WR]; i++) begin
      d = env.new_program(RING_HOST_WR, i % NUM_DIES, env.make_row(60 + 2 * (i / NUM_DIES), 0));
      env.submit(d);
    end
    n_post[RING_BG] = exp[RING_BG] + 2;
    for (int i = 0; i < n_post[RING_BG]; i++) begin
      d = env.new_read(RING_BG, i % n_rd_dies, env.make_row(10, 0), i % 2, 1);
      env.submit(d);
    end
    n_post[RING_HOST_RD] = exp[RING_HOST_RD] + 2;
    for (int i = 0; i < n_post[RING_HOST_RD]; i++) begin
      d = env.new_read(RING_HOST_RD, i % n_rd_dies, env.make_row(10, 0), (i + 1) % 2, 1);
      env.submit(d);
    end
    env.wait_cycles(12_000);
    if (env.sb.n_cpl != n_rd_dies)
      fail($sformatf(
           "%0d commands completed before the measurement; the erases were too short",
           env.sb.n_cpl - n_rd_dies
           ));
    for (int r = 0; r < NUM_RINGS; r++) begin
      env.fw.rd(env.fw.sq_reg(r, SQ_HEAD), v);
      bnf_report::info(
          1, name, $sformatf(
          "ring %0d: %0d posted, %0d fetched, SQ_HEAD %0d", r, n_post[r], fetched[r], v[15:0]));
      if (fetched[r] != exp[r])
        fail($sformatf(
             "ring %0d: %0d descriptors fetched, expected %0d (PREFETCH %0d)",
             r,
             fetched[r],
             exp[r],
             PREFETCH
             ));
      if (int'(v[15:0]) != (exp[r] + (r == RING_HOST_WR ? n_rd_dies : 0)) % env.fw.sq_size[r])
        fail($sformatf(
             "ring %0d: SQ_HEAD %0d, expected %0d",
             r,
             v[15:0],
             (exp[r] + (r == RING_HOST_WR ? n_rd_dies : 0)) % env.fw.sq_size[r]
             ));
    end
    wait_all(3_000_000);
    if (failed()) return;
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (fetched[r] != n_post[r])
        fail($sformatf(
             "ring %0d: %0d descriptors fetched in all, %0d posted", r, fetched[r], n_post[r]));
    end
  endtask

endclass
