// bnf_regs_bch: outer BCH registers of the register file (BCH_CTRL, BCH_SYN_NZ, BCH_CORR,
// BCH_FAIL, BCH_BITS; block 0x0680, map in the Outer BCH code page, section Registers).
//
// Function: BCH_CTRL (bch_en, RW, byte-strobed, reset 1) and four wrapping 32-bit counters:
//   decoder results with nonzero syndromes (ev_nz), engine jobs that succeeded (ev_corr,
//   adding nerr to BCH_BITS) or failed (ev_fail). perf_clear zeroes the counters. BCH_STATUS
//   is decoded by bnf_regs_codec.
// Read port: rd_addr is the APB address of the setup phase; rd_hit, rd_ro and rd_data are
//   combinational (registered by bnf_regs). Write port: wr with wr_addr (the registered address
//   of the access phase), pwdata and pstrb.
// Latency: cfg_bch_en changes the cycle after the write; a counter the cycle after its event.
`include "bnf_assert.vh"

module bnf_regs_bch (
    // clock and reset
    input  wire        clk,
    input  wire        rst_n,
    // register access
    input  wire        wr,
    input  wire [15:0] wr_addr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [15:0] rd_addr,
    output reg         rd_hit,
    output reg         rd_ro,
    output reg  [31:0] rd_data,
    // events (pulses, at most one of each per cycle) and the counter clear
    input  wire        ev_nz,
    input  wire        ev_corr,
    input  wire        ev_fail,
    input  wire [ 3:0] ev_nerr,
    input  wire        perf_clear,
    // configuration
    output wire        cfg_bch_en
);

  localparam [15:0] A_BCH_CTRL = 16'h0680;
  localparam [15:0] A_BCH_SYN_NZ = 16'h0688;
  localparam [15:0] A_BCH_CORR = 16'h068C;
  localparam [15:0] A_BCH_FAIL = 16'h0690;
  localparam [15:0] A_BCH_BITS = 16'h0694;

  reg        bc_en_q;
  reg [31:0] bc_nz_q;
  reg [31:0] bc_corr_q;
  reg [31:0] bc_fail_q;
  reg [31:0] bc_bits_q;

  always @* begin
    rd_hit  = 1'b1;
    rd_ro   = 1'b1;
    rd_data = 32'd0;
    case (rd_addr)
      A_BCH_CTRL: begin
        rd_ro   = 1'b0;
        rd_data = {31'd0, bc_en_q};
      end
      A_BCH_SYN_NZ: rd_data = bc_nz_q;
      A_BCH_CORR:   rd_data = bc_corr_q;
      A_BCH_FAIL:   rd_data = bc_fail_q;
      A_BCH_BITS:   rd_data = bc_bits_q;
      default: begin
        rd_hit = 1'b0;
        rd_ro  = 1'b0;
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_en_q <= 1'b1;
    end else if (wr && (wr_addr == A_BCH_CTRL) && pstrb[0]) begin
      bc_en_q <= pwdata[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_nz_q   <= 32'd0;
      bc_corr_q <= 32'd0;
      bc_fail_q <= 32'd0;
      bc_bits_q <= 32'd0;
    end else if (perf_clear) begin
      bc_nz_q   <= 32'd0;
      bc_corr_q <= 32'd0;
      bc_fail_q <= 32'd0;
      bc_bits_q <= 32'd0;
    end else begin
      if (ev_nz) bc_nz_q <= bc_nz_q + 32'd1;
      if (ev_corr) bc_corr_q <= bc_corr_q + 32'd1;
      if (ev_fail) bc_fail_q <= bc_fail_q + 32'd1;
      if (ev_corr) bc_bits_q <= bc_bits_q + {28'd0, ev_nerr};
    end
  end

  assign cfg_bch_en = bc_en_q;

  // Only bit 0 of the written word is a field.
  wire bc_unused;
  assign bc_unused = ^{pwdata[31:1], pstrb[3:1]};

endmodule
