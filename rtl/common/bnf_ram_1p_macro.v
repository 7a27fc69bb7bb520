// bnf_ram_1p_macro: one ASAP7 fakeram7 one-port macro, selected by its shape.
//
// Function: instantiates fakeram7_<MACRO_WORDS>x<MACRO_BITS> with its pins renamed to the
//   wrapper's: ce (chip enable), we (write enable, else read), addr, wdata, rdata. Both enables
//   are active high. Used only by the BNF_ASAP7 tiling of bnf_ram_1p; the macro itself is a
//   black box of the flow (a behavioural model is needed to simulate this path).
// Latency: read data one cycle after a read; rdata is not specified after a write or an idle
//   cycle (bnf_ram_1p holds its own copy).
`include "bnf_assert.vh"

module bnf_ram_1p_macro #(
    parameter integer MACRO_WORDS = 256,
    parameter integer MACRO_BITS  = 32
) (
    // clock
    input  wire                           clk,
    // access port
    input  wire                           ce,
    input  wire                           we,
    input  wire [$clog2(MACRO_WORDS)-1:0] addr,
    input  wire [         MACRO_BITS-1:0] wdata,
    output wire [         MACRO_BITS-1:0] rdata
);

  localparam integer IS_64X21 = (MACRO_WORDS == 64 && MACRO_BITS == 21) ? 1 : 0;
  localparam integer IS_64X25 = (MACRO_WORDS == 64 && MACRO_BITS == 25) ? 1 : 0;
  localparam integer IS_64X28 = (MACRO_WORDS == 64 && MACRO_BITS == 28) ? 1 : 0;
  localparam integer IS_64X256 = (MACRO_WORDS == 64 && MACRO_BITS == 256) ? 1 : 0;
  localparam integer IS_128X64 = (MACRO_WORDS == 128 && MACRO_BITS == 64) ? 1 : 0;
  localparam integer IS_256X32 = (MACRO_WORDS == 256 && MACRO_BITS == 32) ? 1 : 0;
  localparam integer IS_256X34 = (MACRO_WORDS == 256 && MACRO_BITS == 34) ? 1 : 0;
  localparam integer IS_256X256 = (MACRO_WORDS == 256 && MACRO_BITS == 256) ? 1 : 0;
  localparam integer IS_2048X39 = (MACRO_WORDS == 2048 && MACRO_BITS == 39) ? 1 : 0;
  localparam integer KNOWN = IS_64X21 + IS_64X25 + IS_64X28 + IS_64X256 + IS_128X64 + IS_256X32
      + IS_256X34 + IS_256X256 + IS_2048X39;

  `BNF_ELAB_CHECK(g_chk_known_macro, KNOWN == 1)

  generate
    if (IS_64X21 == 1) begin : g_64x21
      fakeram7_64x21 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_64X25 == 1) begin : g_64x25
      fakeram7_64x25 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_64X28 == 1) begin : g_64x28
      fakeram7_64x28 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_64X256 == 1) begin : g_64x256
      fakeram7_64x256 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_128X64 == 1) begin : g_128x64
      fakeram7_128x64 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_256X32 == 1) begin : g_256x32
      fakeram7_256x32 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_256X34 == 1) begin : g_256x34
      fakeram7_256x34 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_256X256 == 1) begin : g_256x256
      fakeram7_256x256 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (IS_2048X39 == 1) begin : g_2048x39
      fakeram7_2048x39 u_mem (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end
  endgenerate

endmodule
