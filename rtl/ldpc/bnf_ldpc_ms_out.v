// bnf_ldpc_ms_out: write-back of a decoded codeword's information part.
//
// Function: after out_go (context, K_b, z_log2, slot) reads block columns 0 .. K_b - 1 from the
//   context's banks (column j: lane j mod CPC, address j / CPC), takes the sign bit of each of
//   the Z posteriors (P < 0 is 1) and packs W / Z consecutive columns into one W-bit word, column
//   j at bit (j mod (W / Z)) * Z. Words leave through a bnf_fifo_sync to the buffer write port as
//   word 0, 1, ... of the slot. out_done pulses once the last word has been accepted.
// Flow control: a column is read only when the FIFO has room for every word in flight, so the
//   read pipeline never stalls; out_busy is high from out_go to out_done.
// Handshake: ms_wr_valid/ready, payload (slot, word, data) stable while valid.
// Latency: bank read in t, data registered in t + 1 (bnf_ldpc_ms_post), packed and pushed in
//   t + 2, on the port from t + 3.
`include "bnf_assert.vh"

module bnf_ldpc_ms_out #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer CPC       = 2,
    parameter integer AXI_DW    = 128,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                       clk,
    input  wire                                       rst_n,
    // start and completion
    input  wire                                       out_go,
    input  wire                                       out_go_ctx,
    input  wire [                                9:0] out_go_k_b,
    input  wire [                                3:0] out_go_z_log2,
    input  wire [              $clog2(BUF_SLOTS)-1:0] out_go_slot,
    output wire                                       out_busy,
    output wire                                       out_done,
    output wire                                       out_done_ctx,
    // bank read (data two cycles later)
    output wire                                       wb_rd_en,
    output wire                                       wb_ctx,
    output wire                                       wb_lane,
    output wire [           $clog2(BC_MAX / CPC)-1:0] wb_addr,
    input  wire [                        Z_MAX*8-1:0] wb_data,
    // buffer write port
    output wire                                       ms_wr_valid,
    input  wire                                       ms_wr_ready,
    output wire [              $clog2(BUF_SLOTS)-1:0] ms_wr_slot,
    output wire [$clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ms_wr_word,
    output wire [                         AXI_DW-1:0] ms_wr_data
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer W = AXI_DW;
  localparam integer WLOG = $clog2(AXI_DW);
  localparam [31:0] WLOG32 = WLOG;
  localparam integer PW = 8;
  localparam integer FIFO_D = 4;
  localparam integer FCW = 3;
  localparam integer FW = WORD_W + W;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_w, (1 << WLOG) == AXI_DW && AXI_DW % Z_MAX == 0)
  `BNF_ELAB_CHECK(g_chk_fifo, FIFO_D == 4 && FCW == 3)

  reg               ou_act_q;
  reg               ou_ctx_q;
  reg  [       9:0] ou_col_q;
  reg  [       9:0] ou_k_b_q;
  reg  [       3:0] ou_zl_q;
  reg  [SLOT_W-1:0] ou_slot_q;
  reg  [       1:0] ou_infl_q;
  reg  [WORD_W-1:0] ou_word_q;
  reg               ou_v1_q;
  reg               ou_v2_q;
  reg  [       9:0] ou_col1_q;
  reg  [       9:0] ou_col2_q;
  reg  [     W-1:0] ou_acc_q;
  wire [   FCW-1:0] ou_fifo_cnt;
  wire              ou_fifo_rd_valid;
  wire              ou_rd;
  wire              ou_push;
  wire              ou_all_read;

  assign ou_all_read = (ou_col_q == ou_k_b_q);
  assign ou_rd = ou_act_q && !ou_all_read && (({1'b0, ou_fifo_cnt} + {2'b00, ou_infl_q}) < 4'd4);

  // Column sequencing and words in flight (read issued, not yet pushed).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ou_act_q  <= 1'b0;
      ou_col_q  <= 10'd0;
      ou_infl_q <= 2'd0;
    end else begin
      if (out_go) begin
        ou_act_q <= 1'b1;
        ou_col_q <= 10'd0;
      end else if (out_done) begin
        ou_act_q <= 1'b0;
      end else if (ou_rd) begin
        ou_col_q <= ou_col_q + 1'b1;
      end
      if (ou_rd != ou_v2_q) begin
        ou_infl_q <= ou_rd ? ou_infl_q + 1'b1 : ou_infl_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (out_go) begin
      ou_ctx_q  <= out_go_ctx;
      ou_k_b_q  <= out_go_k_b;
      ou_zl_q   <= out_go_z_log2;
      ou_slot_q <= out_go_slot;
    end
  end

  assign wb_rd_en = ou_rd;
  assign wb_ctx   = ou_ctx_q;
  assign wb_lane  = (CPC > 1) ? ou_col_q[0] : 1'b0;
  assign wb_addr  = ou_col_q[COLW-1:CPC-1];

  // Read pipeline: data of a read in t is on wb_data in t + 2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ou_v1_q <= 1'b0;
      ou_v2_q <= 1'b0;
    end else begin
      ou_v1_q <= ou_rd;
      ou_v2_q <= ou_v1_q;
    end
  end

  always @(posedge clk) begin
    if (ou_rd) begin
      ou_col1_q <= ou_col_q;
    end
    if (ou_v1_q) begin
      ou_col2_q <= ou_col1_q;
    end
  end

  // Hard decisions of the column, masked to Z, placed in the word.
  wire [Z_MAX-1:0] ou_bits;
  wire [Z_MAX-1:0] ou_zmask;
  wire [    W-1:0] ou_bits_w;
  wire [      9:0] ou_cpw_m1;
  wire [      9:0] ou_pos_col;
  wire [ WLOG-1:0] ou_pos;
  wire [    W-1:0] ou_acc_next;
  wire             ou_word_end;

  genvar k;
  generate
    for (k = 0; k < Z_MAX; k = k + 1) begin : g_bit
      assign ou_bits[k]  = wb_data[k*PW+PW-1];
      assign ou_zmask[k] = ((k >> ou_zl_q) == 0);
    end
  endgenerate

  assign ou_bits_w   = {{(W - Z_MAX) {1'b0}}, ou_bits & ou_zmask};
  assign ou_cpw_m1   = (10'd1 << (WLOG32[3:0] - ou_zl_q)) - 1'b1;
  assign ou_pos_col  = ou_col2_q & ou_cpw_m1;
  assign ou_pos      = ou_pos_col[WLOG-1:0] << ou_zl_q;
  assign ou_acc_next = ((ou_pos_col == 10'd0) ? {W{1'b0}} : ou_acc_q) | (ou_bits_w << ou_pos);
  assign ou_word_end = (ou_pos_col == ou_cpw_m1) || (ou_col2_q == ou_k_b_q - 1'b1);
  assign ou_push     = ou_v2_q && ou_word_end;

  always @(posedge clk) begin
    if (ou_v2_q) begin
      ou_acc_q <= ou_acc_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ou_word_q <= {WORD_W{1'b0}};
    end else if (out_go) begin
      ou_word_q <= {WORD_W{1'b0}};
    end else if (ou_push) begin
      ou_word_q <= ou_word_q + 1'b1;
    end
  end

  // The FIFO has room for every word in flight, so a push always finds space.
  wire          ou_fifo_wr_ready;
  wire [FW-1:0] ou_fifo_rd_data;

  bnf_fifo_sync #(
      .WIDTH(FW),
      .DEPTH(FIFO_D)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ou_push),
      .wr_ready(ou_fifo_wr_ready),
      .wr_data ({ou_word_q, ou_acc_next}),
      .rd_valid(ou_fifo_rd_valid),
      .rd_ready(ms_wr_ready),
      .rd_data (ou_fifo_rd_data),
      .count   (ou_fifo_cnt)
  );

  assign ms_wr_valid  = ou_fifo_rd_valid;
  assign ms_wr_slot   = ou_slot_q;
  assign ms_wr_word   = ou_fifo_rd_data[W+:WORD_W];
  assign ms_wr_data   = ou_fifo_rd_data[0+:W];
  assign out_busy     = ou_act_q;
  assign out_done     = ou_act_q && ou_all_read && (ou_infl_q == 2'd0) && !ou_fifo_rd_valid;
  assign out_done_ctx = ou_ctx_q;

  wire ou_unused;
  assign ou_unused = ou_fifo_wr_ready;

endmodule
