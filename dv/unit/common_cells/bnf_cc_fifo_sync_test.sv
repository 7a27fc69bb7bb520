// bnf_cc_fifo_sync_test: bnf_fifo_sync against a reference queue.
//
// A source that holds wr_valid and wr_data until wr_ready and a sink with random rd_ready, in
// phases that fill and drain the FIFO; rd_data, rd_valid, wr_ready and count are compared with
// the queue every cycle, and the FIFO must have been seen full and empty.
module bnf_cc_fifo_sync_test #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 6000;

  logic                   rst_n;
  logic                   wr_valid;
  logic                   wr_ready;
  logic [      WIDTH-1:0] wr_data;
  logic                   rd_valid;
  logic                   rd_ready;
  logic [      WIDTH-1:0] rd_data;
  logic [$clog2(DEPTH):0] count;
  logic [      WIDTH-1:0] model_q  [$];

  bnf_fifo_sync #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .count   (count)
  );

  initial begin
    static int full_seen = 0;
    static int empty_seen = 0;
    static int moved = 0;
    static bit pushed = 1'b0;
    rst_n    = 1'b1;
    wr_valid = 1'b0;
    wr_data  = '0;
    rd_ready = 1'b0;
    wait (start);
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < CYCLES; c++) begin
      automatic int wr_pct = ((c / 500) % 2 == 0) ? 80 : 30;
      automatic int rd_pct = ((c / 500) % 2 == 0) ? 30 : 80;
      bit push;
      bit pop;
      if (int'(count) != model_q.size()) begin
        bnf_cc_result::fail($sformatf("count %0d, expected %0d", count, model_q.size()));
      end
      if (rd_valid != (model_q.size() != 0) || wr_ready != (model_q.size() != DEPTH)) begin
        bnf_cc_result::fail(
            $sformatf("rd_valid %0b wr_ready %0b with %0d words", rd_valid, wr_ready, model_q.size()
            ));
      end
      if (rd_valid && rd_data !== model_q[0]) begin
        bnf_cc_result::fail($sformatf("rd_data %h, expected %h", rd_data, model_q[0]));
      end
      if (model_q.size() == DEPTH) full_seen++;
      if (model_q.size() == 0) empty_seen++;
      // Source rule: a word offered but not taken stays offered.
      if (!wr_valid || pushed) begin
        wr_valid = ($urandom_range(99) < wr_pct);
        wr_data  = WIDTH'($urandom());
      end
      rd_ready = ($urandom_range(99) < rd_pct);
      push = wr_valid && wr_ready;
      pop = rd_valid && rd_ready;
      @(negedge clk);
      pushed = push;
      if (pop) begin
        void'(model_q.pop_front());
        moved++;
      end
      if (push) begin
        model_q.push_back(wr_data);
      end
    end
    if (full_seen == 0 || empty_seen == 0) begin
      bnf_cc_result::fail($sformatf("full seen %0d cycles, empty %0d", full_seen, empty_seen));
    end
    $display("fifo_sync_w%0d_d%0d: %0d words moved, full %0d cycles, empty %0d cycles", WIDTH,
             DEPTH, moved, full_seen, empty_seen);
    bnf_cc_result::finish($sformatf("fifo_sync_w%0d_d%0d", WIDTH, DEPTH));
  end

endmodule
