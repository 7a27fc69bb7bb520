// bnf_ones_mon: passive monitor bound to bnf_top that records every codeword report of the PHY
// adapters with its ones count (ph_cw handshake: channel, chip enable, row, codeword, re-read
// flag, ph_cw_ones) into bnf_dec_mon_pkg::ones_q while bnf_dec_mon_pkg::ones_enable is set. It
// checks nothing itself: a test compares the counts with the reference model's prediction.
module bnf_ones_mon #(
    parameter int NUM_CH = 2,
    parameter int CE_W   = 1,
    parameter int CNT_W  = 15
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [      NUM_CH-1:0] ph_cw_valid,
    input logic [      NUM_CH-1:0] ph_cw_ready,
    input logic [   NUM_CH*20-1:0] ph_cw_row,
    input logic [    NUM_CH*3-1:0] ph_cw_cw,
    input logic [ NUM_CH*CE_W-1:0] ph_cw_ce,
    input logic [      NUM_CH-1:0] ph_cw_rctx_vld,
    input logic [NUM_CH*CNT_W-1:0] ph_cw_ones
);

  import bnf_dec_mon_pkg::*;

  longint unsigned cycle;
  initial cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (ones_enable && rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (ph_cw_valid[c] && ph_cw_ready[c]) begin
          ones_t e;
          e.ch = c;
          e.ce = int'(ph_cw_ce[c*CE_W+:CE_W]);
          e.row = int'(ph_cw_row[c*20+:20]);
          e.cw = int'(ph_cw_cw[c*3+:3]);
          e.rctx_vld = ph_cw_rctx_vld[c];
          e.ones = int'(ph_cw_ones[c*CNT_W+:CNT_W]);
          e.cycle = cycle;
          ones_q.push_back(e);
        end
      end
    end
  end

endmodule

// Bound into the RTL only: the gate-level netlist (BNF_GLS) has none of these internal names.
`ifndef BNF_GLS
bind bnf_top bnf_ones_mon #(
    .NUM_CH(NUM_CH),
    .CE_W  (CE_W),
    .CNT_W (CNT_W)
) u_bnf_ones_mon (
    .clk           (clk),
    .rst_n         (rst_n),
    .ph_cw_valid   (ph_cw_valid),
    .ph_cw_ready   (ph_cw_ready),
    .ph_cw_row     (ph_cw_row),
    .ph_cw_cw      (ph_cw_cw),
    .ph_cw_ce      (ph_cw_ce),
    .ph_cw_rctx_vld(ph_cw_rctx_vld),
    .ph_cw_ones    (ph_cw_ones)
);
`endif
