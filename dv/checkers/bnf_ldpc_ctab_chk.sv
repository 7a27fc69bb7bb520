// bnf_ldpc_ctab_chk: bound checker of bnf_ldpc_ctab.
//
// Checks that the broadcast and the read port carry known values, that reads stay within the
// stored codes and columns, that no broadcast write lands on the column word being read in the
// same cycle (a code in use being rewritten, which the register file refuses), that the column
// assembly never passes four circulants, that every write other than header word 0 clears the
// code's loaded bit, and that loaded is known after reset.
module bnf_ldpc_ctab_chk #(
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int BR_MAX    = 14,
    parameter int NUM_CODES = 4,
    parameter int AXI_DW    = 128
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                ctab_wr_valid,
    input logic [                         1:0] ctab_wr_code,
    input logic [                        12:0] ctab_wr_addr,
    input logic [                        31:0] ctab_wr_data,
    input logic [               NUM_CODES-1:0] loaded,
    input logic                                rd_en,
    input logic [                         1:0] rd_code,
    input logic [          $clog2(BC_MAX)-1:0] rd_col,
    input logic                                ram_we,
    input logic [$clog2(NUM_CODES*BC_MAX)-1:0] ram_waddr,
    input logic [$clog2(NUM_CODES*BC_MAX)-1:0] ram_raddr,
    input logic [                         2:0] asm_pos,
    input logic                                asm_valid,
    input logic                                wr_valid_s1,
    input logic [                         1:0] wr_code_s1,
    input logic [                        12:0] wr_addr_s1
);

  import bnf_chk_pkg::chk_fail;

  localparam int CIRC_MAX = 4;

  logic active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  a_bcast_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      ctab_wr_valid
  ) && (!ctab_wr_valid || !$isunknown(
      {ctab_wr_code, ctab_wr_addr, ctab_wr_data}
  )))
  else chk_fail($sformatf("%m: unknown value on the code-table broadcast"));

  a_loaded_known :
  assert property (@(posedge clk) active |-> !$isunknown(loaded))
  else chk_fail($sformatf("%m: unknown loaded bits"));

  a_rd_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      rd_en
  ) && (!rd_en || !$isunknown(
      {rd_code, rd_col}
  )))
  else chk_fail($sformatf("%m: unknown read enable, code or column"));

  a_rd_range :
  assert property (@(posedge clk) active && rd_en |-> int'(rd_code) < NUM_CODES &&
      int'(rd_col) < BC_MAX)
  else chk_fail($sformatf("%m: read of code %0d column %0d outside the table", rd_code, rd_col));

  a_rd_loaded :
  assert property (@(posedge clk) active && rd_en && int'(rd_code) < NUM_CODES |->
      loaded[int'(rd_code)])
  else chk_fail($sformatf("%m: read of code %0d, which is not loaded", rd_code));

  a_no_rewrite_in_use :
  assert property (@(posedge clk) active && rd_en && ram_we |-> ram_waddr != ram_raddr)
  else
    chk_fail($sformatf("%m: broadcast write to the column word being read (word %0d)", ram_raddr));

  a_asm_pos :
  assert property (@(posedge clk) active && asm_valid |-> int'(asm_pos) <= CIRC_MAX)
  else chk_fail($sformatf("%m: column assembly at field %0d", asm_pos));

  generate
    for (genvar c = 0; c < NUM_CODES; c++) begin : g_code
      a_unload :
      assert property (@(posedge clk) active && wr_valid_s1 && wr_code_s1 == c &&
          wr_addr_s1 != 13'd0 |=> !loaded[c])
      else
        chk_fail($sformatf(
                 "%m: code %0d still loaded after a write of word %0d", c, $past(wr_addr_s1)));
    end
  endgenerate

endmodule

bind bnf_ldpc_ctab bnf_ldpc_ctab_chk #(
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .BR_MAX   (BR_MAX),
    .NUM_CODES(NUM_CODES),
    .AXI_DW   (AXI_DW)
) u_bnf_ldpc_ctab_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .ctab_wr_valid(ctab_wr_valid),
    .ctab_wr_code (ctab_wr_code),
    .ctab_wr_addr (ctab_wr_addr),
    .ctab_wr_data (ctab_wr_data),
    .loaded       (loaded),
    .rd_en        (rd_en),
    .rd_code      (rd_code),
    .rd_col       (rd_col),
    .ram_we       (ct_ram_we),
    .ram_waddr    (ct_ram_waddr),
    .ram_raddr    (ct_ram_raddr),
    .asm_pos      (ct_asm_pos_q),
    .asm_valid    (ct_asm_valid_q),
    .wr_valid_s1  (ct_wr_valid_s1),
    .wr_code_s1   (ct_wr_code_s1),
    .wr_addr_s1   (ct_wr_addr_s1)
);
