// bnf_regs_log: error log of the register file (LOG_COUNT, LOG_DATA0..3 at 0x0800 .. 0x0810).
//
// Function: a 16-record bnf_fifo_sync of 128-bit error records from the queue manager; the
//   time stamp field [127:96] is written from the low half of the CYCLES counter. A record that
//   finds the log full is dropped and reported on lg_overflow (ERR_STATUS[10]); qm_log_ready is
//   always 1. LOG_DATA0..3 read the oldest record (zero when the log is empty).
// Read port: rd_addr is the APB address of the setup phase; rd_hit and rd_data are
//   combinational (registered by bnf_regs); every log register is read-only. rd_pop (a read of
//   LOG_DATA3 in its access phase) removes the oldest record.
// Latency: a record is readable the cycle after qm_log_valid; a pop takes effect the next cycle.
`include "bnf_assert.vh"

module bnf_regs_log #(
    parameter integer LOG_DEPTH = 16
) (
    // clock and reset
    input  wire         clk,
    input  wire         rst_n,
    // records from the queue manager
    input  wire         qm_log_valid,
    output wire         qm_log_ready,
    // bits [127:96] (time stamp) are filled here from the cycle counter
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [127:0] qm_log_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] cycles_lo,
    // read port
    input  wire [ 15:0] rd_addr,
    input  wire         rd_pop,
    output reg          rd_hit,
    output reg  [ 31:0] rd_data,
    // a record dropped because the log was full (pulse)
    output wire         lg_overflow
);

  // Register byte offsets (the Registers page)
  localparam [15:0] A_LOG_COUNT = 16'h0800;
  localparam [15:0] A_LOG_DATA0 = 16'h0804;
  localparam [15:0] A_LOG_DATA1 = 16'h0808;
  localparam [15:0] A_LOG_DATA2 = 16'h080C;
  localparam [15:0] A_LOG_DATA3 = 16'h0810;
  localparam integer CNT_W = $clog2(LOG_DEPTH) + 1;

  `BNF_ELAB_CHECK(g_chk_depth, LOG_DEPTH >= 2 && LOG_DEPTH <= 64)

  wire             lg_wr_ready;
  wire             lg_push;
  wire             lg_pop;
  wire             lg_rd_valid;
  wire [    127:0] lg_rd_data;
  wire [CNT_W-1:0] lg_count;

  assign lg_push      = qm_log_valid && lg_wr_ready;
  assign lg_overflow  = qm_log_valid && !lg_wr_ready;
  assign lg_pop       = rd_pop && lg_rd_valid;
  assign qm_log_ready = 1'b1;

  bnf_fifo_sync #(
      .WIDTH(128),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lg_push),
      .wr_ready(lg_wr_ready),
      .wr_data ({cycles_lo, qm_log_data[95:0]}),
      .rd_valid(lg_rd_valid),
      .rd_ready(lg_pop),
      .rd_data (lg_rd_data),
      .count   (lg_count)
  );

  // Read decode: the oldest record, zero when the log is empty.
  always @* begin
    rd_hit  = 1'b1;
    rd_data = 32'd0;
    case (rd_addr)
      A_LOG_COUNT: rd_data = {{(32 - CNT_W) {1'b0}}, lg_count};
      A_LOG_DATA0: rd_data = lg_rd_valid ? lg_rd_data[31:0] : 32'd0;
      A_LOG_DATA1: rd_data = lg_rd_valid ? lg_rd_data[63:32] : 32'd0;
      A_LOG_DATA2: rd_data = lg_rd_valid ? lg_rd_data[95:64] : 32'd0;
      A_LOG_DATA3: rd_data = lg_rd_valid ? lg_rd_data[127:96] : 32'd0;
      default: begin
        rd_hit  = 1'b0;
        rd_data = 32'd0;
      end
    endcase
  end

endmodule
