// Signals of the stripe staging testbench (bnf_xor_dma_tb): the DMA host-to-slot half's job,
// buffer, AXI read, encoder and report ports, and the context state levels it reads.
interface bnf_xor_dma_if #(
    parameter int W = 128,
    parameter int WORD_W = 8,
    parameter int SLOT_W = 4,
    parameter int TAG_W = 3,
    parameter int XOR_CTX = 4
) (
    input logic clk
);
  logic                 rst_n;
  logic                 qm_h2s_valid;
  logic                 qm_h2s_ready;
  logic [    TAG_W-1:0] qm_h2s_tag;
  logic [         47:0] qm_h2s_daddr;
  logic [         47:0] qm_h2s_maddr;
  logic [          3:0] qm_h2s_cw_cnt;
  logic [          1:0] qm_h2s_xmode;
  logic [          3:0] qm_h2s_xctx;
  logic [          4:0] qm_h2s_xcnt;
  logic                 dh_alloc_valid;
  logic                 dh_alloc_ready;
  logic [          3:0] dh_alloc_n;
  logic                 dh_agnt_valid;
  logic [   SLOT_W-1:0] dh_agnt_slot;
  logic                 dh_wr_valid;
  logic                 dh_wr_ready;
  logic [   SLOT_W-1:0] dh_wr_slot;
  logic [   WORD_W-1:0] dh_wr_word;
  logic [        W-1:0] dh_wr_data;
  logic                 dh_free_valid;
  logic                 dh_free_ready;
  logic [   SLOT_W-1:0] dh_free_slot;
  logic                 dh_ar_valid;
  logic                 dh_ar_ready;
  logic [         47:0] dh_ar_addr;
  logic [          7:0] dh_ar_len;
  logic                 dh_r_valid;
  logic                 dh_r_ready;
  logic [        W-1:0] dh_r_data;
  logic [          1:0] dh_r_resp;
  logic                 dh_r_last;
  logic                 enc_job_valid;
  logic                 enc_job_ready;
  logic [   SLOT_W-1:0] enc_job_slot;
  logic                 enc_done_valid;
  logic                 enc_done_ready;
  logic [   SLOT_W-1:0] enc_done_slot;
  logic                 dh_stg_valid;
  logic                 dh_stg_ready;
  logic [    TAG_W-1:0] dh_stg_tag;
  logic [          2:0] dh_stg_cw;
  logic [   SLOT_W-1:0] dh_stg_slot;
  logic                 dh_stg_err;
  logic                 dh_stg_sinc;
  logic                 qm_abort_valid;
  logic [    TAG_W-1:0] qm_abort_tag;
  logic                 dh_tt_req;
  logic                 dh_tt_aborted;
  logic [XOR_CTX*5-1:0] xs_count;
  logic [  XOR_CTX-1:0] xs_broken;
endinterface
