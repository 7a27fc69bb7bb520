// bnf_regs_irq: completion-interrupt coalescing and error status of the register file.
//
// Function: IRQ_STATUS[0] sets when cfg_coal_count completion entries have been written since
//   it was last cleared, or when cfg_coal_timeout units of 16 cycles have passed since the first
//   entry counted after the clear (0 turns either trigger off). Both settings are compared with
//   the count and the elapsed time in every cycle, so a setting lowered to or below what is
//   already counted sets the bit at once. While it is set, entries are not counted and the
//   timer is stopped; a clear restarts both, and an entry written in the cycle of the clear
//   counts after it. ERR_STATUS bits set on their event pulses and clear on a
//   write of one (a set in the same cycle wins); irq_err is high while ERR_STATUS & ~ERR_MASK
//   is nonzero.
// Latency: irq_cmpl follows IRQ_STATUS[0] (a flop); irq_err is registered one cycle after
//   ERR_STATUS or ERR_MASK change.
`include "bnf_assert.vh"

module bnf_regs_irq #(
    parameter integer ERR_BITS = 12
) (
    // clock and reset
    input  wire                clk,
    input  wire                rst_n,
    // completion coalescing
    input  wire                ev_cmpl,
    input  wire [         7:0] cfg_coal_count,
    input  wire [        15:0] cfg_coal_timeout,
    input  wire                irq_clr,
    output wire                irq_pending,
    // error status
    input  wire [ERR_BITS-1:0] err_set,
    input  wire [ERR_BITS-1:0] err_clr,
    input  wire [ERR_BITS-1:0] cfg_err_mask,
    output wire [ERR_BITS-1:0] err_status,
    // interrupts
    output wire                irq_cmpl,
    output wire                irq_err
);

  localparam [7:0] CNT_ONE = 8'd1;
  localparam [7:0] CNT_SAT = 8'hFF;
  localparam [3:0] PRE_LAST = 4'hF;
  localparam [15:0] TM_ONE = 16'd1;

  `BNF_ELAB_CHECK(g_chk_bits, ERR_BITS >= 1 && ERR_BITS <= 32)

  reg                 iq_pend_q;
  reg  [         7:0] iq_cnt_q;
  reg                 iq_tm_run_q;
  reg  [         3:0] iq_tm_pre_q;
  reg  [        15:0] iq_tm_cnt_q;
  reg  [ERR_BITS-1:0] iq_err_q;
  reg                 iq_irq_err_q;

  wire                iq_count_ev;
  wire [         7:0] iq_cnt_base;
  wire [         7:0] iq_cnt_inc;
  wire                iq_cnt_hit;
  wire                iq_cnt_hold;
  wire                iq_tm_tick;
  wire                iq_tm_hit;
  wire                iq_tm_hold;
  reg                 iq_pend_nxt;
  reg  [         7:0] iq_cnt_nxt;
  reg                 iq_tm_run_nxt;
  reg  [         3:0] iq_tm_pre_nxt;
  reg  [        15:0] iq_tm_cnt_nxt;

  // Counting: entries count only while no interrupt is pending (or right after a clear).
  assign iq_count_ev = ev_cmpl && (!iq_pend_q || irq_clr);
  assign iq_cnt_base = irq_clr ? 8'd0 : iq_cnt_q;
  assign iq_cnt_inc = (iq_cnt_base == CNT_SAT) ? CNT_SAT : iq_cnt_base + CNT_ONE;
  // The count is judged against the setting in every cycle, not only with an entry: a
  // coal_count written at or below the entries already counted sets the bit in the next cycle.
  // In the cycle of a clear the old count is void (the count restarts from zero).
  assign iq_cnt_hold = !iq_pend_q && !irq_clr && (iq_cnt_q >= cfg_coal_count);
  assign iq_cnt_hit = (cfg_coal_count != 8'd0) &&
      ((iq_count_ev && (iq_cnt_inc >= cfg_coal_count)) || iq_cnt_hold);
  // Timer: a prescaler of 16 cycles and a 16-bit count of prescaler periods. The count reaches
  // the setting at a prescaler tick; a setting written at or below the periods already counted
  // is met in any cycle (iq_tm_hold), and a raised one at its own expiry.
  assign iq_tm_tick = iq_tm_run_q && !iq_pend_q && !irq_clr && (iq_tm_pre_q == PRE_LAST);
  assign iq_tm_hold = iq_tm_run_q && !iq_pend_q && !irq_clr && (iq_tm_cnt_q >= cfg_coal_timeout);
  assign iq_tm_hit   = (cfg_coal_timeout != 16'd0) &&
      ((iq_tm_tick && (iq_tm_cnt_q + TM_ONE >= cfg_coal_timeout)) || iq_tm_hold);

  always @* begin
    iq_pend_nxt = iq_pend_q;
    if (irq_clr) begin
      iq_pend_nxt = 1'b0;
    end
    if (iq_cnt_hit || iq_tm_hit) begin
      iq_pend_nxt = 1'b1;
    end
  end

  always @* begin
    iq_cnt_nxt = iq_cnt_q;
    if (iq_count_ev) begin
      iq_cnt_nxt = iq_cnt_inc;
    end else if (irq_clr) begin
      iq_cnt_nxt = 8'd0;
    end
  end

  always @* begin
    iq_tm_run_nxt = iq_tm_run_q;
    iq_tm_pre_nxt = iq_tm_pre_q;
    iq_tm_cnt_nxt = iq_tm_cnt_q;
    if (irq_clr || iq_pend_q) begin
      // Stopped while pending; restarted by the first entry after the clear.
      iq_tm_run_nxt = iq_count_ev;
      iq_tm_pre_nxt = 4'd0;
      iq_tm_cnt_nxt = 16'd0;
    end else if (!iq_tm_run_q) begin
      iq_tm_run_nxt = iq_count_ev;
      iq_tm_pre_nxt = 4'd0;
      iq_tm_cnt_nxt = 16'd0;
    end else begin
      iq_tm_pre_nxt = iq_tm_pre_q + 4'd1;
      if (iq_tm_tick && iq_tm_cnt_q != 16'hFFFF) begin
        iq_tm_cnt_nxt = iq_tm_cnt_q + TM_ONE;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_pend_q   <= 1'b0;
      iq_cnt_q    <= 8'd0;
      iq_tm_run_q <= 1'b0;
      iq_tm_pre_q <= 4'd0;
      iq_tm_cnt_q <= 16'd0;
    end else begin
      iq_pend_q   <= iq_pend_nxt;
      iq_cnt_q    <= iq_cnt_nxt;
      iq_tm_run_q <= iq_tm_run_nxt;
      iq_tm_pre_q <= iq_tm_pre_nxt;
      iq_tm_cnt_q <= iq_tm_cnt_nxt;
    end
  end

  // Error status: write-one-to-clear, a set in the same cycle wins.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_err_q     <= {ERR_BITS{1'b0}};
      iq_irq_err_q <= 1'b0;
    end else begin
      iq_err_q     <= (iq_err_q & ~err_clr) | err_set;
      iq_irq_err_q <= |(iq_err_q & ~cfg_err_mask);
    end
  end

  assign irq_pending = iq_pend_q;
  assign irq_cmpl    = iq_pend_q;
  assign err_status  = iq_err_q;
  assign irq_err     = iq_irq_err_q;

endmodule
