// bnf_ldpc_bf_store_chk: bound checker of bnf_ldpc_bf_store.
//
// Checks that the ingest and the decode engine never own the buffer at once, that the hard-bit
// RAM is never read and written at one address in one cycle (the pass keeps its read and write
// two columns apart), that no syndrome lane commits while nobody owns the buffer, and that the
// zero detect's result is known after reset.
module bnf_ldpc_bf_store_chk #(
    parameter int Z_MAX  = 128,
    parameter int BC_MAX = 144,
    parameter int BR_MAX = 14,
    parameter int LANES  = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      own_ig,
    input logic                      own_dc,
    input logic [               3:0] bs_cm_valid,
    input logic                      bs_wr_en,
    input logic [$clog2(BC_MAX)-1:0] bs_wr_addr,
    input logic                      dc_rd_en,
    input logic [$clog2(BC_MAX)-1:0] dc_rd_addr,
    input logic                      zd_valid,
    input logic                      zd_nonzero
);

  import bnf_chk_pkg::chk_fail;

  logic active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(own_ig && own_dc))
  else chk_fail($sformatf("%m: ingest and decode engine own the buffer at once"));

  a_ram_rw :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bs_wr_en && own_dc && dc_rd_en && bs_wr_addr == dc_rd_addr))
  else chk_fail($sformatf("%m: hard-bit RAM read and written at address %0d", dc_rd_addr));

  a_no_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !own_ig && !own_dc |-> bs_cm_valid == '0
      && !bs_wr_en)
  else chk_fail($sformatf("%m: syndrome commit or RAM write while nobody owns the buffer"));

  a_zd_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      zd_valid
  ) && (!zd_valid || !$isunknown(
      zd_nonzero
  )))
  else chk_fail($sformatf("%m: unknown zero detect"));

endmodule

bind bnf_ldpc_bf_store bnf_ldpc_bf_store_chk #(
    .Z_MAX (Z_MAX),
    .BC_MAX(BC_MAX),
    .BR_MAX(BR_MAX),
    .LANES (LANES)
) u_bnf_ldpc_bf_store_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .own_ig     (own_ig),
    .own_dc     (own_dc),
    .bs_cm_valid(bs_cm_valid),
    .bs_wr_en   (bs_wr_en),
    .bs_wr_addr (bs_wr_addr),
    .dc_rd_en   (dc_rd_en),
    .dc_rd_addr (dc_rd_addr),
    .zd_valid   (zd_valid),
    .zd_nonzero (zd_nonzero)
);
