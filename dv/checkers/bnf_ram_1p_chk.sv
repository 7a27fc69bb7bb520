// bnf_ram_1p_chk: bound checker of bnf_ram_1p.
//
// Checks that the address is in range and the controls known on an access, and compares rdata
// with a reference memory: after a read, rdata must equal the word last written at that address
// (when it was written) in every cycle until the next read. The cell has no reset, so checking
// starts two clock edges into the simulation, after the users' resets have taken effect.
module bnf_ram_1p_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata
);

  import bnf_chk_pkg::chk_fail;

  logic [1:0] warm_q;

  initial warm_q = 2'd0;
  logic                    active;
  logic        [WIDTH-1:0] model     [int unsigned];
  logic                    exp_known;
  logic        [WIDTH-1:0] exp_rdata;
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
      if (exp_known && rdata !== exp_rdata) begin
        chk_fail($sformatf("%m: rdata %h, expected %h (address %0d)", rdata, exp_rdata, exp_addr));
      end
      if (en && !we) begin
        exp_known <= model.exists(int'(addr));
        exp_rdata <= model.exists(int'(addr)) ? model[int'(addr)] : '0;
        exp_addr  <= int'(addr);
      end
      if (en && we) begin
        model_put(int'(addr), wdata);
      end
    end
  end

  a_addr_range :
  assert property (@(posedge clk) active && en |-> int'(addr) < DEPTH)
  else chk_fail($sformatf("%m: address %0d out of range", addr));

  a_ctrl_known :
  assert property (@(posedge clk) active |-> !$isunknown(en) && (!en || !$isunknown({we, addr})))
  else chk_fail($sformatf("%m: unknown en, we or addr"));

endmodule

bind bnf_ram_1p bnf_ram_1p_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_bnf_ram_1p_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);
