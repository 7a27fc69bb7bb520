// bnf_gls_rf_1r1w: the project's simulation model of an ASAP7 fakeregfile macro (one write
// port, one read port), for the gate-level run only (the flow treats the macro as a black box).
//
// Written from the macro's pin list and timing arcs in the platform's Liberty and LEF views
// (write port: wclk, wen_in, waddr_in, wdata_in, wmask_in sampled at the rising wclk edge; read
// port: rclk, ren_in, raddr_in sampled at the rising rclk edge, rdata_out launched by it).
// Behaviour: wen_in high writes the bits of wdata_in whose wmask_in bit is high at waddr_in;
// ren_in high reads raddr_in into rdata_out. rdata_out is X after an rclk edge with ren_in low,
// for a word never written, and for a read of the word written at the same edge (both clocks
// high together); the views give neither hold nor read-during-write behaviour (bnf_ram_2p
// keeps its own copy of a read and never reads the word it writes). An X on wen_in, waddr_in
// or wmask_in makes the bits it may have written X; an X on ren_in or raddr_in makes rdata_out
// X. In a two-state simulator (Verilator) every X is a value chosen by its X options.
// Latency: rdata_out one rclk edge after the read.
`timescale 1ns / 1ps

module bnf_gls_rf_1r1w #(
    parameter integer WORDS = 64,
    parameter integer BITS  = 64
) (
    // write port
    input  wire                     wclk,
    input  wire                     wen_in,
    input  wire [$clog2(WORDS)-1:0] waddr_in,
    input  wire [         BITS-1:0] wdata_in,
    input  wire [         BITS-1:0] wmask_in,
    // read port
    input  wire                     rclk,
    input  wire                     ren_in,
    input  wire [$clog2(WORDS)-1:0] raddr_in,
    output reg  [         BITS-1:0] rdata_out
);

  reg     [BITS-1:0] gf_mem     [0:WORDS-1];
  reg     [BITS-1:0] gf_wmask_x;
  integer            gf_i;

  // Words start unknown: a read before the first write gives X.
  initial begin
    for (gf_i = 0; gf_i < WORDS; gf_i = gf_i + 1) begin
      gf_mem[gf_i] = {BITS{1'bx}};
    end
  end

  // Write port. A mask bit that is X makes its bit X; a write enable or address that is X
  // makes the masked bits of every word it may have written X.
  always @(posedge wclk) begin
    for (gf_i = 0; gf_i < BITS; gf_i = gf_i + 1) begin
      gf_wmask_x[gf_i] = (wmask_in[gf_i] !== 1'b0);
    end
    if (wen_in === 1'b1 && ^waddr_in !== 1'bx && ^wmask_in !== 1'bx) begin
      gf_mem[waddr_in] <= (gf_mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      if (^waddr_in !== 1'bx) begin
        gf_mem[waddr_in] <= (gf_mem[waddr_in] & ~gf_wmask_x) | ({BITS{1'bx}} & gf_wmask_x);
      end else begin
        for (gf_i = 0; gf_i < WORDS; gf_i = gf_i + 1) begin
          gf_mem[gf_i] <= (gf_mem[gf_i] & ~gf_wmask_x) | ({BITS{1'bx}} & gf_wmask_x);
        end
      end
    end
  end

  // Read port.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx &&
        !(wclk === 1'b1 && wen_in !== 1'b0 && waddr_in === raddr_in)) begin
      rdata_out <= gf_mem[raddr_in];
    end else begin
      rdata_out <= {BITS{1'bx}};
    end
  end

endmodule
