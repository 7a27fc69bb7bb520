// bnf_ldpc_ms_out_chk: bound checker of bnf_ldpc_ms_out (write-back flow control).
//
// Checks that a word push never finds the FIFO full (the read credit rule), that the words of
// one write-back are numbered 0, 1, ... in order on the port, that a write-back writes
// ceil(K_b * Z / W) words, and that out_done comes only once every word has left.
module bnf_ldpc_ms_out_chk #(
    parameter int Z_MAX  = 128,
    parameter int BC_MAX = 144,
    parameter int AXI_DW = 128
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       out_go,
    input logic [                                9:0] out_go_k_b,
    input logic [                                3:0] out_go_z_log2,
    input logic                                       out_done,
    input logic                                       push,
    input logic                                       push_ready,
    input logic                                       ms_wr_valid,
    input logic                                       ms_wr_ready,
    input logic [$clog2(BC_MAX * Z_MAX / AXI_DW)-1:0] ms_wr_word
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  int n_words;
  int exp_words;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_words   <= 0;
      exp_words <= 0;
    end else if (!chk_off) begin
      if (out_go) begin
        n_words   <= 0;
        exp_words <= ((int'(out_go_k_b) << out_go_z_log2) + AXI_DW - 1) / AXI_DW;
      end else if (ms_wr_valid && ms_wr_ready) begin
        if (int'(ms_wr_word) != n_words) begin
          chk_fail($sformatf("%m: word %0d written, expected word %0d", ms_wr_word, n_words));
        end
        n_words <= n_words + 1;
      end
      if (out_done && n_words != exp_words) begin
        chk_fail($sformatf("%m: write-back of %0d words, expected %0d", n_words, exp_words));
      end
    end
  end

  a_push_room :
  assert property (@(posedge clk) disable iff (chk_off) push |-> push_ready)
  else chk_fail($sformatf("%m: word pushed into a full FIFO"));

  a_done_empty :
  assert property (@(posedge clk) disable iff (chk_off) out_done |-> !ms_wr_valid)
  else chk_fail($sformatf("%m: out_done with a word still waiting"));

endmodule

bind bnf_ldpc_ms_out bnf_ldpc_ms_out_chk #(
    .Z_MAX (Z_MAX),
    .BC_MAX(BC_MAX),
    .AXI_DW(AXI_DW)
) u_bnf_ldpc_ms_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_go       (out_go),
    .out_go_k_b   (out_go_k_b),
    .out_go_z_log2(out_go_z_log2),
    .out_done     (out_done),
    .push         (ou_push),
    .push_ready   (ou_fifo_wr_ready),
    .ms_wr_valid  (ms_wr_valid),
    .ms_wr_ready  (ms_wr_ready),
    .ms_wr_word   (ms_wr_word)
);
