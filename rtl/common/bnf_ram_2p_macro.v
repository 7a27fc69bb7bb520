// bnf_ram_2p_macro: one ASAP7 fakeregfile macro (one read port, one write port), by shape.
//
// Function: instantiates fakeregfile_<MACRO_WORDS>x<MACRO_BITS> with both port clocks on clk,
//   the write mask tied to all ones, and its pins renamed to the wrapper's. Enables are active
//   high. Used only by the BNF_ASAP7 tiling of bnf_ram_2p; the macro is a black box of the flow.
// Latency: read data one cycle after a read; rd_data is not specified in later cycles
//   (bnf_ram_2p holds its own copy).
`include "bnf_assert.vh"

module bnf_ram_2p_macro #(
    parameter integer MACRO_WORDS = 64,
    parameter integer MACRO_BITS  = 64
) (
    // clock
    input  wire                           clk,
    // write port
    input  wire                           wr_en,
    input  wire [$clog2(MACRO_WORDS)-1:0] wr_addr,
    input  wire [         MACRO_BITS-1:0] wr_data,
    // read port
    input  wire                           rd_en,
    input  wire [$clog2(MACRO_WORDS)-1:0] rd_addr,
    output wire [         MACRO_BITS-1:0] rd_data
);

  localparam integer IS_32X46 = (MACRO_WORDS == 32 && MACRO_BITS == 46) ? 1 : 0;
  localparam integer IS_64X64 = (MACRO_WORDS == 64 && MACRO_BITS == 64) ? 1 : 0;
  localparam integer IS_128X64 = (MACRO_WORDS == 128 && MACRO_BITS == 64) ? 1 : 0;
  localparam integer KNOWN = IS_32X46 + IS_64X64 + IS_128X64;
  localparam [MACRO_BITS-1:0] MASK_ALL = {MACRO_BITS{1'b1}};

  `BNF_ELAB_CHECK(g_chk_known_macro, KNOWN == 1)

  generate
    if (IS_32X46 == 1) begin : g_32x46
      fakeregfile_32x46 u_mem (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (IS_64X64 == 1) begin : g_64x64
      fakeregfile_64x64 u_mem (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end else if (IS_128X64 == 1) begin : g_128x64
      fakeregfile_128x64 u_mem (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (MASK_ALL),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data)
      );
    end
  endgenerate

endmodule
