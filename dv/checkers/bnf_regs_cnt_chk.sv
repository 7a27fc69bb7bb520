// bnf_regs_cnt_chk: bound checker of bnf_regs_cnt.
//
// CYCLES_LO advances by one every cycle (zero after a clear); each PHY_WORDS and PHY_PAUSE
// counter steps by one exactly in the cycle after its event and holds otherwise (zero after a
// clear).
module bnf_regs_cnt_chk #(
    parameter int NUM_CH = 8
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 perf_clear,
    input logic [         31:0] pc_cyc_lo_q,
    input logic [   NUM_CH-1:0] ph_perf_word,
    input logic [NUM_CH*32-1:0] pc_phy_words_q,
    input logic [   NUM_CH-1:0] ph_pause,
    input logic [NUM_CH*32-1:0] pc_phy_pause_q
);

  import bnf_chk_pkg::chk_fail;

  a_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 pc_cyc_lo_q == ($past(
      perf_clear
  ) ? 32'd0 : $past(
      pc_cyc_lo_q
  ) + 32'd1))
  else chk_fail($sformatf("%m: CYCLES_LO did not advance by one"));

  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    a_phy_words :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 pc_phy_words_q[c*32+:32] == ($past(
        perf_clear
    ) ? 32'd0 : $past(
        pc_phy_words_q[c*32+:32]
    ) + {31'd0, $past(
        ph_perf_word[c]
    )}))
    else chk_fail($sformatf("%m: PHY_WORDS[%0d] did not follow its event", c));

    a_phy_pause :
    assert property (@(posedge clk) disable iff (!rst_n) ##1 pc_phy_pause_q[c*32+:32] == ($past(
        perf_clear
    ) ? 32'd0 : $past(
        pc_phy_pause_q[c*32+:32]
    ) + {31'd0, $past(
        ph_pause[c]
    )}))
    else chk_fail($sformatf("%m: PHY_PAUSE[%0d] did not follow its event", c));
  end

endmodule

bind bnf_regs_cnt bnf_regs_cnt_chk #(
    .NUM_CH(NUM_CH)
) u_bnf_regs_cnt_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .perf_clear    (perf_clear),
    .pc_cyc_lo_q   (pc_cyc_lo_q),
    .ph_perf_word  (ph_perf_word),
    .pc_phy_words_q(pc_phy_words_q),
    .ph_pause      (ph_pause),
    .pc_phy_pause_q(pc_phy_pause_q)
);
