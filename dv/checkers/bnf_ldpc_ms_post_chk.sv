// bnf_ldpc_ms_post_chk: bound checker of bnf_ldpc_ms_post (posterior bank port sharing).
//
// Each bank's read port serves the decode read (I1) or the write-back read, its write port the
// decode write (W3) or the LLR load: the checker fails when both users of a port address one
// bank in a cycle, when a decode read and a decode write address one word of a bank in a cycle
// (the hazard logic forwards or stalls instead), and on unknown port controls.
module bnf_ldpc_ms_post_chk #(
    parameter int BC_MAX = 144,
    parameter int CPC    = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic [                     CPC-1:0] i1_rd_en,
    input logic                                i1_ctx,
    input logic [CPC*$clog2(BC_MAX / CPC)-1:0] i1_rd_addr,
    input logic [                     CPC-1:0] w3_wr_en,
    input logic                                w3_ctx,
    input logic [CPC*$clog2(BC_MAX / CPC)-1:0] w3_addr,
    input logic                                ld_en,
    input logic                                ld_ctx,
    input logic                                ld_lane,
    input logic                                wb_rd_en,
    input logic                                wb_ctx,
    input logic                                wb_lane
);

  import bnf_chk_pkg::chk_fail;

  localparam int BAW = $clog2(BC_MAX / CPC);

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  for (genvar l = 0; l < CPC; l++) begin : g_lane
    a_rd_share :
    assert property (@(posedge clk) disable iff (chk_off)
        i1_rd_en[l] && wb_rd_en |-> !(wb_ctx == i1_ctx && int'(wb_lane) == l))
    else chk_fail($sformatf("%m: decode and write-back read one bank (lane %0d)", l));

    a_wr_share :
    assert property (@(posedge clk) disable iff (chk_off)
        w3_wr_en[l] && ld_en |-> !(ld_ctx == w3_ctx && int'(ld_lane) == l))
    else chk_fail($sformatf("%m: decode write and load write one bank (lane %0d)", l));

    a_rw_word :
    assert property (@(posedge clk) disable iff (chk_off)
        i1_rd_en[l] && w3_wr_en[l] && i1_ctx == w3_ctx |->
        i1_rd_addr[l*BAW+:BAW] != w3_addr[l*BAW+:BAW])
    else chk_fail($sformatf("%m: lane %0d read and write of one posterior word", l));
  end

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {i1_rd_en, w3_wr_en, ld_en, wb_rd_en}
  ))
  else chk_fail($sformatf("%m: unknown bank port control"));

endmodule

bind bnf_ldpc_ms_post bnf_ldpc_ms_post_chk #(
    .BC_MAX(BC_MAX),
    .CPC   (CPC)
) u_bnf_ldpc_ms_post_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .i1_rd_en  (i1_rd_en),
    .i1_ctx    (i1_ctx),
    .i1_rd_addr(i1_rd_addr),
    .w3_wr_en  (w3_wr_en),
    .w3_ctx    (w3_ctx),
    .w3_addr   (w3_addr),
    .ld_en     (ld_en),
    .ld_ctx    (ld_ctx),
    .ld_lane   (ld_lane),
    .wb_rd_en  (wb_rd_en),
    .wb_ctx    (wb_ctx),
    .wb_lane   (wb_lane)
);
