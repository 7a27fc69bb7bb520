// bnf_chseq_rlt_chk: bound checker of bnf_chseq_rlt.
//
// Checks the offset-set translation of the operation register: an operation other than a read,
// or any operation while tracking is off, keeps its set; a sweep-list set (8 .. 14) is only
// given to a read while tracking is on, and only in place of the default or of a retry step; a
// retry step keeps its set or moves to a sweep-list entry, never to the default. Also: an update
// write only while the update and tracking are enabled, and known outputs after reset.
module bnf_chseq_rlt_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] op_kind_q,
    input logic [3:0] op_oset_q,
    input logic [3:0] op_oset_eff,
    input logic       up_write,
    input logic       cfg_rlt_trk_en,
    input logic       cfg_rlt_retry_upd,
    input logic [3:0] sel_ent
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [3:0] OPK_READ = 4'd0;
  localparam logic [3:0] OSET_DEFAULT = 4'hF;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) seen_reset <= 1'b1;
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_keep :
  assert property (@(posedge clk) disable iff (chk_off)
      (op_kind_q != OPK_READ || !cfg_rlt_trk_en) |-> op_oset_eff == op_oset_q)
  else chk_fail($sformatf("%m: set %0d changed to %0d without tracking", op_oset_q, op_oset_eff));

  a_rlt_set :
  assert property (@(posedge clk) disable iff (chk_off) (op_oset_eff != op_oset_q) |->
      (op_oset_eff >= 4'd8 && op_oset_eff <= 4'd14 &&
       (op_oset_q == OSET_DEFAULT || op_oset_q < 4'd8)))
  else chk_fail($sformatf("%m: set %0d translated to %0d", op_oset_q, op_oset_eff));

  a_upd_en :
  assert property (@(posedge clk) disable iff (chk_off)
      up_write |-> (cfg_rlt_trk_en && cfg_rlt_retry_upd))
  else chk_fail($sformatf("%m: update written while the update or tracking is off"));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({op_oset_eff, sel_ent}))
  else chk_fail($sformatf("%m: unknown output"));

endmodule

bind bnf_chseq_rlt bnf_chseq_rlt_chk u_bnf_chseq_rlt_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .op_kind_q        (op_kind_q),
    .op_oset_q        (op_oset_q),
    .op_oset_eff      (op_oset_eff),
    .up_write         (up_write),
    .cfg_rlt_trk_en   (cfg_rlt_trk_en),
    .cfg_rlt_retry_upd(cfg_rlt_retry_upd),
    .sel_ent          (sel_ent)
);
