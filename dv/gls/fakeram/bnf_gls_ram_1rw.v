// bnf_gls_ram_1rw: the project's simulation model of an ASAP7 fakeram7 one-port (1RW) macro,
// for the gate-level run only (the flow treats the macro as a black box).
//
// Written from the macro's pin list and timing arcs in the platform's Liberty and LEF views
// (clk; ce_in, we_in, addr_in, wd_in sampled at the rising clock edge; rd_out launched by it;
// no write mask). Behaviour: at a rising edge with ce_in high, we_in high writes wd_in at
// addr_in and we_in low reads addr_in into rd_out. rd_out is X after a write, after an edge with
// ce_in low and for a word never written (the views give no read-during-write or hold
// behaviour; bnf_ram_1p keeps its own copy of a read). An X on ce_in, or on we_in or addr_in
// with ce_in high, makes the words it may have written X. In a two-state simulator
// (Verilator) every X is a value chosen by its X options.
// Latency: rd_out one edge after the read.
`timescale 1ns / 1ps

module bnf_gls_ram_1rw #(
    parameter integer WORDS = 256,
    parameter integer BITS  = 32
) (
    input  wire                     clk,
    input  wire                     ce_in,
    input  wire                     we_in,
    input  wire [$clog2(WORDS)-1:0] addr_in,
    input  wire [         BITS-1:0] wd_in,
    output reg  [         BITS-1:0] rd_out
);

  reg     [BITS-1:0] gr_mem[0:WORDS-1];
  integer            gr_i;

  // Words start unknown: a read before the first write gives X.
  initial begin
    for (gr_i = 0; gr_i < WORDS; gr_i = gr_i + 1) begin
      gr_mem[gr_i] = {BITS{1'bx}};
    end
  end

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0 && ^addr_in !== 1'bx) begin
      rd_out <= gr_mem[addr_in];
    end else begin
      rd_out <= {BITS{1'bx}};
    end
    if (ce_in === 1'b1 && we_in === 1'b1 && ^addr_in !== 1'bx) begin
      gr_mem[addr_in] <= wd_in;
    end else if (ce_in !== 1'b0 && we_in !== 1'b0) begin
      // A write that may have happened at an unknown place.
      if (^addr_in !== 1'bx) begin
        gr_mem[addr_in] <= {BITS{1'bx}};
      end else begin
        for (gr_i = 0; gr_i < WORDS; gr_i = gr_i + 1) begin
          gr_mem[gr_i] <= {BITS{1'bx}};
        end
      end
    end
  end

endmodule
