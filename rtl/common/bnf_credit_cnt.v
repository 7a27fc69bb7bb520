// bnf_credit_cnt: credit counter.
//
// Function: count starts at INIT after reset; take decrements it, give increments it, and both
//   in one cycle leave it unchanged. avail = (count != 0), from a flop. Taking at zero or giving
//   at MAX is a user error: the checker fails and the count wraps.
// Latency: count and avail show a take or give in the next cycle.
`include "bnf_assert.vh"

module bnf_credit_cnt #(
    parameter integer MAX  = 8,
    parameter integer INIT = 8
) (
    // clock and reset
    input  wire                     clk,
    input  wire                     rst_n,
    // credit updates
    input  wire                     take,
    input  wire                     give,
    // state
    output wire [$clog2(MAX+1)-1:0] count,
    output wire                     avail
);

  localparam integer CW = $clog2(MAX + 1);
  localparam [CW-1:0] CNT_INIT = INIT[CW-1:0];
  localparam [CW-1:0] CNT_ONE = 1;

  `BNF_ELAB_CHECK(g_chk_max, MAX >= 1)
  `BNF_ELAB_CHECK(g_chk_init, INIT >= 0 && INIT <= MAX)

  reg  [CW-1:0] cc_count_q;
  reg           cc_avail_q;
  reg  [CW-1:0] cc_count_nxt;
  wire          cc_avail_nxt;

  always @* begin
    case ({
      take, give
    })
      2'b10:   cc_count_nxt = cc_count_q - CNT_ONE;
      2'b01:   cc_count_nxt = cc_count_q + CNT_ONE;
      default: cc_count_nxt = cc_count_q;
    endcase
  end

  assign cc_avail_nxt = (cc_count_nxt != {CW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cc_count_q <= CNT_INIT;
      cc_avail_q <= (INIT != 0);
    end else begin
      cc_count_q <= cc_count_nxt;
      cc_avail_q <= cc_avail_nxt;
    end
  end

  assign count = cc_count_q;
  assign avail = cc_avail_q;

endmodule
