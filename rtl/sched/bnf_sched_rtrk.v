// bnf_sched_rtrk: the die scheduler's count of read codewords in recovery, per tag and per die
// (the Die scheduler page, "Suspend and resume", S4, and "Reads in recovery").
//
// Function: a read command whose done has status OK has handed its cw_cnt codewords to the
//   recovery controller, which may still re-read them (retry and soft reads) and reports each
//   one on rc_cw_* when it is finished. Per tag, a signed count adds cw_cnt at the done and takes
//   one per rc_cw report (a report may come before the scheduler accepts the done); per die,
//   the number of tags with codewords outstanding. rd_rcv[d] tells the suspend controller that a
//   read of die d may still bring a re-read; t_rcv[t] that tag t has codewords in recovery;
//   rc_close names a tag whose count a report brings to zero.
// Latency: the counts and t_rcv change at the end of the cycle of the done or the report;
//   rc_close is combinational in the report's cycle.
// Handshakes: rc_cw is only observed (the queue manager accepts it).
`include "bnf_assert.vh"

module bnf_sched_rtrk #(
    parameter integer NDIE     = 32,
    parameter integer NUM_TAGS = 64
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // a read command's done with status OK
    input  wire                        dn_rd_ok,
    input  wire [$clog2(NUM_TAGS)-1:0] dn_tag,
    input  wire [    $clog2(NDIE)-1:0] dn_die,
    input  wire [                 3:0] dn_cwc,
    // codeword reports of the recovery controller to the queue manager
    input  wire                        rc_cw_valid,
    input  wire                        rc_cw_ready,
    input  wire [$clog2(NUM_TAGS)-1:0] rc_cw_tag,
    // per die: read codewords of the die are in recovery
    output wire [            NDIE-1:0] rd_rcv,
    // per tag: codewords of the tag's read are in recovery
    output wire [        NUM_TAGS-1:0] t_rcv,
    // a report that ends the recovery of its tag's last codeword
    output wire                        rc_close,
    output wire [$clog2(NUM_TAGS)-1:0] rc_close_tag
);

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NDIE);
  localparam integer CNT_W = TAG_W + 1;  // tags outstanding per die, 0 .. NUM_TAGS

  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)

  reg signed [4:0] t_cnt_q[0:NUM_TAGS-1];  // codewords of the tag in recovery
  reg [DIE_W-1:0] t_die_q[0:NUM_TAGS-1];
  reg [CNT_W-1:0] d_cnt_q[0:NDIE-1];

  wire rep = rc_cw_valid && rc_cw_ready;
  wire same = dn_rd_ok && rep && (rc_cw_tag == dn_tag);

  // The done's tag: its count rises by cw_cnt (less a report of the same cycle).
  wire signed [4:0] a_old = t_cnt_q[dn_tag];
  wire signed [4:0] a_new = a_old + $signed({1'b0, dn_cwc}) - (same ? 5'sd1 : 5'sd0);
  wire a_up = dn_rd_ok && (a_old <= 5'sd0) && (a_new > 5'sd0);
  // The report's tag (when it is not the done's): its count falls by one.
  wire signed [4:0] b_old = t_cnt_q[rc_cw_tag];
  wire b_down = rep && !same && (b_old == 5'sd1);
  wire [DIE_W-1:0] b_die = t_die_q[rc_cw_tag];

  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) t_cnt_q[i] <= 5'sd0;
    end else begin
      if (rep && !same) t_cnt_q[rc_cw_tag] <= b_old - 5'sd1;
      if (dn_rd_ok) t_cnt_q[dn_tag] <= a_new;
    end
  end

  always @(posedge clk) begin
    if (dn_rd_ok) t_die_q[dn_tag] <= dn_die;
  end

  assign rc_close     = b_down;
  assign rc_close_tag = rc_cw_tag;

  genvar gt;
  generate
    for (gt = 0; gt < NUM_TAGS; gt = gt + 1) begin : g_tag
      assign t_rcv[gt] = (t_cnt_q[gt] > 5'sd0);
    end
  endgenerate

  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_die
      wire inc = a_up && (dn_die == gd[DIE_W-1:0]);
      wire dec = b_down && (b_die == gd[DIE_W-1:0]) && (d_cnt_q[gd] != {CNT_W{1'b0}});
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          d_cnt_q[gd] <= {CNT_W{1'b0}};
        end else if (inc && !dec) begin
          d_cnt_q[gd] <= d_cnt_q[gd] + 1'b1;
        end else if (dec && !inc) begin
          d_cnt_q[gd] <= d_cnt_q[gd] - 1'b1;
        end
      end
      assign rd_rcv[gd] = (d_cnt_q[gd] != {CNT_W{1'b0}});
    end
  endgenerate

endmodule
