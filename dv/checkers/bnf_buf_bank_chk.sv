// bnf_buf_bank_chk: bound checker of bnf_buf_bank.
//
// Checks that a bank grants at most one requester per cycle, only one that asks for it, and
// always one when any asks; that the class priority holds (PHY adapters, then codec ports, then
// the DMA); and that a read return follows a read access by exactly one cycle.
module bnf_buf_bank_chk #(
    parameter int NRD     = 15,
    parameter int NWR     = 13,
    parameter int NRD_PHY = 8,
    parameter int NWR_PHY = 8,
    parameter int W       = 128,
    parameter int ADDR_W  = 13,
    parameter int DEPTH   = 4608
) (
    input logic           clk,
    input logic           rst_n,
    input logic [NRD-1:0] rd_req,
    input logic [NRD-1:0] rd_gnt,
    input logic [NWR-1:0] wr_req,
    input logic [NWR-1:0] wr_gnt,
    input logic           ret_valid,
    input logic           bk_en_q,
    input logic           bk_we_q
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  logic phy_req;
  logic cod_req;
  logic phy_gnt;
  logic cod_gnt;

  assign phy_req = (rd_req[NRD_PHY-1:0] != '0) || (wr_req[NWR_PHY-1:0] != '0);
  assign cod_req = (rd_req[NRD-2:NRD_PHY] != '0) || (wr_req[NWR-2:NWR_PHY] != '0);
  assign phy_gnt = (rd_gnt[NRD_PHY-1:0] != '0) || (wr_gnt[NWR_PHY-1:0] != '0);
  assign cod_gnt = (rd_gnt[NRD-2:NRD_PHY] != '0) || (wr_gnt[NWR-2:NWR_PHY] != '0);

  a_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0({rd_gnt, wr_gnt}))
  else chk_fail($sformatf("%m: more than one grant: rd %b wr %b", rd_gnt, wr_gnt));

  a_gnt_to_req :
  assert property (@(posedge clk) disable iff (chk_off)
      ((rd_gnt & ~rd_req) == '0) && ((wr_gnt & ~wr_req) == '0))
  else chk_fail($sformatf("%m: grant to a requester that does not ask for this bank"));

  a_gnt_if_req :
  assert property (@(posedge clk) disable iff (chk_off)
      ({rd_req, wr_req} != '0) |-> ({rd_gnt, wr_gnt} != '0))
  else chk_fail($sformatf("%m: requests but no grant"));

  a_phy_first :
  assert property (@(posedge clk) disable iff (chk_off) phy_req |-> phy_gnt)
  else chk_fail($sformatf("%m: a PHY adapter asked but another class was granted"));

  a_codec_second :
  assert property (@(posedge clk) disable iff (chk_off) !phy_req && cod_req |-> cod_gnt)
  else chk_fail($sformatf("%m: a codec port asked but the DMA was granted"));

  a_ret_timing :
  assert property (@(posedge clk) disable iff (chk_off) ret_valid == $past(bk_en_q && !bk_we_q))
  else chk_fail($sformatf("%m: read return not one cycle after the read access"));

endmodule

bind bnf_buf_bank bnf_buf_bank_chk #(
    .NRD    (NRD),
    .NWR    (NWR),
    .NRD_PHY(NRD_PHY),
    .NWR_PHY(NWR_PHY),
    .W      (W),
    .ADDR_W (ADDR_W),
    .DEPTH  (DEPTH)
) u_bnf_buf_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rd_req   (rd_req),
    .rd_gnt   (rd_gnt),
    .wr_req   (wr_req),
    .wr_gnt   (wr_gnt),
    .ret_valid(ret_valid),
    .bk_en_q  (bk_en_q),
    .bk_we_q  (bk_we_q)
);
