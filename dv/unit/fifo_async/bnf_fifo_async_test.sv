// bnf_fifo_async_test: the asynchronous FIFO test.
//
// Phases: (1) a fast writer and a slow reader fill the FIFO; (2) a slow writer and a fast reader
// keep it near empty; (3) mixed stalls with three resets of both sides while words are held,
// each followed by more traffic; (4) no stalls, to measure the throughput in words per cycle of
// the slower clock. After each phase all words must have come out in order. Passes when the
// scoreboard and the bound checkers saw no error, the FIFO was seen full and empty and held DEPTH
// words, every reset discarded held words, and (for DEPTH >= 16) the throughput is at least 0.95
// words per slower-clock cycle.
class bnf_fifo_async_test #(
    int WIDTH = 8,
    int DEPTH = 4
);
  virtual bnf_fifo_async_wr_if #(WIDTH) wr_vif;
  virtual bnf_fifo_async_rd_if #(WIDTH) rd_vif;
  virtual bnf_fifo_async_ctl_if ctl_vif;
  bnf_fifo_async_scoreboard #(WIDTH) sb;
  bnf_fifo_async_writer #(WIDTH) writer;
  bnf_fifo_async_reader #(WIDTH) reader;
  int unsigned slow_period_ps;
  real throughput;
  string fail_reason;

  localparam int unsigned IDLE_LIMIT = 200000;
  localparam int unsigned RESETS = 3;
  localparam real MIN_THROUGHPUT = 0.95;

  function new(virtual bnf_fifo_async_wr_if #(WIDTH) wr_vif,
               virtual bnf_fifo_async_rd_if #(WIDTH) rd_vif, virtual bnf_fifo_async_ctl_if ctl_vif,
               int unsigned slow_period_ps);
    this.wr_vif         = wr_vif;
    this.rd_vif         = rd_vif;
    this.ctl_vif        = ctl_vif;
    this.slow_period_ps = slow_period_ps;
    sb                  = new(DEPTH);
    writer              = new(wr_vif, sb);
    reader              = new(rd_vif, sb);
    throughput          = 0.0;
    fail_reason         = "";
  endfunction

  // Wait until every word offered has been taken; false on a hang.
  task automatic wait_drained(output bit ok);
    int unsigned cycles = 0;
    ok = 1'b0;
    while (cycles < IDLE_LIMIT) begin
      @(posedge wr_vif.clk);
      if (writer.to_send == 0 && !wr_vif.valid && sb.held() == 0) begin
        ok = 1'b1;
        return;
      end
      cycles++;
    end
  endtask

  // Reset both domains from the system reset. Clock edges fall on even picoseconds, so the
  // reset changes on odd ones and never meets an edge.
  task automatic pulse_reset(int unsigned hold_ps);
    @(posedge wr_vif.clk);
    #(2 * $urandom_range(200) + 1);
    ctl_vif.sys_rst_n = 1'b0;
    sb.reset_both();
    #(hold_ps + 2 * $urandom_range(200));
    ctl_vif.sys_rst_n = 1'b1;
  endtask

  task automatic run_phase(string name, int unsigned wr_stall, int unsigned rd_stall,
                           longint unsigned words, output bit ok);
    writer.stall_pct = wr_stall;
    reader.stall_pct = rd_stall;
    writer.to_send   = words;
    wait_drained(ok);
    if (!ok) begin
      fail_reason = $sformatf("phase %s did not drain (%0d words held)", name, sb.held());
    end
  endtask

  task automatic run(output bit passed);
    bit ok;
    longint unsigned taken_start;
    longint unsigned discarded_before;
    passed = 1'b0;

    fork
      writer.run();
      reader.run();
    join_none
    #(10 * slow_period_ps + 1);
    ctl_vif.sys_rst_n = 1'b1;
    repeat (10) @(posedge rd_vif.clk);

    run_phase("fill", 5, 70, 3000, ok);
    if (!ok) return;
    run_phase("near-empty", 70, 5, 3000, ok);
    if (!ok) return;

    // Mixed traffic with a reset of both sides while words are held, three times. Before each
    // reset the reader slows down until at least two words are held.
    writer.stall_pct = 30;
    for (int r = 0; r < RESETS; r++) begin
      longint unsigned accepted_start = sb.accepted;
      discarded_before = sb.discarded;
      reader.stall_pct = 30;
      writer.to_send += 2000;
      while (sb.accepted < accepted_start + 500 + $urandom_range(
          500
      )) begin
        @(posedge wr_vif.clk);
      end
      reader.stall_pct = 90;
      while (sb.held() < 2) begin
        @(posedge wr_vif.clk);
      end
      pulse_reset((5 + $urandom_range(20)) * slow_period_ps);
      if (sb.discarded == discarded_before) begin
        fail_reason = $sformatf("reset %0d in mid-traffic found the FIFO empty", r);
        return;
      end
    end
    reader.stall_pct = 30;
    wait_drained(ok);
    if (!ok) begin
      fail_reason = $sformatf("traffic after reset did not drain (%0d words held)", sb.held());
      return;
    end

    // Throughput without stalls, measured over the middle of a long burst.
    writer.stall_pct = 0;
    reader.stall_pct = 0;
    writer.to_send   = 4000;
    repeat (200) @(posedge wr_vif.clk);
    taken_start = reader.taken;
    #(1000 * slow_period_ps);
    throughput = real'(reader.taken - taken_start) / 1000.0;
    wait_drained(ok);
    if (!ok) begin
      fail_reason = "throughput phase did not drain";
      return;
    end

    if (sb.errors != 0) begin
      fail_reason = sb.first_error;
    end else if (sb.accepted != sb.taken + sb.discarded) begin
      fail_reason =
          $sformatf("%0d accepted, %0d taken, %0d discarded", sb.accepted, sb.taken, sb.discarded);
    end else if (writer.full_cycles == 0) begin
      fail_reason = "the FIFO was never full";
    end else if (reader.empty_cycles == 0) begin
      fail_reason = "the FIFO was never empty";
    end else if (sb.max_held != DEPTH) begin
      fail_reason = $sformatf("at most %0d words held, DEPTH is %0d", sb.max_held, DEPTH);
    end else if (DEPTH >= 16 && throughput < MIN_THROUGHPUT) begin
      fail_reason = $sformatf("throughput %0.3f words per slow cycle, below %0.2f", throughput,
                              MIN_THROUGHPUT);
    end else begin
      passed = 1'b1;
    end
  endtask
endclass
