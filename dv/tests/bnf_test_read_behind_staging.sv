// read_behind_staging: a host read with a reserved tag is taken in and issued at once while
// programs wait for their host data.
//
// Rules: the requirements keep host reads short and bounded while programs share the block;
// Architecture, "Flow control": each ring has a tag reserve so host reads always find a tag;
// Queue manager, "Dispatch": the staging window holds back only rings whose oldest descriptor
// is a program, so that reads do not wait behind programs whose staging waits. Set-up: CW_PER_PAGE 2, an AXI memory without backpressure with
// a fixed 8-cycle latency, a page programmed on die 0. Control: a host read of that page with no
// other traffic. Then NUM_TAGS programs go to the host-write ring, to the dies of every channel
// but channel 0 (so no transfer holds die 0's channel), with their host data and metadata (the
// DMA's AXI reads) answered SLOW_LAT cycles late; the host-read ring keeps its reset reserve of
// NUM_TAGS / 8 tags, and the programs take the others as the staging window lets them in.
// After WAIT_PROG cycles, with the window full and more programs behind it at enterprise-8ch,
// one host read of the page on the idle die 0 is submitted.
// The bound, from the descriptor fetch (the AXI beat carrying the descriptor's last byte) to
// the page read's confirm (30h) on die 0's bus: BOUND core cycles, the requirements' 600
// cycles from fetch to a suspend on the bus (the same intake, scheduling and FIFO crossing that
// an idle die's page read takes) plus 200 for the command and five address cycles of the page
// read and one descriptor of another ring in the intake ahead of it (Queue manager, "Latency
// and throughput": a descriptor every 3 + 256 / AXI_DW cycles). Both reads must meet it and
// complete with their data (scoreboard); the figures print as MEASURE lines. Then the late data
// arrives and every program completes with its page checked.
// At boot-2ch the host-read ring's reserve leaves the programs 7 tags, fewer than the staging
// window's 8 jobs: the input cannot arise there, and the test checks the bound with the 7.
class bnf_test_read_behind_staging extends bnf_test_suspend_base;

  localparam int BOUND = 800;
  localparam int SLOW_LAT = 20_000;
  localparam int WAIT_PROG = 3_000;
  localparam longint unsigned HOST_DATA_LO = 64'h0000_2000_0000;
  localparam longint unsigned HOST_DATA_HI = 64'h0000_3800_0000;

  int row;

  function new(bnf_env env);
    super.new("read_behind_staging", env);
  endfunction

  // The first page-read confirm on die 0 after t; 0 when none.
  function realtime first_read_cmd(realtime t);
    foreach (env.dies[0].read_cmd_t[i])
    if (env.dies[0].read_cmd_t[i] > t && env.dies[0].read_cmd_row[i] == row)
      return env.dies[0].read_cmd_t[i];
    return 0;
  endfunction

  // Submits a host read of the page on die 0 and checks that its page read reaches the bus
  // within BOUND cycles of its descriptor fetch (failing at that bound, not later).
  task timed_read(string what, output bnf_desc r);
    realtime t0;
    realtime t_fetch;
    realtime t_cmd;
    int n;
    t0 = $realtime;
    r  = env.new_read(RING_HOST_RD, 0, row, 0, 2);
    env.submit(r);
    t_fetch = 0;
    for (n = 0; n < BOUND && t_fetch == 0; n += 4) begin
      env.wait_cycles(4);
      t_fetch = fetch_time(r, t0);
    end
    if (t_fetch == 0) begin
      fail($sformatf("%s: descriptor not fetched within %0d cycles of its doorbell", what, BOUND));
      return;
    end
    t_cmd = 0;
    while (t_cmd == 0 && int'(($realtime - t_fetch) / CLK_PERIOD_NS) <= BOUND + 4) begin
      env.wait_cycles(4);
      t_cmd = first_read_cmd(t0);
    end
    if (t_cmd == 0) begin
      $display("MEASURE read_behind_staging %s: fetch to page read > %0d cycles", what, BOUND);
      fail($sformatf(
           "%s: host read of idle die 0 not on the bus within %0d cycles of its fetch (%s)",
           what,
           BOUND,
           "not taken in, or not issued"
           ));
      return;
    end
    n = int'((t_cmd - t_fetch) / CLK_PERIOD_NS);
    $display("MEASURE read_behind_staging %s: fetch to page read %0d cycles (bound %0d)", what, n,
             BOUND);
    if (n > BOUND)
      fail($sformatf("%s: fetch to page read %0d cycles, above the bound of %0d", what, n, BOUND));
  endtask

  virtual task body();
    bnf_desc r;
    bnf_desc progs[$];
    int n_prog;
    int n_die;
    bit ok;
    env.set_array_times(1000, 3000, 3000);
    env.err.mode = ERR_ZERO;
    env.mem.set_fixed_timing(8, 8);
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    start_mon();
    row = env.make_row(60, 1);
    run_one(env.new_program(RING_HOST_WR, 0, row));
    if (failed()) return;
    env.wait_cycles(1000);
    // Control: no other traffic.
    timed_read("idle block", r);
    if (failed()) return;
    env.wait_cid(r.cid, 200_000, ok);
    if (!ok) begin
      fail($sformatf("no completion for the control read %s", r.sprint()));
      return;
    end
    // Programs with late host data, to every channel but channel 0.
    env.mem.rd_slow_lo = HOST_DATA_LO;
    env.mem.rd_slow_hi = HOST_DATA_HI;
    env.mem.rd_slow_lat = SLOW_LAT;
    n_prog = NUM_TAGS;
    n_die = NUM_DIES - DIES_PER_CH;
    for (int i = 0; i < n_prog; i++) begin
      bnf_desc p;
      int die;
      die = DIES_PER_CH + i % n_die;
      p   = env.new_program(RING_HOST_WR, die, env.make_row(70 + 2 * (i / n_die), 0));
      env.submit(p);
      progs.push_back(p);
    end
    env.wait_cycles(WAIT_PROG);
    timed_read($sformatf("%0d programs waiting for host data", n_prog), r);
    if (failed()) return;
    env.wait_cid(r.cid, 200_000, ok);
    if (!ok) begin
      fail($sformatf("no completion for the read %s", r.sprint()));
      return;
    end
    // The host data already requested arrives SLOW_LAT after its request; later requests are
    // answered at once.
    env.mem.rd_slow_lat = 0;
    wait_all(SLOW_LAT + 600_000);
  endtask

endclass
