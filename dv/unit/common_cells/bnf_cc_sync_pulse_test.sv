// bnf_cc_sync_pulse_test: bnf_sync_pulse (and the bnf_sync_bit inside it) between the test
// clock and an unrelated destination clock of 3.702 ns with jitter, in both directions of the
// ratio. Source pulses at random spacing of at least STAGES + 3 destination cycles; every pulse
// must arrive once, within STAGES + 3 destination cycles, and none may appear otherwise.
module bnf_cc_sync_pulse_test #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic start
);

  localparam int PULSES = 600;

  logic rst_n;
  logic slow_clk;
  logic fast_pulse;
  logic fast_to_slow;
  logic slow_pulse;
  logic slow_to_fast;
  int unsigned sent_fs = 0;
  int unsigned got_fs = 0;
  int unsigned sent_sf = 0;
  int unsigned got_sf = 0;

  initial begin
    slow_clk = 1'b0;
    forever begin
      #(1850 + 2 * $urandom_range(20) - 20);
      slow_clk = ~slow_clk;
    end
  end

  // Fast to slow: source is the test clock.
  bnf_sync_pulse #(
      .STAGES(STAGES)
  ) u_fast_to_slow (
      .src_clk  (clk),
      .src_rst_n(rst_n),
      .src_pulse(fast_pulse),
      .dst_clk  (slow_clk),
      .dst_rst_n(rst_n),
      .dst_pulse(fast_to_slow)
  );

  // Slow to fast.
  bnf_sync_pulse #(
      .STAGES(STAGES)
  ) u_slow_to_fast (
      .src_clk  (slow_clk),
      .src_rst_n(rst_n),
      .src_pulse(slow_pulse),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(slow_to_fast)
  );

  always @(posedge slow_clk) if (rst_n && fast_to_slow) got_fs++;
  always @(posedge clk) if (rst_n && slow_to_fast) got_sf++;

  // Pulses arrive in order, so each delivery must follow its send within the bound.
  task automatic send_fast();
    int unsigned got_before = got_fs;
    fast_pulse = 1'b1;
    @(negedge clk);
    fast_pulse = 1'b0;
    sent_fs++;
    repeat (STAGES + 3) @(negedge slow_clk);
    if (got_fs != got_before + 1) begin
      bnf_cc_result::fail($sformatf(
                          "fast to slow pulse %0d: %0d arrived", sent_fs, got_fs - got_before));
    end
  endtask

  task automatic send_slow();
    int unsigned got_before = got_sf;
    @(negedge slow_clk);
    slow_pulse = 1'b1;
    @(negedge slow_clk);
    slow_pulse = 1'b0;
    sent_sf++;
    repeat (STAGES + 3) @(negedge clk);
    if (got_sf != got_before + 1) begin
      bnf_cc_result::fail($sformatf(
                          "slow to fast pulse %0d: %0d arrived", sent_sf, got_sf - got_before));
    end
    repeat ($urandom_range(3)) @(negedge slow_clk);
  endtask

  initial begin
    rst_n      = 1'b1;
    fast_pulse = 1'b0;
    slow_pulse = 1'b0;
    wait (start);
    #1 rst_n = 1'b0;
    repeat (4) @(negedge slow_clk);
    rst_n = 1'b1;
    repeat (4) @(negedge slow_clk);
    fork
      begin
        for (int p = 0; p < PULSES; p++) begin
          @(negedge clk);
          send_fast();
          repeat ($urandom_range(5)) @(negedge clk);
        end
      end
      begin
        for (int p = 0; p < PULSES; p++) begin
          send_slow();
        end
      end
    join
    repeat (10) @(negedge slow_clk);
    if (got_fs != sent_fs || got_sf != sent_sf) begin
      bnf_cc_result::fail(
          $sformatf(
          "fast to slow %0d of %0d, slow to fast %0d of %0d", got_fs, sent_fs, got_sf, sent_sf));
    end
    $display("sync_pulse_s%0d: %0d pulses each way", STAGES, PULSES);
    bnf_cc_result::finish($sformatf("sync_pulse_s%0d", STAGES));
  end

endmodule
