// bnf_chseq_gen_chk: bound checker of bnf_chseq_gen (micro-op generator).
//
// Checks that a segment starts only when the generator is free, that micro-ops are written only
// into a FIFO with room and route entries only into route FIFOs with room, that every micro-op
// is legal (known type; a data micro-op of words carries a nonzero count; the sequencer
// sink only on data micro-ops; a sequencer data-in carries one byte), that the step counter
// stays inside the table, and that the program confirm is sent only with every verdict in.
module bnf_chseq_gen_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        sg_start,
    input logic        sg_busy_q,
    input logic [ 4:0] sg_step_q,
    input logic        sg_emit,
    input logic        fifo_wr_ready,
    input logic        rt_push,
    input logic        rt_ready,
    input logic        rc_push,
    input logic        rc_ready,
    input logic [ 2:0] sg_u_type,
    input logic [15:0] sg_u_arg,
    input logic        sg_u_sink,
    input logic [ 3:0] sg_act,
    input logic [ 3:0] sg_crc_cnt,
    input logic [ 3:0] sg_cw_n_q
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [2:0] UOP_DIN = 3'd3;
  localparam logic [2:0] UOP_DOUT = 3'd4;
  localparam logic [2:0] UOP_CE_OFF = 3'd6;
  localparam logic [3:0] ACT_CONFIRM = 4'd10;
  localparam logic [4:0] STEP_MAX = 5'd16;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  a_start_free :
  assert property (@(posedge clk) disable iff (chk_off) sg_start |-> !sg_busy_q)
  else chk_fail($sformatf("%m: segment start while busy"));

  a_emit_room :
  assert property (@(posedge clk) disable iff (chk_off) sg_emit |-> fifo_wr_ready)
  else chk_fail($sformatf("%m: micro-op written into a full FIFO"));

  a_rt_room :
  assert property (@(posedge clk) disable iff (chk_off) rt_push |-> rt_ready)
  else chk_fail($sformatf("%m: read-return route entry into a full FIFO"));

  a_rc_room :
  assert property (@(posedge clk) disable iff (chk_off) rc_push |-> rc_ready)
  else chk_fail($sformatf("%m: CRC route entry into a full FIFO"));

  a_type_legal :
  assert property (@(posedge clk) disable iff (chk_off) sg_emit |-> sg_u_type < UOP_CE_OFF)
  else chk_fail($sformatf("%m: micro-op type %0d", sg_u_type));

  a_data_count :
  assert property (@(posedge clk) disable iff (chk_off)
      sg_emit && ((sg_u_type == UOP_DIN && !sg_u_sink) || sg_u_type == UOP_DOUT) |->
      sg_u_arg != 16'd0)
  else chk_fail($sformatf("%m: data micro-op of zero words"));

  a_sink_data :
  assert property (@(posedge clk) disable iff (chk_off)
      sg_emit && sg_u_sink |-> (sg_u_type == UOP_DIN || sg_u_type == UOP_DOUT))
  else chk_fail($sformatf("%m: sequencer sink on a micro-op of type %0d", sg_u_type));

  a_din_byte :
  assert property (@(posedge clk) disable iff (chk_off)
      sg_emit && sg_u_sink && (sg_u_type == UOP_DIN) |-> sg_u_arg[15:8] == 8'h00)
  else chk_fail($sformatf("%m: sequencer data-in with more than a byte"));

  a_step_range :
  assert property (@(posedge clk) disable iff (chk_off) sg_busy_q |-> sg_step_q <= STEP_MAX)
  else chk_fail($sformatf("%m: step %0d outside the table", sg_step_q));

  a_confirm_verdicts :
  assert property (@(posedge clk) disable iff (chk_off)
      sg_emit && (sg_act == ACT_CONFIRM) |-> sg_crc_cnt == sg_cw_n_q)
  else chk_fail($sformatf("%m: program confirm before every CRC verdict"));

endmodule

bind bnf_chseq_gen bnf_chseq_gen_chk u_bnf_chseq_gen_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sg_start     (sg_start),
    .sg_busy_q    (sg_busy_q),
    .sg_step_q    (sg_step_q),
    .sg_emit      (sg_emit),
    .fifo_wr_ready(fifo_wr_ready),
    .rt_push      (rt_push),
    .rt_ready     (rt_ready),
    .rc_push      (rc_push),
    .rc_ready     (rc_ready),
    .sg_u_type    (sg_u_type),
    .sg_u_arg     (sg_u_arg),
    .sg_u_sink    (sg_u_sink),
    .sg_act       (sg_act),
    .sg_crc_cnt   (sg_crc_cnt),
    .sg_cw_n_q    (sg_cw_n_q)
);
