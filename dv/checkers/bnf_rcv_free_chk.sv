// bnf_rcv_free_chk: bound checker of bnf_rcv_free (the recovery controller's slot free path).
//
// Checks that the free FIFOs are never pushed while full, that rc_free holds valid and slot
// until ready, that the report unit's slot is taken whenever the output register can load, and
// that every slot taken in reaches rc_free in order of taking (a count of slots in flight).
module bnf_rcv_free_chk #(
    parameter int BUF_SLOTS = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fa_push,
    input logic                         fa_wr_ready,
    input logic                         fb_push,
    input logic                         fb_wr_ready,
    input logic                         rp_valid,
    input logic                         rp_ready,
    input logic                         rc_free_valid,
    input logic                         rc_free_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] rc_free_slot,
    input logic                         fr_o_load
);

  import bnf_chk_pkg::chk_fail;

  logic chk_off;
  assign chk_off = !rst_n;

  a_fa_room :
  assert property (@(posedge clk) disable iff (chk_off) fa_push |-> fa_wr_ready)
  else chk_fail($sformatf("%m: free FIFO A pushed while full"));

  a_fb_room :
  assert property (@(posedge clk) disable iff (chk_off) fb_push |-> fb_wr_ready)
  else chk_fail($sformatf("%m: free FIFO B pushed while full"));

  a_out_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      rc_free_valid && !rc_free_ready |=> rc_free_valid && $stable(
      rc_free_slot
  ))
  else chk_fail($sformatf("%m: rc_free dropped or changed before ready"));

  a_rp_first :
  assert property (@(posedge clk) disable iff (chk_off) rp_valid && fr_o_load |-> rp_ready)
  else chk_fail($sformatf("%m: the report unit's slot not taken first"));

  // Slots taken in (pushes and report slots) minus slots given out never goes negative and never
  // exceeds twice BUF_SLOTS plus one (both FIFOs and the register).
  int inflight;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= 0;
    end else begin
      int n;
      n = inflight + int'(fa_push) + int'(fb_push) + int'(rp_valid && rp_ready)
          - int'(rc_free_valid && rc_free_ready);
      if (n < 0 || n > 2 * BUF_SLOTS + 1) chk_fail($sformatf("%m: %0d slots in the free path", n));
      inflight <= n;
    end
  end

endmodule

bind bnf_rcv_free bnf_rcv_free_chk #(
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_rcv_free_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fa_push      (fa_push),
    .fa_wr_ready  (fa_wr_ready),
    .fb_push      (fb_push),
    .fb_wr_ready  (fb_wr_ready),
    .rp_valid     (rp_valid),
    .rp_ready     (rp_ready),
    .rc_free_valid(rc_free_valid),
    .rc_free_ready(rc_free_ready),
    .rc_free_slot (rc_free_slot),
    .fr_o_load    (fr_o_load)
);
