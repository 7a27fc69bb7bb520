// fakeregfile_32x46: the project's simulation model of the ASAP7 fakeregfile_32x46 macro (32
// words of 46 bits, one write port and one read port, each with its clock), for the
// gate-level run only; pins as in the macro's Liberty and LEF views. Behaviour and X rules:
// bnf_gls_rf_1r1w.
`timescale 1ns / 1ps

module fakeregfile_32x46 (
    // write port
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in,
    // read port
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output wire [45:0] rdata_out
);

  bnf_gls_rf_1r1w #(
      .WORDS(32),
      .BITS (46)
  ) u_model (
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in),
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out)
  );

endmodule
