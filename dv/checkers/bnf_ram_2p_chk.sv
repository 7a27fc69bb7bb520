// bnf_ram_2p_chk: bound checker of bnf_ram_2p.
//
// Checks that a read and a write never address the same word in one cycle (users forward or
// stall), that addresses are in range and controls known, and compares rd_data with a reference
// memory: after a read, rd_data must equal the word last written at that address (when it was
// written) in every cycle until the next read. The cell has no reset, so checking starts two
// clock edges into the simulation, after the users' resets have taken effect.
module bnf_ram_2p_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        WIDTH-1:0] wr_data,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr,
    input logic [        WIDTH-1:0] rd_data
);

  import bnf_chk_pkg::chk_fail;

  logic [1:0] warm_q;

  initial warm_q = 2'd0;
  logic                    active;
  logic        [WIDTH-1:0] model       [int unsigned];
  logic                    exp_known;
  logic        [WIDTH-1:0] exp_rd_data;
  int unsigned             exp_addr;

  assign active = (warm_q == 2'd2);

  function automatic void model_put(input int unsigned a, input logic [WIDTH-1:0] d);
    model[a] = d;
  endfunction

  always @(posedge clk) begin
    if (!active) begin
      warm_q    <= warm_q + 2'd1;
      exp_known <= 1'b0;
    end else begin
      if (exp_known && rd_data !== exp_rd_data) begin
        chk_fail($sformatf(
                 "%m: rd_data %h, expected %h (address %0d)", rd_data, exp_rd_data, exp_addr));
      end
      if (rd_en) begin
        exp_known   <= model.exists(int'(rd_addr)) && !(wr_en && wr_addr == rd_addr);
        exp_rd_data <= model.exists(int'(rd_addr)) ? model[int'(rd_addr)] : '0;
        exp_addr    <= int'(rd_addr);
      end
      if (wr_en) begin
        model_put(int'(wr_addr), wr_data);
      end
    end
  end

  a_no_collision :
  assert property (@(posedge clk) active |-> !(wr_en && rd_en && wr_addr == rd_addr))
  else chk_fail($sformatf("%m: read and write of address %0d in one cycle", rd_addr));

  a_wr_addr_range :
  assert property (@(posedge clk) active && wr_en |-> int'(wr_addr) < DEPTH)
  else chk_fail($sformatf("%m: write address %0d out of range", wr_addr));

  a_rd_addr_range :
  assert property (@(posedge clk) active && rd_en |-> int'(rd_addr) < DEPTH)
  else chk_fail($sformatf("%m: read address %0d out of range", rd_addr));

  a_ctrl_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      {wr_en, rd_en}
  ) && (!wr_en || !$isunknown(
      wr_addr
  )) && (!rd_en || !$isunknown(
      rd_addr
  )))
  else chk_fail($sformatf("%m: unknown enable or address"));

endmodule

bind bnf_ram_2p bnf_ram_2p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bnf_ram_2p_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .rd_data(rd_data)
);
