// bnf_fifo_sync_formal: proof wrapper of bnf_fifo_sync for SymbiYosys.
//
// Free inputs every cycle, reset in the first cycle (and at any later time). A reference count
// follows the handshakes, and one written word chosen by the solver (f_pick) is tracked with the
// number of words ahead of it. Properties, each one immediate assertion (also written as
// concurrent SVA in bnf_fifo_sync_chk): count bound, count equal to the reference, rd_valid and
// wr_ready from the count, no write when full, no read when empty, and the tracked word reaches
// the head and leaves it unchanged and in order.
module bnf_fifo_sync_formal #(
    parameter WIDTH = 4,
    parameter DEPTH = 4
) (
    input             clk,
    input             rst_n,
    input             wr_valid,
    input [WIDTH-1:0] wr_data,
    input             rd_ready,
    input             f_pick
);

  localparam CW = $clog2(DEPTH) + 1;

  wire             wr_ready;
  wire             rd_valid;
  wire [WIDTH-1:0] rd_data;
  wire [   CW-1:0] count;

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

  reg f_init = 1'b1;
  always @(posedge clk) f_init <= 1'b0;
  always @* if (f_init) assume (!rst_n);

  wire push = wr_valid && wr_ready;
  wire pop = rd_valid && rd_ready;

  reg [CW:0] f_count;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) f_count <= 0;
    else f_count <= f_count + push - pop;
  end

  reg             f_track;
  reg [WIDTH-1:0] f_data;
  reg [     CW:0] f_ahead;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_track <= 1'b0;
    end else if (f_track) begin
      if (pop) begin
        if (f_ahead == 0) f_track <= 1'b0;
        else f_ahead <= f_ahead - 1;
      end
    end else if (push && f_pick) begin
      f_track <= 1'b1;
      f_data  <= wr_data;
      f_ahead <= f_count - pop;
    end
  end

  always @* begin
    if (rst_n && !f_init) begin
      a_count_bound : assert (count <= DEPTH);
      a_count_model : assert (count == f_count);
      a_full_flag : assert (wr_ready == (count != DEPTH));
      a_empty_flag : assert (rd_valid == (count != 0));
      a_no_write_full : assert (!push || f_count < DEPTH);
      a_no_read_empty : assert (!pop || f_count != 0);
      a_order_ahead : assert (!f_track || f_ahead < f_count);
      a_order_head : assert (!(f_track && f_ahead == 0) || (rd_valid && rd_data == f_data));
    end
  end

endmodule
