// bnf_cc_ram_test: bnf_ram_1p and bnf_ram_2p against a reference memory.
//
// Every address is written first, then random reads and writes (the two-port RAM never reads
// and writes one address in a cycle). A read result must appear the next cycle and hold until
// the next read, across writes and idle cycles. With BNF_ASAP7 defined the same test runs on
// the macro tiling (behavioural macro models from dv/common).
module bnf_cc_ram_test #(
    parameter int W1 = 40,
    parameter int D1 = 600,
    parameter int W2 = 70,
    parameter int D2 = 150,
    parameter string NAME = "ram"
) (
    input logic clk,
    input logic start
);

  localparam int CYCLES = 6000;

  logic                  en;
  logic                  we;
  logic [$clog2(D1)-1:0] addr;
  logic [        W1-1:0] wdata;
  logic [        W1-1:0] rdata;
  logic                  wr_en;
  logic [$clog2(D2)-1:0] wr_addr;
  logic [        W2-1:0] wr_data;
  logic                  rd_en;
  logic [$clog2(D2)-1:0] rd_addr;
  logic [        W2-1:0] rd_data;
  logic [        W1-1:0] mem1    [D1];
  logic [        W2-1:0] mem2    [D2];

  bnf_ram_1p #(
      .WIDTH(W1),
      .DEPTH(D1)
  ) u_ram_1p (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  bnf_ram_2p #(
      .WIDTH(W2),
      .DEPTH(D2)
  ) u_ram_2p (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [127:0] random_bits();
    return {$urandom(), $urandom(), $urandom(), $urandom()};
  endfunction

  initial begin
    logic [W1-1:0] exp1;
    logic [W2-1:0] exp2;
    static bit have1 = 1'b0;
    static bit have2 = 1'b0;
    static int reads1 = 0;
    static int reads2 = 0;
    en    = 1'b0;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_data = '0;
    wait (start);
    @(negedge clk);
    for (int c = 0; c < CYCLES + D1 + D2; c++) begin
      // Results of the previous cycle's reads, or held values.
      if (have1 && rdata !== exp1) begin
        bnf_cc_result::fail($sformatf("cycle %0d: 1p rdata %h, expected %h", c, rdata, exp1));
      end
      if (have2 && rd_data !== exp2) begin
        bnf_cc_result::fail($sformatf("cycle %0d: 2p rd_data %h, expected %h", c, rd_data, exp2));
      end
      // One-port: fill, then random.
      if (c < D1) begin
        en   = 1'b1;
        we   = 1'b1;
        addr = ($clog2(D1))'(c);
      end else begin
        en   = ($urandom_range(9) < 8);
        we   = ($urandom_range(1) == 0);
        addr = ($clog2(D1))'($urandom_range(D1 - 1));
      end
      wdata = W1'(random_bits());
      // Two-port: fill, then random, never one address on both ports.
      if (c < D2) begin
        wr_en   = 1'b1;
        wr_addr = ($clog2(D2))'(c);
        rd_en   = 1'b0;
      end else begin
        wr_en   = ($urandom_range(1) == 0);
        wr_addr = ($clog2(D2))'($urandom_range(D2 - 1));
        rd_en   = ($urandom_range(9) < 6);
        rd_addr = ($clog2(D2))'($urandom_range(D2 - 1));
        if (wr_en && rd_en && rd_addr == wr_addr) begin
          rd_addr = ($clog2(D2))'((int'(rd_addr) + 1) % D2);
        end
      end
      wr_data = W2'(random_bits());
      @(negedge clk);
      if (en && !we) begin
        exp1  = mem1[addr];
        have1 = 1'b1;
        reads1++;
      end
      if (en && we) begin
        mem1[addr] = wdata;
      end
      if (rd_en) begin
        exp2  = mem2[rd_addr];
        have2 = 1'b1;
        reads2++;
      end
      if (wr_en) begin
        mem2[wr_addr] = wr_data;
      end
    end
    $display("%s: %0d one-port and %0d two-port reads checked", NAME, reads1, reads2);
    bnf_cc_result::finish(NAME);
  end

endmodule
