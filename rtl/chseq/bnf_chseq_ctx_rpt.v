// bnf_chseq_ctx_rpt: result and report fields of one sequencer engine.
//
// Function: keeps the operation's result status (the highest-precedence failure code of the
//   operation, "Interfaces", "Status codes": DIE_OFFLINE, TIMEOUT, INT_DATA_ERR, PROG_FAIL,
//   ERASE_FAIL), the offline flag of its done, and the status, ID or feature bytes of its
//   data-out segments (byte i of a segment into [8i +: 8]) (specification: "Channel sequencer",
//   "Operation sequences", "Errors").
// Handshakes: none; the engine's flow decisions drive rp_fail / rp_status_chk / rp_offline.
// Latency: registers; a status byte read in cycle t is in rp_result at t+1.
// Timing: two 3-bit precedence ranks compared; an 8-bit status fail-bit test.
`include "bnf_assert.vh"

module bnf_chseq_ctx_rpt (
    // clock and reset
    input  wire        clk,
    input  wire        rst_n,
    // operation load
    input  wire        rp_ld,
    input  wire        rp_ld_offline,
    // flow events
    input  wire        rp_fail,
    input  wire [ 7:0] rp_fail_code,
    input  wire        rp_status_chk,
    input  wire        rp_prog,
    input  wire        rp_offline_set,
    // data-out bytes of the engine's segments
    input  wire        rp_seg_end,
    input  wire        rp_st,
    input  wire [ 7:0] rp_st_data,
    // report fields
    output wire [ 7:0] rp_result,
    output wire        rp_offline,
    output wire [31:0] rp_data
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Precedence of the failure codes of one done (lower wins); "Interfaces", "Status codes".
  function [2:0] f_rank(input [7:0] st);
    begin
      case (st)
        ST_DIE_OFFLINE:  f_rank = 3'd1;
        ST_TIMEOUT:      f_rank = 3'd2;
        ST_INT_DATA_ERR: f_rank = 3'd3;
        ST_PROG_FAIL:    f_rank = 3'd4;
        ST_ERASE_FAIL:   f_rank = 3'd5;
        default:         f_rank = 3'd7;
      endcase
    end
  endfunction

  reg  [ 7:0] rp_result_q;
  reg         rp_offline_q;
  reg  [31:0] rp_data_q;
  reg  [ 1:0] rp_st_idx_q;
  wire [ 2:0] rp_rank_new;
  wire [ 2:0] rp_rank_old;
  wire        rp_fail_wins;

  assign rp_rank_new  = f_rank(rp_fail_code);
  assign rp_rank_old  = f_rank(rp_result_q);
  assign rp_fail_wins = (rp_rank_new < rp_rank_old);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_result_q <= ST_OK;
    end else if (rp_ld) begin
      rp_result_q <= rp_ld_offline ? ST_DIE_OFFLINE : ST_OK;
    end else if (rp_fail && rp_fail_wins) begin
      rp_result_q <= rp_fail_code;
    end else if (rp_status_chk && rp_st_data[NSTAT_FAIL] && (rp_result_q == ST_OK)) begin
      rp_result_q <= rp_prog ? ST_PROG_FAIL : ST_ERASE_FAIL;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_offline_q <= 1'b0;
    end else if (rp_ld) begin
      rp_offline_q <= rp_ld_offline;
    end else if (rp_offline_set) begin
      rp_offline_q <= 1'b1;
    end
  end

  // Status, ID and feature bytes: byte i of the segment's data-out into [8i +: 8].
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rp_st_idx_q <= 2'd0;
    end else if (rp_seg_end) begin
      rp_st_idx_q <= 2'd0;
    end else if (rp_st) begin
      rp_st_idx_q <= rp_st_idx_q + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rp_ld) begin
      rp_data_q <= 32'h0;
    end else if (rp_st) begin
      rp_data_q[rp_st_idx_q*8+:8] <= rp_st_data;
    end
  end

  assign rp_result  = rp_result_q;
  assign rp_offline = rp_offline_q;
  assign rp_data    = rp_data_q;

endmodule
