// bnf_rcv_evt_chk: bound checker of bnf_rcv_evt.
//
// Checks the one-hot selections (event group, queue push), that a selected source was
// requesting, that stage B never holds an event of the context stage C is writing (the hazard
// rule), that a moved context writes a new index and closes its old one, and that the source
// handshakes it takes follow the source rule (valid and payload held until ready).
module bnf_rcv_evt_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int NUM_TAGS    = 64,
    parameter int NUM_BF      = 2,
    parameter int BUF_SLOTS   = 128
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                  NUM_CH-1:0] ph_cw_valid,
    input logic [                  NUM_CH-1:0] ph_cw_ready,
    input logic [NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    input logic [NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    input logic [                  NUM_CH-1:0] ph_cw_rctx_vld,
    input logic [                  NUM_BF-1:0] bf_res_valid,
    input logic [                  NUM_BF-1:0] bf_res_ready,
    input logic [NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input logic                                ms_res_valid,
    input logic                                ms_res_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input logic                                ds_done_valid,
    input logic                                ds_done_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input logic                                sd_rd_drop_valid,
    input logic                                sd_rd_drop_ready,
    input logic [       $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    input logic [                         7:0] sd_rd_drop_status,
    input logic [                         6:0] a_g_req,
    input logic [                         6:0] a_g_sel,
    input logic                                b_valid_q,
    input logic                                c_valid_q,
    input logic [       $clog2(BUF_SLOTS)-1:0] b_i0_q,
    input logic [       $clog2(BUF_SLOTS)-1:0] b_i1_q,
    input logic [       $clog2(BUF_SLOTS)-1:0] c_i0_q,
    input logic [                         4:0] q_push,
    input logic                                cx_cl_en,
    input logic [       $clog2(BUF_SLOTS)-1:0] cx_cl_idx,
    input logic                                cx_wr_open,
    input logic [       $clog2(BUF_SLOTS)-1:0] cx_wr_idx
);

  import bnf_chk_pkg::chk_fail;

  localparam int SW = $clog2(BUF_SLOTS);

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_group_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(a_g_sel))
  else chk_fail($sformatf("%m: several event groups selected"));

  a_group_req :
  assert property (@(posedge clk) disable iff (chk_off)
      ((a_g_sel & ~a_g_req) == '0) && ((a_g_req != '0) == (a_g_sel != '0)))
  else chk_fail($sformatf("%m: selection %b does not match requests %b", a_g_sel, a_g_req));

  a_push_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(q_push))
  else chk_fail($sformatf("%m: several queues pushed by one event"));

  a_hazard :
  assert property (@(posedge clk) disable iff (chk_off)
      b_valid_q && c_valid_q |-> b_i0_q != c_i0_q && b_i1_q != c_i0_q)
  else chk_fail($sformatf("%m: stage B reads context %0d while stage C writes it", c_i0_q));

  a_move :
  assert property (@(posedge clk) disable iff (chk_off)
      cx_cl_en |-> c_valid_q && cx_wr_open && cx_wr_idx != cx_cl_idx)
  else chk_fail($sformatf("%m: a context closed without moving to a new index"));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_cw_source :
    assert property (@(posedge clk) disable iff (chk_off)
        ph_cw_valid[c] && !ph_cw_ready[c] |=> ph_cw_valid[c]
        && $stable(
        {ph_cw_slot[c*SW+:SW], ph_cw_rctx[c*SW+:SW], ph_cw_rctx_vld[c]}
    ))
    else chk_fail($sformatf("%m: ph_cw %0d dropped or changed before ready", c));
  end

  for (genvar d = 0; d < NUM_BF; d++) begin : g_bf
    a_bf_source :
    assert property (@(posedge clk) disable iff (chk_off)
        bf_res_valid[d] && !bf_res_ready[d] |=> bf_res_valid[d] && $stable(
        bf_res_ctx[d*SW+:SW]
    ))
    else chk_fail($sformatf("%m: bf_res %0d dropped or changed before ready", d));
  end

  a_ms_source :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_res_valid && !ms_res_ready |=> ms_res_valid && $stable(
      ms_res_ctx
  ))
  else chk_fail($sformatf("%m: ms_res dropped or changed before ready"));

  a_ds_source :
  assert property (@(posedge clk) disable iff (chk_off)
      ds_done_valid && !ds_done_ready |=> ds_done_valid && $stable(
      ds_done_ctx
  ))
  else chk_fail($sformatf("%m: ds_done dropped or changed before ready"));

  a_drop_source :
  assert property (@(posedge clk) disable iff (chk_off)
      sd_rd_drop_valid && !sd_rd_drop_ready |=> sd_rd_drop_valid && $stable(
      {sd_rd_drop_ctx, sd_rd_drop_status}
  ))
  else chk_fail($sformatf("%m: sd_rd_drop dropped or changed before ready"));

endmodule

bind bnf_rcv_evt bnf_rcv_evt_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .NUM_TAGS   (NUM_TAGS),
    .NUM_BF     (NUM_BF),
    .BUF_SLOTS  (BUF_SLOTS)
) u_bnf_rcv_evt_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ph_cw_valid      (ph_cw_valid),
    .ph_cw_ready      (ph_cw_ready),
    .ph_cw_slot       (ph_cw_slot),
    .ph_cw_rctx       (ph_cw_rctx),
    .ph_cw_rctx_vld   (ph_cw_rctx_vld),
    .bf_res_valid     (bf_res_valid),
    .bf_res_ready     (bf_res_ready),
    .bf_res_ctx       (bf_res_ctx),
    .ms_res_valid     (ms_res_valid),
    .ms_res_ready     (ms_res_ready),
    .ms_res_ctx       (ms_res_ctx),
    .ds_done_valid    (ds_done_valid),
    .ds_done_ready    (ds_done_ready),
    .ds_done_ctx      (ds_done_ctx),
    .sd_rd_drop_valid (sd_rd_drop_valid),
    .sd_rd_drop_ready (sd_rd_drop_ready),
    .sd_rd_drop_ctx   (sd_rd_drop_ctx),
    .sd_rd_drop_status(sd_rd_drop_status),
    .a_g_req          (a_g_req),
    .a_g_sel          (a_g_sel),
    .b_valid_q        (b_valid_q),
    .c_valid_q        (c_valid_q),
    .b_i0_q           (b_i0_q),
    .b_i1_q           (b_i1_q),
    .c_i0_q           (c_i0_q),
    .q_push           (q_push),
    .cx_cl_en         (cx_cl_en),
    .cx_cl_idx        (cx_cl_idx),
    .cx_wr_open       (cx_wr_open),
    .cx_wr_idx        (cx_wr_idx)
);
