// bnf_chseq_done_chk: bound checker of bnf_chseq_done (done port).
//
// Checks that the engine acknowledges are one-hot or zero and go only to a requesting engine,
// that the immediate done is acknowledged only while it is valid and never together with an
// engine, that every acknowledge loads the output register, and that a done is loaded only
// into a free or draining output register.
module bnf_chseq_done_chk #(
    parameter int NENG = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic [NENG-1:0] e_dn_req,
    input logic [NENG-1:0] e_dn_ack,
    input logic            im_vld,
    input logic            im_ack,
    input logic            dn_load,
    input logic            cs_done_valid,
    input logic            cs_done_ready
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_ack_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      {im_ack, e_dn_ack}
  ) && ((e_dn_ack & ~e_dn_req) == '0) && (!im_ack || im_vld))
  else
    chk_fail($sformatf(
             "%m: done acknowledge %b/%b for requests %b/%b", e_dn_ack, im_ack, e_dn_req, im_vld));

  a_ack_is_load :
  assert property (@(posedge clk) disable iff (chk_off) dn_load == ((e_dn_ack != '0) || im_ack))
  else chk_fail($sformatf("%m: acknowledge without loading the done register"));

  a_load_room :
  assert property (@(posedge clk) disable iff (chk_off) dn_load |-> !cs_done_valid || cs_done_ready)
  else chk_fail($sformatf("%m: done loaded over an unaccepted done"));

endmodule

bind bnf_chseq_done bnf_chseq_done_chk #(
    .NENG(NENG)
) u_bnf_chseq_done_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .e_dn_req     (e_dn_req),
    .e_dn_ack     (e_dn_ack),
    .im_vld       (im_vld),
    .im_ack       (im_ack),
    .dn_load      (dn_load),
    .cs_done_valid(cs_done_valid),
    .cs_done_ready(cs_done_ready)
);
