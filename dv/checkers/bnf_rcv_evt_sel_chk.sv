// bnf_rcv_evt_sel_chk: bound checker of bnf_rcv_evt_sel (stage A of the event pipeline).
//
// Checks that at most one source is taken per cycle and only while it presents an event, that
// the group grant is one-hot and within the requests, that an event is selected whenever one is
// requested, that the payload's type is the one of the granted group, and that no source whose
// context is the event's in stage B is taken (the hazard rule).
module bnf_rcv_evt_sel_chk #(
    parameter int NUM_CH    = 8,
    parameter int NUM_BF    = 2,
    parameter int BUF_SLOTS = 128
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [           NUM_CH-1:0] ph_cw_valid,
    input logic [           NUM_CH-1:0] ph_cw_ready,
    input logic [           NUM_BF-1:0] bf_res_valid,
    input logic [           NUM_BF-1:0] bf_res_ready,
    input logic                         ms_res_valid,
    input logic                         ms_res_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input logic                         ds_done_valid,
    input logic                         ds_done_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input logic                         bc_res_valid,
    input logic                         bc_res_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] bc_res_ctx,
    input logic                         sd_rd_drop_valid,
    input logic                         sd_rd_drop_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    input logic [                  3:0] dd_valid,
    input logic [                  3:0] dd_ready,
    input logic                         b_valid,
    input logic [$clog2(BUF_SLOTS)-1:0] b_i0,
    input logic [$clog2(BUF_SLOTS)-1:0] b_i1,
    input logic [                  6:0] a_g_req,
    input logic [                  6:0] a_g_sel,
    input logic                         a_fire,
    input logic [                  2:0] a_type,
    input logic [$clog2(BUF_SLOTS)-1:0] a_i0
);

  import bnf_chk_pkg::chk_fail;

  localparam int SW = $clog2(BUF_SLOTS);
  // event type of each group: drops, ds_done, ms_res, bc_res, bf_res, sd_rd_drop, ph_cw
  localparam logic [2:0] GROUP_TYPE[7] = '{3'd5, 3'd3, 3'd2, 3'd6, 3'd1, 3'd4, 3'd0};

  logic chk_off;
  assign chk_off = !rst_n;

  function automatic int n_taken();
    int n = $countones(ph_cw_ready) + $countones(bf_res_ready) + $countones(dd_ready);
    n += int'(ms_res_ready) + int'(ds_done_ready) + int'(sd_rd_drop_ready) + int'(bc_res_ready);
    return n;
  endfunction

  function automatic bit hazard(logic [SW-1:0] x);
    return b_valid && (x == b_i0 || x == b_i1);
  endfunction

  a_one_taken :
  assert property (@(posedge clk) disable iff (chk_off) n_taken() <= 1 && (n_taken() == 1) ==
      a_fire)
  else chk_fail($sformatf("%m: %0d sources taken, fire %0b", n_taken(), a_fire));

  a_taken_valid :
  assert property (@(posedge clk) disable iff (chk_off)
      (ph_cw_ready & ~ph_cw_valid) == '0 && (bf_res_ready & ~bf_res_valid) == '0
      && (dd_ready & ~dd_valid) == '0 && !(ms_res_ready && !ms_res_valid)
      && !(ds_done_ready && !ds_done_valid) && !(sd_rd_drop_ready && !sd_rd_drop_valid)
      && !(bc_res_ready && !bc_res_valid))
  else chk_fail($sformatf("%m: a source taken without an event"));

  a_group :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(
      a_g_sel
  ) && (a_g_sel & ~a_g_req) == '0 && (a_fire == (a_g_req != '0)))
  else chk_fail($sformatf("%m: group grant %b for requests %b", a_g_sel, a_g_req));

  a_payload_type :
  assert property (@(posedge clk) disable iff (chk_off) a_fire |-> a_type == GROUP_TYPE[$clog2(
      int'(a_g_sel)
  )])
  else chk_fail($sformatf("%m: event type %0d for group grant %b", a_type, a_g_sel));

  a_hazard :
  assert property (@(posedge clk) disable iff (chk_off) !(ms_res_ready && hazard(
      ms_res_ctx
  )) && !(ds_done_ready && hazard(
      ds_done_ctx
  )) && !(sd_rd_drop_ready && hazard(
      sd_rd_drop_ctx
  )) && !(bc_res_ready && hazard(
      bc_res_ctx
  )) && !((a_g_sel[4] || a_g_sel[0]) && hazard(
      a_i0
  )))
  else chk_fail($sformatf("%m: event of context %0d taken while stage B holds it", a_i0));

endmodule

bind bnf_rcv_evt_sel bnf_rcv_evt_sel_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_BF   (NUM_BF),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_rcv_evt_sel_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ph_cw_valid     (ph_cw_valid),
    .ph_cw_ready     (ph_cw_ready),
    .bf_res_valid    (bf_res_valid),
    .bf_res_ready    (bf_res_ready),
    .ms_res_valid    (ms_res_valid),
    .ms_res_ready    (ms_res_ready),
    .ms_res_ctx      (ms_res_ctx),
    .ds_done_valid   (ds_done_valid),
    .ds_done_ready   (ds_done_ready),
    .ds_done_ctx     (ds_done_ctx),
    .bc_res_valid    (bc_res_valid),
    .bc_res_ready    (bc_res_ready),
    .bc_res_ctx      (bc_res_ctx),
    .sd_rd_drop_valid(sd_rd_drop_valid),
    .sd_rd_drop_ready(sd_rd_drop_ready),
    .sd_rd_drop_ctx  (sd_rd_drop_ctx),
    .dd_valid        (dd_valid),
    .dd_ready        (dd_ready),
    .b_valid         (b_valid),
    .b_i0            (b_i0),
    .b_i1            (b_i1),
    .a_g_req         (a_g_req),
    .a_g_sel         (a_g_sel),
    .a_fire          (a_fire),
    .a_type          (a_type),
    .a_i0            (a_i0)
);
