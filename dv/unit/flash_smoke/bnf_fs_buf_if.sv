// bnf_fs_buf_if: one channel's buffer agent port (PHY adapter and sequencer allocation), for the
// flash smoke test's buffer model.
interface bnf_fs_buf_if #(
    parameter int SLOT_W = 7,
    parameter int WORD_W = 8,
    parameter int W      = 128
) (
    input logic clk
);
  // allocation (sequencer)
  logic              alloc_valid;
  logic              alloc_ready;
  logic              alloc_pool;
  logic [       3:0] alloc_n;
  logic              agnt_valid;
  logic [SLOT_W-1:0] agnt_slot;
  // recovery lane of the allocation (progress requests), grants on agnt_slot
  logic              rc_alloc_valid;
  logic              rc_alloc_ready;
  logic [       3:0] rc_alloc_n;
  logic              rc_agnt_valid;
  // read request and data
  logic              rreq_valid;
  logic              rreq_ready;
  logic [SLOT_W-1:0] rreq_slot;
  logic [WORD_W-1:0] rreq_word;
  logic [WORD_W-1:0] rreq_len;
  logic              rdat_valid;
  logic              rdat_ready;
  logic [     W-1:0] rdat_data;
  logic              rdat_last;
  // write
  logic              wr_valid;
  logic              wr_ready;
  logic [SLOT_W-1:0] wr_slot;
  logic [WORD_W-1:0] wr_word;
  logic [     W-1:0] wr_data;
  // free
  logic              free_valid;
  logic              free_ready;
  logic [SLOT_W-1:0] free_slot;
endinterface
