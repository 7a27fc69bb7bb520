// bnf_sched_chk: bound checker of bnf_sched.
//
// Checks the handshakes the scheduler drives (each channel's sd_op and sd_free hold valid and
// payload until ready), that the done grant to the done input stage (dbuf_ready) is one-hot or
// zero and only for a valid buffered done, and that a decision issues an operation only into an empty operation register,
// for a die that is not busy, whose sequencer context was free when the decision was taken.
module bnf_sched_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int BUF_SLOTS   = 128,
    parameter int CEW         = 2,
    parameter int CHW         = 3
) (
    input logic                               clk,
    input logic                               rst_n,
    // operations to the sequencers
    input logic [                 NUM_CH-1:0] sd_op_valid,
    input logic [                 NUM_CH-1:0] sd_op_ready,
    input logic [               NUM_CH*4-1:0] sd_op_kind,
    input logic [             NUM_CH*CEW-1:0] sd_op_ce,
    input logic [NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag,
    input logic [              NUM_CH*20-1:0] sd_op_row,
    // slot release
    input logic                               sd_free_valid,
    input logic                               sd_free_ready,
    input logic [      $clog2(BUF_SLOTS)-1:0] sd_free_slot,
    // dones, as the done arbiter takes them from the done input stage
    input logic [                 NUM_CH-1:0] dbuf_valid,
    input logic [                 NUM_CH-1:0] dbuf_ready,
    // decision
    input logic                               ex_issue,
    input logic [                    CHW-1:0] ex_ch,
    input logic [                    CEW-1:0] ex_ce,
    input logic [     NUM_CH*DIES_PER_CH-1:0] d_busy,
    input logic [     NUM_CH*DIES_PER_CH-1:0] cs_ctx_busy,
    input logic [                 NUM_CH-1:0] op_free
);

  import bnf_chk_pkg::chk_fail;

  localparam int TAG_W = $clog2(NUM_TAGS);

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc++) begin : g_ch
      a_op_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          sd_op_valid[gc] && !sd_op_ready[gc] |=> sd_op_valid[gc] &&
          $stable(
          sd_op_kind[gc*4+:4]
      ) && $stable(
          sd_op_ce[gc*CEW+:CEW]
      ) && $stable(
          sd_op_tag[gc*TAG_W+:TAG_W]
      ) && $stable(
          sd_op_row[gc*20+:20]
      ))
      else chk_fail($sformatf("%m: sd_op of channel %0d dropped or changed before ready", gc));
    end
  endgenerate

  a_free_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_free_valid && !sd_free_ready |=> sd_free_valid && $stable(
      sd_free_slot
  ))
  else chk_fail($sformatf("%m: sd_free dropped or changed before ready"));

  a_done_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      dbuf_ready
  ) && ((dbuf_ready & ~dbuf_valid) == '0))
  else chk_fail($sformatf("%m: dbuf_ready %b not one-hot of the valid dones", dbuf_ready));

  // The context-busy flags the decision was taken on (one cycle before it acts).
  logic [NUM_CH*DIES_PER_CH-1:0] ctx_busy_q;
  logic [           CHW+CEW-1:0] ex_die;
  assign ex_die = {ex_ch, ex_ce};

  always_ff @(posedge clk) ctx_busy_q <= cs_ctx_busy;

  a_issue_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_issue |-> op_free[ex_ch] && !d_busy[ex_die] && !ctx_busy_q[ex_die])
  else
    chk_fail(
        $sformatf(
        "%m: issue to channel %0d die %0d: register full, die busy or context busy", ex_ch, ex_ce));

endmodule

bind bnf_sched bnf_sched_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS),
    .BUF_SLOTS  (BUF_SLOTS),
    .CEW        (CEW),
    .CHW        (CHW)
) u_bnf_sched_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sd_op_valid  (sd_op_valid),
    .sd_op_ready  (sd_op_ready),
    .sd_op_kind   (sd_op_kind),
    .sd_op_ce     (sd_op_ce),
    .sd_op_tag    (sd_op_tag),
    .sd_op_row    (sd_op_row),
    .sd_free_valid(sd_free_valid),
    .sd_free_ready(sd_free_ready),
    .sd_free_slot (sd_free_slot),
    .dbuf_valid   (dbuf_valid),
    .dbuf_ready   (dbuf_ready),
    .ex_issue     (ex_issue),
    .ex_ch        (ex_ch),
    .ex_ce        (ex_ce),
    .d_busy       (d_busy),
    .cs_ctx_busy  (cs_ctx_busy),
    .op_free      (op_free)
);
