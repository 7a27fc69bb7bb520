// bnf_fifo_sync_chk: bound checker of bnf_fifo_sync.
//
// Checks the occupancy against a reference count, full and empty against the occupancy, that a
// full FIFO is never written and an empty one never read, the read-side handshake (rd_valid and
// rd_data held until rd_ready), the write-side source rule, and the data order against a
// reference queue. The count, bound and flag properties are also proved in dv/formal.
module bnf_fifo_sync_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic                   wr_ready,
    input logic [      WIDTH-1:0] wr_data,
    input logic                   rd_valid,
    input logic                   rd_ready,
    input logic [      WIDTH-1:0] rd_data,
    input logic [$clog2(DEPTH):0] count
);

  import bnf_chk_pkg::chk_fail;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  logic                    push;
  logic                    pop;
  logic        [WIDTH-1:0] model_q     [$];
  int unsigned             model_count;

  assign push = wr_valid && wr_ready;
  assign pop  = rd_valid && rd_ready;

  // Reference queue: written on a push, read on a pop; rd_data must be its head.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_q.delete();
      model_count <= 0;
    end else if (seen_reset) begin
      if (rd_valid) begin
        if (model_q.size() == 0) begin
          chk_fail($sformatf("%m: rd_valid while the FIFO holds no word"));
        end else if (rd_data !== model_q[0]) begin
          chk_fail($sformatf("%m: rd_data %h, expected %h", rd_data, model_q[0]));
        end
      end
      if (pop && model_q.size() != 0) begin
        void'(model_q.pop_front());
      end
      if (push) begin
        model_q.push_back(wr_data);
      end
      model_count <= model_count + (push ? 1 : 0) - ((pop && model_count != 0) ? 1 : 0);
    end
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (chk_off) int'(count) <= DEPTH)
  else chk_fail($sformatf("%m: count %0d above DEPTH", count));

  a_count_model :
  assert property (@(posedge clk) disable iff (chk_off) int'(count) == model_count)
  else chk_fail($sformatf("%m: count %0d, expected %0d", count, model_count));

  a_full_flag :
  assert property (@(posedge clk) disable iff (chk_off) wr_ready == (int'(count) != DEPTH))
  else chk_fail($sformatf("%m: wr_ready %0b with count %0d", wr_ready, count));

  a_empty_flag :
  assert property (@(posedge clk) disable iff (chk_off) rd_valid == (count != 0))
  else chk_fail($sformatf("%m: rd_valid %0b with count %0d", rd_valid, count));

  a_no_write_full :
  assert property (@(posedge clk) disable iff (chk_off) push |-> model_count < DEPTH)
  else chk_fail($sformatf("%m: write into a full FIFO"));

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (chk_off) pop |-> model_count != 0)
  else chk_fail($sformatf("%m: read from an empty FIFO"));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_data
  ))
  else chk_fail($sformatf("%m: rd_valid or rd_data changed before rd_ready"));

  a_wr_source_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_data
  ))
  else chk_fail($sformatf("%m: source dropped wr_valid or changed wr_data before wr_ready"));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({wr_ready, rd_valid, count}))
  else chk_fail($sformatf("%m: unknown value on wr_ready, rd_valid or count"));

endmodule

bind bnf_fifo_sync bnf_fifo_sync_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bnf_fifo_sync_chk (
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
