// bnf_fifo_sync: synchronous first-word fall-through FIFO in flops.
//
// Function: DEPTH words of WIDTH bits. A write happens when wr_valid && wr_ready, a read when
//   rd_valid && rd_ready; both may happen in one cycle. rd_data is the head word while rd_valid.
// Handshakes: wr_ready = !full and rd_valid = !empty, both straight from flops (they do not
//   depend on wr_valid or rd_ready); a full FIFO does not accept a write even when it is read in
//   the same cycle.
// Latency: a word written in cycle t is visible at rd_data in cycle t+1.
// count: occupancy, registered.
`include "bnf_assert.vh"

module bnf_fifo_sync #(
    parameter integer WIDTH = 8,
    parameter integer DEPTH = 4
) (
    // clock and reset
    input  wire                   clk,
    input  wire                   rst_n,
    // write port
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [      WIDTH-1:0] wr_data,
    // read port
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [      WIDTH-1:0] rd_data,
    // occupancy
    output wire [$clog2(DEPTH):0] count
);

  localparam integer AW = $clog2(DEPTH);
  localparam integer CW = AW + 1;
  localparam [CW-1:0] CNT_FULL = {1'b1, {AW{1'b0}}};
  localparam [CW-1:0] CNT_ONE = 1;
  localparam [AW-1:0] PTR_ONE = 1;

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 2 && (1 << AW) == DEPTH)

  reg  [WIDTH-1:0] fs_mem_q      [0:DEPTH-1];
  reg  [   AW-1:0] fs_wr_ptr_q;
  reg  [   AW-1:0] fs_rd_ptr_q;
  reg  [   CW-1:0] fs_count_q;
  reg              fs_full_q;
  reg              fs_empty_q;

  wire             fs_push;
  wire             fs_pop;
  wire [   AW-1:0] fs_wr_ptr_nxt;
  wire [   AW-1:0] fs_rd_ptr_nxt;
  reg  [   CW-1:0] fs_count_nxt;
  wire             fs_full_nxt;
  wire             fs_empty_nxt;

  assign fs_push = wr_valid && !fs_full_q;
  assign fs_pop = rd_ready && !fs_empty_q;

  // Pointers wrap naturally: DEPTH is a power of two.
  assign fs_wr_ptr_nxt = fs_push ? fs_wr_ptr_q + PTR_ONE : fs_wr_ptr_q;
  assign fs_rd_ptr_nxt = fs_pop ? fs_rd_ptr_q + PTR_ONE : fs_rd_ptr_q;

  // Occupancy: a push and a pop in one cycle cancel.
  always @* begin
    case ({
      fs_push, fs_pop
    })
      2'b10:   fs_count_nxt = fs_count_q + CNT_ONE;
      2'b01:   fs_count_nxt = fs_count_q - CNT_ONE;
      default: fs_count_nxt = fs_count_q;
    endcase
  end

  assign fs_full_nxt  = (fs_count_nxt == CNT_FULL);
  assign fs_empty_nxt = (fs_count_nxt == {CW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_wr_ptr_q <= {AW{1'b0}};
      fs_rd_ptr_q <= {AW{1'b0}};
      fs_count_q  <= {CW{1'b0}};
      fs_full_q   <= 1'b0;
      fs_empty_q  <= 1'b1;
    end else begin
      fs_wr_ptr_q <= fs_wr_ptr_nxt;
      fs_rd_ptr_q <= fs_rd_ptr_nxt;
      fs_count_q  <= fs_count_nxt;
      fs_full_q   <= fs_full_nxt;
      fs_empty_q  <= fs_empty_nxt;
    end
  end

  // Storage: datapath flops, written only on a push, never reset.
  always @(posedge clk) begin
    if (fs_push) begin
      fs_mem_q[fs_wr_ptr_q] <= wr_data;
    end
  end

  assign wr_ready = !fs_full_q;
  assign rd_valid = !fs_empty_q;
  assign rd_data  = fs_mem_q[fs_rd_ptr_q];
  assign count    = fs_count_q;

endmodule
