// encbf_buf_if: one buffer agent port (read request, read data, write) of the smoke test.
interface encbf_buf_if
  import encbf_smoke_cfg_pkg::*;
(
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;
  logic              rreq_valid;
  logic              rreq_ready;
  logic [SLOT_W-1:0] rreq_slot;
  logic [WORD_W-1:0] rreq_word;
  logic [WORD_W-1:0] rreq_len;
  logic              rdat_valid;
  logic              rdat_ready;
  logic [AXI_DW-1:0] rdat_data;
  logic              rdat_last;
  logic              wr_valid;
  logic              wr_ready;
  logic [SLOT_W-1:0] wr_slot;
  logic [WORD_W-1:0] wr_word;
  logic [AXI_DW-1:0] wr_data;
endinterface
