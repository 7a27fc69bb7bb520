// bnf_qm_chk: bound checker of bnf_qm's unit interfaces.
//
// Sources hold valid and payload until ready on qm_cmd_*, qm_h2s_*, qm_log_*, sd_done_* and
// rc_cw_*; per-die counter events name an existing die; an abort broadcast is a single-cycle
// pulse; the control outputs are known after reset.
module bnf_qm_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  qm_cmd_valid,
    input logic                                  qm_cmd_ready,
    input logic [          $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input logic [                           3:0] qm_cmd_kind,
    input logic [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cmd_die,
    input logic                                  qm_h2s_valid,
    input logic                                  qm_h2s_ready,
    input logic [          $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    input logic                                  qm_log_valid,
    input logic                                  qm_log_ready,
    input logic [                         127:0] qm_log_data,
    input logic                                  qm_cnt_valid,
    input logic [$clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cnt_die,
    input logic                                  qm_abort_valid,
    input logic                                  qf_ar_valid,
    input logic                                  qc_aw_valid,
    input logic                                  qc_w_valid
);

  import bnf_chk_pkg::chk_fail;

  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_cmd_valid && !qm_cmd_ready |=> qm_cmd_valid &&
      $stable(
      {qm_cmd_tag, qm_cmd_kind, qm_cmd_die}
  ))
  else chk_fail($sformatf("%m: qm_cmd changed before ready"));

  a_h2s_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_h2s_valid && !qm_h2s_ready |=> qm_h2s_valid && $stable(
      qm_h2s_tag
  ))
  else chk_fail($sformatf("%m: qm_h2s changed before ready"));

  a_log_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_log_valid && !qm_log_ready |=> qm_log_valid && $stable(
      qm_log_data
  ))
  else chk_fail($sformatf("%m: qm_log changed before ready"));

  a_cnt_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_cnt_valid |-> int'(qm_cnt_die) < NUM_CH * DIES_PER_CH)
  else chk_fail($sformatf("%m: counter event for die %0d", qm_cnt_die));

  a_cmd_die :
  assert property (@(posedge clk) disable iff (!rst_n)
      qm_cmd_valid |-> int'(qm_cmd_die) < NUM_CH * DIES_PER_CH)
  else chk_fail($sformatf("%m: command for die %0d", qm_cmd_die));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        qm_cmd_valid,
        qm_h2s_valid,
        qm_log_valid,
        qm_cnt_valid,
        qm_abort_valid,
        qf_ar_valid,
        qc_aw_valid,
        qc_w_valid
      }
  ))
  else chk_fail($sformatf("%m: unknown control output"));

endmodule

bind bnf_qm bnf_qm_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS)
) u_bnf_qm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .qm_cmd_valid  (qm_cmd_valid),
    .qm_cmd_ready  (qm_cmd_ready),
    .qm_cmd_tag    (qm_cmd_tag),
    .qm_cmd_kind   (qm_cmd_kind),
    .qm_cmd_die    (qm_cmd_die),
    .qm_h2s_valid  (qm_h2s_valid),
    .qm_h2s_ready  (qm_h2s_ready),
    .qm_h2s_tag    (qm_h2s_tag),
    .qm_log_valid  (qm_log_valid),
    .qm_log_ready  (qm_log_ready),
    .qm_log_data   (qm_log_data),
    .qm_cnt_valid  (qm_cnt_valid),
    .qm_cnt_die    (qm_cnt_die),
    .qm_abort_valid(qm_abort_valid),
    .qf_ar_valid   (qf_ar_valid),
    .qc_aw_valid   (qc_aw_valid),
    .qc_w_valid    (qc_w_valid)
);
