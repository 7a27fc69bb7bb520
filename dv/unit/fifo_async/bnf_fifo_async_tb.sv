// bnf_fifo_async_tb: top of the asynchronous FIFO unit test.
//
// Two free-running clocks with half periods, jitter and start offset from plusargs
// (+wr_half_ps, +rd_half_ps, +jitter_ps, all even so every edge falls on an even picosecond),
// both domain resets from one system reset through bnf_rst_sync, the FIFO with its bound
// checker, and the test class. +name names the run in the result line. A watchdog on simulated
// time fails a hung run.

module bnf_fifo_async_tb #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
);

  logic wr_clk;
  logic rd_clk;
  logic wr_rst_n;
  logic rd_rst_n;
  int unsigned wr_half_ps;
  int unsigned rd_half_ps;
  int unsigned jitter_ps;
  string name;

  bnf_fifo_async_ctl_if ctl_if ();
  bnf_fifo_async_wr_if #(
      .WIDTH(WIDTH)
  ) wr_if (
      .clk  (wr_clk),
      .rst_n(wr_rst_n)
  );
  bnf_fifo_async_rd_if #(
      .WIDTH(WIDTH)
  ) rd_if (
      .clk  (rd_clk),
      .rst_n(rd_rst_n)
  );

  // The system reset falls just after time zero, so that every asynchronous reset sees an edge.
  initial begin
    ctl_if.sys_rst_n = 1'b1;
    #1 ctl_if.sys_rst_n = 1'b0;
    if (!$value$plusargs("wr_half_ps=%d", wr_half_ps)) wr_half_ps = 1000;
    if (!$value$plusargs("rd_half_ps=%d", rd_half_ps)) rd_half_ps = 2500;
    if (!$value$plusargs("jitter_ps=%d", jitter_ps)) jitter_ps = 0;
    if (!$value$plusargs("name=%s", name)) name = "fifo_async";
  end

  // Half period with jitter: nominal plus an even offset in [-jitter_ps, +jitter_ps].
  function automatic int unsigned half_period(int unsigned nominal);
    int offset;
    offset = 2 * int'($urandom_range(jitter_ps)) - int'(jitter_ps);
    return $unsigned(int'(nominal) + offset);
  endfunction

  initial begin
    wr_clk = 1'b0;
    #(2 * $urandom_range(500));
    forever begin
      #(half_period(wr_half_ps));
      wr_clk = ~wr_clk;
    end
  end

  initial begin
    rd_clk = 1'b0;
    #(2 * $urandom_range(500));
    forever begin
      #(half_period(rd_half_ps));
      rd_clk = ~rd_clk;
    end
  end

  bnf_rst_sync u_wr_rst_sync (
      .clk      (wr_clk),
      .rst_n_in (ctl_if.sys_rst_n),
      .test_mode(1'b0),
      .rst_n_out(wr_rst_n)
  );

  bnf_rst_sync u_rd_rst_sync (
      .clk      (rd_clk),
      .rst_n_in (ctl_if.sys_rst_n),
      .test_mode(1'b0),
      .rst_n_out(rd_rst_n)
  );

  bnf_fifo_async #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_if.valid),
      .wr_ready(wr_if.ready),
      .wr_data (wr_if.data),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_if.valid),
      .rd_ready(rd_if.ready),
      .rd_data (rd_if.data)
  );

  bnf_fifo_async_test #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) test;

  initial begin
    bit passed;
    #2;
    test = new(wr_if, rd_if, ctl_if, 2 * ((wr_half_ps > rd_half_ps) ? wr_half_ps : rd_half_ps));
    test.run(passed);
    if (passed && bnf_chk_pkg::chk_errors != 0) begin
      passed = 1'b0;
      test.fail_reason = bnf_chk_pkg::chk_first_msg;
    end
    $display("%s: W=%0d DEPTH=%0d: %0d words, %0d discarded by reset,", name, WIDTH, DEPTH,
             test.sb.taken, test.sb.discarded);
    $display("%s: full %0d cycles, empty %0d cycles, throughput %0.3f words per slow cycle", name,
             test.writer.full_cycles, test.reader.empty_cycles, test.throughput);
    $display("MEASURE %s throughput %0.3f words per cycle of the slower clock", name,
             test.throughput);
    if (passed) begin
      $display("TEST PASSED: %s", name);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", name, test.fail_reason);
      $fatal(1);
    end
  end

  // Stop at the first checker or scoreboard error.
  initial begin
    #2;
    forever begin
      @(posedge wr_clk);
      if (bnf_chk_pkg::chk_errors != 0) begin
        $display("TEST FAILED: %s: %s", name, bnf_chk_pkg::chk_first_msg);
        $fatal(1);
      end
      if (test != null && test.sb.errors != 0) begin
        $display("TEST FAILED: %s: %s", name, test.sb.first_error);
        $fatal(1);
      end
    end
  end

  // Watchdog on simulated time (a hang in any phase).
  initial begin
    #(64'd2_000_000_000);
    $display("TEST FAILED: %s: watchdog expired", name);
    $fatal(1);
  end

endmodule
