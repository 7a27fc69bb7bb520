// bnf_ldpc_ms_chk: bound checker of bnf_ldpc_ms (port protocol and cross-unit rules).
//
// Checks the valid/ready rules on every port (source holds valid and payload until ready), no
// unknown control output after reset, that a job names a resident code, is accepted only while
// the combiner holds the pair's record (and takes it then), and loads the record's column count
// (no LLR stream when it is 0, the code never loaded), that sc_llr_last marks exactly column
// N_b - 1 of the
// load, that no job is accepted while the loader still takes a stream (an aborted job's rest
// included), that ms_code_busy covers the code of every context in use,
// that a context leaves DRAIN with none of its pending-write bits set, that the edge counters
// keep used <= offered, and that a failed decode writes nothing (no write-back while no context
// is in the write-back state).
module bnf_ldpc_ms_chk #(
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int NUM_CODES = 4,
    parameter int AXI_DW    = 128,
    parameter int CPC       = 2,
    parameter int BUF_SLOTS = 128
) (
    input logic                                               clk,
    input logic                                               rst_n,
    // job and LLR stream
    input logic                                               ms_job_valid,
    input logic                                               ms_job_ready,
    input logic                                               ms_job_soft,
    input logic [                      $clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    input logic [                                        1:0] ms_job_code,
    input logic [                      $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    input logic                                               sc_pair_valid,
    input logic [                                        9:0] sc_pair_n_b,
    input logic                                               ms_pair_take,
    input logic                                               sc_llr_valid,
    input logic                                               sc_llr_ready,
    input logic [                                Z_MAX*3-1:0] sc_llr_data,
    input logic                                               sc_llr_last,
    // result and write-back
    input logic                                               ms_res_valid,
    input logic                                               ms_res_ready,
    input logic [                      $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input logic                                               ms_res_ok,
    input logic [                                        5:0] ms_res_iter,
    input logic                                               ms_wr_valid,
    input logic                                               ms_wr_ready,
    input logic [                      $clog2(BUF_SLOTS)-1:0] ms_wr_slot,
    input logic [        $clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ms_wr_word,
    input logic [                                 AXI_DW-1:0] ms_wr_data,
    input logic [                              NUM_CODES-1:0] ms_code_busy,
    input logic [                                       31:0] ms_edges_used,
    input logic [                                       31:0] ms_edges_offered,
    // internal state
    input logic                                               ld_act,
    input logic [                         $clog2(BC_MAX)-1:0] ld_col,
    input logic [                         $clog2(BC_MAX)-1:0] ld_last_col,
    input logic [                                        2:0] cx_st0,
    input logic [                                        2:0] cx_st1,
    input logic [(NUM_CODES > 1 ? $clog2(NUM_CODES) : 1)-1:0] cx_code0,
    input logic [(NUM_CODES > 1 ? $clog2(NUM_CODES) : 1)-1:0] cx_code1,
    input logic [                           BC_MAX / CPC-1:0] pend0,
    input logic [                           BC_MAX / CPC-1:0] pend1,
    input logic [                           BC_MAX / CPC-1:0] pend2,
    input logic [                           BC_MAX / CPC-1:0] pend3
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DRAIN = 3'd3;
  localparam logic [2:0] ST_OUT = 3'd5;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  logic [BC_MAX/CPC-1:0] pend_ctx0;
  logic [BC_MAX/CPC-1:0] pend_ctx1;
  assign pend_ctx0 = (CPC > 1) ? (pend0 | pend1) : pend0;
  assign pend_ctx1 = (CPC > 1) ? (pend2 | pend3) : pend1;

  // Handshakes: the source holds valid and its payload until ready.
  a_job_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && !ms_job_ready |=> ms_job_valid &&
      $stable(
      {ms_job_soft, ms_job_wb_slot, ms_job_code, ms_job_ctx}
  ))
  else chk_fail($sformatf("%m: job dropped or changed before ready"));

  a_llr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      sc_llr_valid && !sc_llr_ready |=> sc_llr_valid && $stable(
      {sc_llr_data, sc_llr_last}
  ))
  else chk_fail($sformatf("%m: LLR beat dropped or changed before ready"));

  a_res_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_res_valid && !ms_res_ready |=> ms_res_valid &&
      $stable(
      {ms_res_ctx, ms_res_ok, ms_res_iter}
  ))
  else chk_fail($sformatf("%m: result dropped or changed before ready"));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_wr_valid && !ms_wr_ready |=> ms_wr_valid &&
      $stable(
      {ms_wr_slot, ms_wr_word, ms_wr_data}
  ))
  else chk_fail($sformatf("%m: write dropped or changed before ready"));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {ms_job_ready, sc_llr_ready, ms_res_valid, ms_wr_valid, ms_code_busy}
  ))
  else chk_fail($sformatf("%m: unknown value on a control output"));

  a_res_no_x :
  assert property (@(posedge clk) disable iff (chk_off) ms_res_valid |-> !$isunknown(
      {ms_res_ctx, ms_res_ok, ms_res_iter}
  ))
  else chk_fail($sformatf("%m: unknown result payload"));

  a_wr_no_x :
  assert property (@(posedge clk) disable iff (chk_off) ms_wr_valid |-> !$isunknown(
      {ms_wr_slot, ms_wr_word}
  ))
  else chk_fail($sformatf("%m: unknown write address"));

  a_job_code :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && ms_job_ready |-> (int'(ms_job_code) < NUM_CODES))
  else chk_fail($sformatf("%m: job for code %0d, beyond the resident codes", ms_job_code));

  // One decision per pair: the job waits for the combiner's record, takes it, and loads the
  // record's column count; a count of 0 (the code never loaded) takes no LLR stream.
  a_job_pair :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && ms_job_ready |-> sc_pair_valid && ms_pair_take)
  else chk_fail($sformatf("%m: job accepted without the combiner's pair record"));

  a_pair_take_job :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_pair_take |-> ms_job_valid && ms_job_ready)
  else chk_fail($sformatf("%m: pair record taken without a job"));

  a_job_unloaded :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && ms_job_ready && sc_pair_n_b == '0 |=> !ld_act)
  else chk_fail($sformatf("%m: a load started for a pair the combiner found never loaded"));

  a_job_load_len :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_job_valid && ms_job_ready && sc_pair_n_b != '0 |=> ld_act &&
      (int'(ld_last_col) == int'($past(
      sc_pair_n_b
  )) - 1))
  else chk_fail($sformatf("%m: load not started for the record's column count"));

  // The LLR stream: last on column N_b - 1 only, and no beat while no load is running.
  a_llr_last :
  assert property (@(posedge clk) disable iff (chk_off)
      sc_llr_valid && sc_llr_ready |-> sc_llr_last == (ld_col == ld_last_col))
  else chk_fail($sformatf("%m: sc_llr_last %0b on column %0d", sc_llr_last, ld_col));

  // The next job waits for the loader: an aborted job's remaining beats are taken first.
  a_job_loader_idle :
  assert property (@(posedge clk) disable iff (chk_off) ms_job_valid && ms_job_ready |-> !ld_act)
  else chk_fail($sformatf("%m: job accepted while the loader takes a stream"));

  a_llr_ready_load :
  assert property (@(posedge clk) disable iff (chk_off) sc_llr_ready |-> ld_act)
  else chk_fail($sformatf("%m: sc_llr_ready without a load"));

  // Code busy covers every context in use.
  a_busy0 :
  assert property (@(posedge clk) disable iff (chk_off)
      cx_st0 != ST_IDLE |-> ms_code_busy[cx_code0])
  else chk_fail($sformatf("%m: context 0 holds code %0d, not busy", cx_code0));

  a_busy1 :
  assert property (@(posedge clk) disable iff (chk_off)
      cx_st1 != ST_IDLE |-> ms_code_busy[cx_code1])
  else chk_fail($sformatf("%m: context 1 holds code %0d, not busy", cx_code1));

  // Every pending write has landed when a context leaves DRAIN.
  a_drain_pend0 :
  assert property (@(posedge clk) disable iff (chk_off)
      cx_st0 == ST_DRAIN ##1 cx_st0 != ST_DRAIN |-> pend_ctx0 == '0)
  else chk_fail($sformatf("%m: context 0 left DRAIN with pending writes %h", pend_ctx0));

  a_drain_pend1 :
  assert property (@(posedge clk) disable iff (chk_off)
      cx_st1 == ST_DRAIN ##1 cx_st1 != ST_DRAIN |-> pend_ctx1 == '0)
  else chk_fail($sformatf("%m: context 1 left DRAIN with pending writes %h", pend_ctx1));

  // Write-back only for a context in the write-back state (a failed decode writes nothing).
  a_wr_owner :
  assert property (@(posedge clk) disable iff (chk_off)
      ms_wr_valid |-> cx_st0 == ST_OUT || cx_st1 == ST_OUT)
  else chk_fail($sformatf("%m: buffer write with no context writing back"));

  a_edges :
  assert property (@(posedge clk) disable iff (chk_off) ms_edges_used <= ms_edges_offered)
  else chk_fail($sformatf("%m: edges used %0d above offered %0d", ms_edges_used, ms_edges_offered));

  // Coverage of the corner cases the tests must reach.
  c_two_decoding :
  cover property (@(posedge clk) disable iff (chk_off) cx_st0 == 3'd2 && cx_st1 == 3'd2);

  c_res_stall :
  cover property (@(posedge clk) disable iff (chk_off) ms_res_valid && !ms_res_ready);

endmodule

bind bnf_ldpc_ms bnf_ldpc_ms_chk #(
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .NUM_CODES(NUM_CODES),
    .AXI_DW   (AXI_DW),
    .CPC      (CPC),
    .BUF_SLOTS(BUF_SLOTS)
) u_bnf_ldpc_ms_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ms_job_valid    (ms_job_valid),
    .ms_job_ready    (ms_job_ready),
    .ms_job_soft     (ms_job_soft),
    .ms_job_wb_slot  (ms_job_wb_slot),
    .ms_job_code     (ms_job_code),
    .ms_job_ctx      (ms_job_ctx),
    .sc_pair_valid   (sc_pair_valid),
    .sc_pair_n_b     (sc_pair_n_b),
    .ms_pair_take    (ms_pair_take),
    .sc_llr_valid    (sc_llr_valid),
    .sc_llr_ready    (sc_llr_ready),
    .sc_llr_data     (sc_llr_data),
    .sc_llr_last     (sc_llr_last),
    .ms_res_valid    (ms_res_valid),
    .ms_res_ready    (ms_res_ready),
    .ms_res_ctx      (ms_res_ctx),
    .ms_res_ok       (ms_res_ok),
    .ms_res_iter     (ms_res_iter),
    .ms_wr_valid     (ms_wr_valid),
    .ms_wr_ready     (ms_wr_ready),
    .ms_wr_slot      (ms_wr_slot),
    .ms_wr_word      (ms_wr_word),
    .ms_wr_data      (ms_wr_data),
    .ms_code_busy    (ms_code_busy),
    .ms_edges_used   (ms_edges_used),
    .ms_edges_offered(ms_edges_offered),
    .ld_act          (u_load.ld_act_q),
    .ld_col          (u_load.ld_col_q),
    .ld_last_col     (u_load.ld_last_col_q),
    .cx_st0          (u_ctx.cx_st_q[0]),
    .cx_st1          (u_ctx.cx_st_q[1]),
    .cx_code0        (u_ctx.cx_code_q[0]),
    .cx_code1        (u_ctx.cx_code_q[1]),
    .pend0           (u_issue.is_pend_q[0]),
    .pend1           (u_issue.is_pend_q[1]),
    .pend2           (u_issue.is_pend_q[(CPC>1)?2 : 1]),
    .pend3           (u_issue.is_pend_q[(CPC>1)?3 : 1])
);
