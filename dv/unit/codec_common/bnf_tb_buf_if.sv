// Buffer agent port as seen by the buffer-slot memory model: read request, read data and write
// handshakes ("Interfaces", "Buffer agent port"); the tb top connects the unit's <a>_ signals by
// name.
interface bnf_tb_buf_if
  import bnf_codec_tb_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n
);
  // read request (agent to buffer)
  logic                         rreq_valid;
  logic                         rreq_ready;
  logic            [SLOT_W-1:0] rreq_slot;
  logic            [WORD_W-1:0] rreq_word;
  logic            [WORD_W-1:0] rreq_len;
  // read data (buffer to agent)
  logic                         rdat_valid;
  logic                         rdat_ready;
  logic            [     W-1:0] rdat_data;
  logic                         rdat_last;
  // write (agent to buffer)
  logic                         wr_valid;
  logic                         wr_ready;
  logic            [SLOT_W-1:0] wr_slot;
  logic            [WORD_W-1:0] wr_word;
  logic            [     W-1:0] wr_data;
  longint unsigned              cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;
endinterface
