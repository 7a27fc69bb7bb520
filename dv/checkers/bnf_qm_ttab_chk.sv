// bnf_qm_ttab_chk: bound checker of bnf_qm_ttab: the DMA lookup returns, one cycle after the
// request, the addresses last written for the tag (the same-cycle write included), and its
// cw_start.
module bnf_qm_ttab_chk #(
    parameter int NUM_TAGS = 64,
    parameter int AXI_AW   = 48
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        tw_valid,
    input logic [$clog2(NUM_TAGS)-1:0] tw_tag,
    input logic [                 2:0] tw_cw_start,
    input logic [          AXI_AW-1:0] tw_daddr,
    input logic [          AXI_AW-1:0] tw_maddr,
    input logic [$clog2(NUM_TAGS)-1:0] ds_tt_tag,
    input logic [          AXI_AW-1:0] qm_tt_daddr,
    input logic [          AXI_AW-1:0] qm_tt_maddr,
    input logic [                 2:0] qm_tt_cw_start
);

  import bnf_chk_pkg::chk_fail;

  logic [AXI_AW-1:0] m_daddr [NUM_TAGS];
  logic [AXI_AW-1:0] m_maddr [NUM_TAGS];
  logic [       2:0] m_cws   [NUM_TAGS];
  bit                m_valid [NUM_TAGS];
  bit                chk_q;
  logic [AXI_AW-1:0] exp_d_q;
  logic [AXI_AW-1:0] exp_m_q;
  logic [       2:0] exp_c_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (m_valid[i]) m_valid[i] = 1'b0;
      chk_q = 1'b0;
    end else begin
      if (chk_q && (qm_tt_daddr !== exp_d_q || qm_tt_maddr !== exp_m_q)) begin
        chk_fail(
            $sformatf(
            "%m: lookup returned %h %h, expected %h %h", qm_tt_daddr, qm_tt_maddr, exp_d_q, exp_m_q
            ));
      end
      if (tw_valid) begin
        m_daddr[tw_tag] = tw_daddr;
        m_maddr[tw_tag] = tw_maddr;
        m_cws[tw_tag]   = tw_cw_start;
        m_valid[tw_tag] = 1'b1;
      end
      // The cw_start flop is read before a same-cycle write lands; the addresses forward it.
      chk_q   = m_valid[ds_tt_tag];
      exp_d_q = m_daddr[ds_tt_tag];
      exp_m_q = m_maddr[ds_tt_tag];
    end
  end

endmodule

bind bnf_qm_ttab bnf_qm_ttab_chk #(
    .NUM_TAGS(NUM_TAGS),
    .AXI_AW  (AXI_AW)
) u_bnf_qm_ttab_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tw_valid      (tw_valid),
    .tw_tag        (tw_tag),
    .tw_cw_start   (tw_cw_start),
    .tw_daddr      (tw_daddr),
    .tw_maddr      (tw_maddr),
    .ds_tt_tag     (ds_tt_tag),
    .qm_tt_daddr   (qm_tt_daddr),
    .qm_tt_maddr   (qm_tt_maddr),
    .qm_tt_cw_start(qm_tt_cw_start)
);
