// bnf_fifo_async: asynchronous FIFO between two unrelated clocks, Gray-coded pointers.
//
// Function: DEPTH words of WIDTH bits in flops written in wr_clk; the read side reads them
//   combinationally at its own address (first-word fall-through: rd_data is the head while
//   rd_valid). Each pointer is one bit wider than the address, kept in binary and in Gray code;
//   only the registered Gray pointer crosses, through bnf_sync_bit (SYNC_STAGES flops).
// Handshakes: wr_ready = !full from a flop; rd_valid = !empty from a flop. Full is computed from
//   the synchronized read pointer and empty from the synchronized write pointer, so both are
//   pessimistic by the synchronizer delay and never wrong.
// Latency: a word written at a wr_clk edge is visible at rd_valid after SYNC_STAGES + 1 rd_clk
//   edges (plus up to one rd_clk period of sampling); a freed entry is seen by the write side
//   SYNC_STAGES + 1 wr_clk edges after the read.
// Reset: wr_rst_n and rd_rst_n are each synchronized to their own clock outside. Both sides
//   must be reset together (asserted in the same interval, from one system reset): a one-sided
//   reset leaves the other side's pointer pointing at stale entries, which corrupts data.
// Timing: the synchronizer inputs and the path from the storage flops to rd_data are clock-
//   domain crossings (maximum delay of one rd_clk period; the data is stable for SYNC_STAGES
//   read cycles before rd_valid shows it).
`include "bnf_assert.vh"

module bnf_fifo_async #(
    parameter integer WIDTH       = 8,
    parameter integer DEPTH       = 4,
    parameter integer SYNC_STAGES = 2
) (
    // write domain
    input  wire             wr_clk,
    input  wire             wr_rst_n,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [WIDTH-1:0] wr_data,
    // read domain
    input  wire             rd_clk,
    input  wire             rd_rst_n,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [WIDTH-1:0] rd_data
);

  localparam integer AW = $clog2(DEPTH);
  localparam integer PW = AW + 1;
  localparam [PW-1:0] PTR_ONE = 1;

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 4 && (1 << AW) == DEPTH)
  `BNF_ELAB_CHECK(g_chk_sync_stages, SYNC_STAGES >= 2)

  // Storage: written in wr_clk, read in rd_clk.
  reg  [WIDTH-1:0] fa_mem_q        [0:DEPTH-1];

  // Write domain
  reg  [   PW-1:0] wr_bin_q;
  reg  [   PW-1:0] wr_gray_q;
  reg              wr_full_q;
  wire [   PW-1:0] wr_rd_gray_sync;
  wire             wr_push;
  wire [   PW-1:0] wr_bin_nxt;
  wire [   PW-1:0] wr_gray_nxt;
  wire [   PW-1:0] wr_full_gray;
  wire             wr_full_nxt;

  // Read domain
  reg  [   PW-1:0] rd_bin_q;
  reg  [   PW-1:0] rd_gray_q;
  reg              rd_empty_q;
  wire [   PW-1:0] rd_wr_gray_sync;
  wire             rd_pop;
  wire [   PW-1:0] rd_bin_nxt;
  wire [   PW-1:0] rd_gray_nxt;
  wire             rd_empty_nxt;

  // ---------------------------------------------------------------- write domain
  assign wr_push      = wr_valid && !wr_full_q;
  assign wr_bin_nxt   = wr_push ? wr_bin_q + PTR_ONE : wr_bin_q;
  assign wr_gray_nxt  = wr_bin_nxt ^ (wr_bin_nxt >> 1);

  // Full: the next write pointer is DEPTH ahead of the read pointer, which in Gray code means
  // the two top bits differ and the rest are equal.
  assign wr_full_gray = {~wr_rd_gray_sync[PW-1:PW-2], wr_rd_gray_sync[PW-3:0]};
  assign wr_full_nxt  = (wr_gray_nxt == wr_full_gray);

  always @(posedge wr_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin_q  <= {PW{1'b0}};
      wr_gray_q <= {PW{1'b0}};
      wr_full_q <= 1'b0;
    end else begin
      wr_bin_q  <= wr_bin_nxt;
      wr_gray_q <= wr_gray_nxt;
      wr_full_q <= wr_full_nxt;
    end
  end

  always @(posedge wr_clk) begin
    if (wr_push) begin
      fa_mem_q[wr_bin_q[AW-1:0]] <= wr_data;
    end
  end

  bnf_sync_bit #(
      .WIDTH    (PW),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL({PW{1'b0}})
  ) u_sync_rd_ptr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray_q),
      .q    (wr_rd_gray_sync)
  );

  assign wr_ready     = !wr_full_q;

  // ---------------------------------------------------------------- read domain
  assign rd_pop       = rd_ready && !rd_empty_q;
  assign rd_bin_nxt   = rd_pop ? rd_bin_q + PTR_ONE : rd_bin_q;
  assign rd_gray_nxt  = rd_bin_nxt ^ (rd_bin_nxt >> 1);
  assign rd_empty_nxt = (rd_gray_nxt == rd_wr_gray_sync);

  always @(posedge rd_clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin_q   <= {PW{1'b0}};
      rd_gray_q  <= {PW{1'b0}};
      rd_empty_q <= 1'b1;
    end else begin
      rd_bin_q   <= rd_bin_nxt;
      rd_gray_q  <= rd_gray_nxt;
      rd_empty_q <= rd_empty_nxt;
    end
  end

  bnf_sync_bit #(
      .WIDTH    (PW),
      .STAGES   (SYNC_STAGES),
      .RESET_VAL({PW{1'b0}})
  ) u_sync_wr_ptr (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray_q),
      .q    (rd_wr_gray_sync)
  );

  assign rd_valid = !rd_empty_q;
  assign rd_data  = fa_mem_q[rd_bin_q[AW-1:0]];

endmodule
