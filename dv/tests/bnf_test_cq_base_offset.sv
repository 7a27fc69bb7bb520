// cq_base_offset: a completion-ring base with low bits set; the entries go to the aligned base.
//
// Queue manager, "Completion writer": an entry goes to cq_base + 16 * tail with the base's low
// four bits ignored. The completion ring has CQ_ENTRIES entries at the firmware's 16-byte
// aligned base, where the firmware polls for entries. After one program, CQ_BASE_LO is written
// with that base plus each offset of OFFS in turn (the ring idle between rewrites), and each
// time READS reads of the programmed page follow, so the ring wraps twice with entries written
// under every offset, the 64-bit port's words 2-3 at entry + 8 included. Every completion must
// arrive at the aligned ring (the scoreboard matches each entry, its ring slot and its data with
// the reference model) and the completion writer's checker must accept every entry write inside
// the aligned ring.
class bnf_test_cq_base_offset extends bnf_test_base;

  localparam int CQ_ENTRIES = 5;
  localparam int OFFS[3] = '{15, 8, 1};
  localparam int READS = 3;

  function new(bnf_env env);
    super.new("cq_base_offset", env);
  endfunction

  virtual task body();
    bnf_desc p;
    int die;
    int row;
    int n_rd;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.fw.cq_size = CQ_ENTRIES;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    if (env.fw.cq_base[3:0] != 4'h0) begin
      fail($sformatf("the firmware's completion ring %h is not 16-byte aligned", env.fw.cq_base));
      return;
    end
    die = env.rng.range(0, NUM_DIES - 1);
    row = env.make_row(env.rng.range(0, 4095), env.rng.range(0, 255));
    p   = env.new_program(RING_HOST_WR, die, row);
    run_one(p);
    if (failed()) return;
    n_rd = 0;
    foreach (OFFS[k]) begin
      logic [31:0] lo;
      lo = env.fw.cq_base[31:0] + 32'(OFFS[k]);
      env.fw.wr(R_CQ_BASE_LO, lo);
      bnf_report::info(1, name, $sformatf("CQ_BASE_LO %08h, ring at %h", lo, env.fw.cq_base));
      for (int i = 0; i < READS; i++) begin
        bnf_desc r;
        r = env.new_read(RING_HOST_RD, die, row, (i == 2) ? 1 : 0, (i == 1) ? 2 : 1);
        env.submit(r);
        n_rd += r.cw_count;
      end
      wait_all(400_000);
      if (failed()) return;
    end
    if (env.sb.n_cpl != 1 + READS * $size(OFFS))
      fail($sformatf("%0d completions checked, expected %0d", env.sb.n_cpl, 1 + READS * $size(OFFS)
           ));
    if (env.sb.n_sectors_checked != n_rd)
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d", env.sb.n_sectors_checked, n_rd));
  endtask

endclass
