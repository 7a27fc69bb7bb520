// bnf_crc32_chk: bound checker of bnf_crc32.
//
// Checks nbytes <= DW/8 on en, a known crc after reset, and compares crc in every cycle with a
// bit-serial CRC-32 (reflected polynomial 0xEDB88320) kept here from the same init, en, nbytes
// and data.
module bnf_crc32_chk #(
    parameter int DW = 128
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  init,
    input logic                  en,
    input logic [$clog2(DW/8):0] nbytes,
    input logic [        DW-1:0] data,
    input logic [          31:0] crc
);

  import bnf_chk_pkg::chk_fail;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  logic [31:0] ref_state;

  function automatic logic [31:0] absorb(input logic [31:0] s, input logic [DW-1:0] d,
                                         input int unsigned n);
    for (int unsigned k = 0; k < n && k < DW / 8; k++) begin
      for (int b = 0; b < 8; b++) begin
        if (s[0] ^ d[k*8+b]) begin
          s = (s >> 1) ^ 32'hEDB88320;
        end else begin
          s = s >> 1;
        end
      end
    end
    return s;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_state <= 32'hFFFFFFFF;
    end else if (seen_reset) begin
      if (crc !== ~ref_state) begin
        chk_fail($sformatf("%m: crc %h, expected %h", crc, ~ref_state));
      end
      if (en) begin
        ref_state <= absorb(init ? 32'hFFFFFFFF : ref_state, data, int'(nbytes));
      end else if (init) begin
        ref_state <= 32'hFFFFFFFF;
      end
    end
  end

  a_nbytes_range :
  assert property (@(posedge clk) disable iff (chk_off) en |-> int'(nbytes) <= DW / 8)
  else chk_fail($sformatf("%m: nbytes %0d above %0d", nbytes, DW / 8));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(crc))
  else chk_fail($sformatf("%m: unknown crc"));

endmodule

bind bnf_crc32 bnf_crc32_chk #(
    .DW(DW)
) u_bnf_crc32_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .init  (init),
    .en    (en),
    .nbytes(nbytes),
    .data  (data),
    .crc   (crc)
);
