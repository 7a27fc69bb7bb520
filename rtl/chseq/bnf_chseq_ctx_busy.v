// bnf_chseq_ctx_busy: busy supervision of one sequencer engine.
//
// Function: the busy timer counts ticks of the shared 1,024-cycle prescaler while the engine's
//   busy wait lasts (polls included, not while the operation is suspended) and compares it with
//   the limit of the operation's class (cfg_to_read / prog / erase / other; a time-out reset
//   always uses cfg_to_other); the ready/busy guard hides the pin for RB_GUARD + 3 * cfg_t_wb
//   cycles after a busy wait starts (the tWB of a read confirm is not waited on the bus); the
//   poll counter gives the poll interval in poll mode (specification: "Channel sequencer",
//   "Busy wait, polling and time-outs").
// Handshakes: none; bt_restart clears the timer at the end of a busy-making segment, bt_start
//   starts it when the engine enters its busy wait after the SYNC, bt_stop stops it, bt_enter
//   reloads the guard and the poll interval at every entry into the busy wait.
// Latency: bt_timeout, bt_rb_ready and bt_poll_due are combinational from registers.
// Timing: a 16-bit compare against a 4:1 selected limit; a 16-bit decrement.
// Time-out: when the tick count passes the limit (limit + 1 ticks of the free-running prescaler).
`include "bnf_assert.vh"

module bnf_chseq_ctx_busy (
    // clock and reset
    input  wire        clk,
    input  wire        rst_n,
    // engine events
    input  wire        bt_restart,
    input  wire        bt_start,
    input  wire        bt_stop,
    input  wire        bt_enter,
    input  wire        bt_in_busy,
    input  wire        bt_hold,
    // limit class
    input  wire        bt_recov,
    input  wire [ 3:0] bt_kind,
    // time base and ready/busy of the die
    input  wire        tick,
    input  wire        rb_n,
    // configuration
    input  wire        cfg_poll_mode,
    input  wire [ 7:0] cfg_t_wb,
    input  wire [15:0] cfg_poll_interval,
    input  wire [15:0] cfg_to_read,
    input  wire [15:0] cfg_to_prog,
    input  wire [15:0] cfg_to_erase,
    input  wire [15:0] cfg_to_other,
    // results
    output wire        bt_timeout,
    output wire        bt_rb_ready,
    output wire        bt_poll_due,
    output wire        bt_inbusy
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [15:0] TIMER_MAX = 16'hFFFF;

  reg [15:0] bt_timer_q;
  reg bt_inbusy_q;  // busy timer running
  reg [RB_GUARD_W-1:0] bt_guard_q;
  // tWB in PHY cycles as core cycles: three per PHY cycle covers a core clock of up to three
  // times the PHY clock (500 and 200 MHz); the synchronized pin lags by two more core cycles,
  // which RB_GUARD covers.
  wire [RB_GUARD_W-1:0] bt_guard_ld = {1'b0, cfg_t_wb, 1'b0} + {2'b00, cfg_t_wb} +
      {{(RB_GUARD_W - 2) {1'b0}}, RB_GUARD};
  reg [15:0] bt_poll_q;
  wire [15:0] bt_limit;
  wire bt_timer_run;

  assign bt_limit = bt_recov ? cfg_to_other :
                    (bt_kind == OPK_READ) ? cfg_to_read :
                    (bt_kind == OPK_PROGRAM) ? cfg_to_prog :
                    (bt_kind == OPK_ERASE) ? cfg_to_erase : cfg_to_other;

  assign bt_timer_run = tick && bt_inbusy_q && !bt_hold && (bt_timer_q != TIMER_MAX);

  // The timer restarts with each busy-making segment and counts 1,024-cycle ticks while the
  // busy wait lasts (polls included), not while suspended.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_timer_q <= 16'h0;
    end else if (bt_restart) begin
      bt_timer_q <= 16'h0;
    end else if (bt_timer_run) begin
      bt_timer_q <= bt_timer_q + 16'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_inbusy_q <= 1'b0;
    end else if (bt_start) begin
      bt_inbusy_q <= 1'b1;
    end else if (bt_stop || bt_restart) begin
      bt_inbusy_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_guard_q <= {RB_GUARD_W{1'b0}};
      bt_poll_q  <= 16'h0;
    end else if (bt_enter) begin
      bt_guard_q <= bt_guard_ld;
      bt_poll_q  <= cfg_poll_interval;
    end else if (bt_in_busy) begin
      if (bt_guard_q != {RB_GUARD_W{1'b0}}) begin
        bt_guard_q <= bt_guard_q - {{(RB_GUARD_W - 1) {1'b0}}, 1'b1};
      end
      if (bt_poll_q != 16'h0) begin
        bt_poll_q <= bt_poll_q - 16'd1;
      end
    end
  end

  // The first tick comes 1 to 1,024 cycles after the busy wait starts (the prescaler runs
  // free), so the time-out is taken when the count passes the limit: limit + 1 ticks, between
  // limit * 1,024 and (limit + 1) * 1,024 cycles. A limit of 0xFFFF never times out (the timer
  // saturates there).
  assign bt_timeout  = (bt_timer_q > bt_limit);
  assign bt_rb_ready = !cfg_poll_mode && (bt_guard_q == {RB_GUARD_W{1'b0}}) && rb_n;
  assign bt_poll_due = (bt_poll_q == 16'd0);
  assign bt_inbusy   = bt_inbusy_q;

endmodule
