// bnf_xor: cross-die XOR parity engine (the Cross-die XOR parity page).
//
// Function: the stripe context store (bnf_xor_store: accumulate of member words, readout of a
//   context for a parity program, clears) and the per-context state (bnf_xor_state: member
//   count, broken flag, XOR_CTX_STATE, XOR_ERR_CNT), both driven by the DMA's host-to-slot half.
// Latency: see the two submodules; no path from an input to an output is combinational except
//   the readout FIFO's head (xs_xr_*) and request ready, which are registers.
// Handshakes: dh_xa_* and the dh_xe_* events are pulses; dh_xr_req_* and xs_xr_* valid/ready.
`include "bnf_assert.vh"

module bnf_xor #(
    parameter integer XOR_CTX = 4,
    parameter integer AXI_DW  = 128,
    parameter integer Z_MAX   = 128,
    parameter integer BC_MAX  = 144
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // accumulate pulse from the DMA
    input  wire                                   dh_xa_valid,
    input  wire [                            3:0] dh_xa_ctx,
    input  wire [                            2:0] dh_xa_sec,
    input  wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_xa_word,
    input  wire [                     AXI_DW-1:0] dh_xa_data,
    // readout request and words
    input  wire                                   dh_xr_req_valid,
    output wire                                   dh_xr_req_ready,
    input  wire [                            3:0] dh_xr_req_ctx,
    input  wire [                            2:0] dh_xr_req_sec,
    output wire                                   xs_xr_valid,
    input  wire                                   xs_xr_ready,
    output wire [                     AXI_DW-1:0] xs_xr_data,
    output wire                                   xs_xr_last,
    // events from the DMA (pulses)
    input  wire                                   dh_xe_staged,
    input  wire [                            3:0] dh_xe_staged_ctx,
    input  wire                                   dh_xe_mfail,
    input  wire [                            3:0] dh_xe_mfail_ctx,
    input  wire [                            1:0] dh_xe_clear,
    input  wire [                            7:0] dh_xe_clear_ctx,
    input  wire                                   dh_xe_sinc,
    // the DMA's job records (levels)
    input  wire [                            1:0] dh_xrec_live,
    input  wire [                            3:0] dh_xrec_mode,
    input  wire [                            7:0] dh_xrec_ctx,
    // context state to the DMA
    output wire [                  XOR_CTX*5-1:0] xs_count,
    output wire [                    XOR_CTX-1:0] xs_broken,
    // register file
    input  wire                                   rg_perf_clear,
    output wire [                 XOR_CTX*32-1:0] sts_xor_ctx_state,
    output wire [                           31:0] sts_xor_err_cnt
);

  `BNF_ELAB_CHECK(g_chk_ctx, XOR_CTX >= 2 && XOR_CTX <= 16 && (XOR_CTX & (XOR_CTX - 1)) == 0)

  wire                 xa_drop_valid;
  wire [          3:0] xa_drop_ctx;
  wire [XOR_CTX*8-1:0] xs_empty;
  wire                 xc_valid;
  wire [          3:0] xc_ctx;
  wire                 xc1_pend;

  // Two clears in one cycle (both records are parity programs ending together) reach the
  // store one after the other; the second is held one cycle in xc1_q. Either order is correct:
  // no member word of either context is in flight then (each waits for its parity's clear).
  reg                  xc1_q;
  reg  [          3:0] xc1_ctx_q;

  assign xc1_pend = dh_xe_clear[0] && dh_xe_clear[1];
  assign xc_valid = xc1_q || (|dh_xe_clear);
  assign xc_ctx   = xc1_q ? xc1_ctx_q : (dh_xe_clear[0] ? dh_xe_clear_ctx[3:0] :
      dh_xe_clear_ctx[7:4]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xc1_q <= 1'b0;
    end else begin
      xc1_q <= xc1_pend || (xc1_q && (|dh_xe_clear));
    end
  end

  always @(posedge clk) begin
    if (xc1_pend) begin
      xc1_ctx_q <= dh_xe_clear_ctx[7:4];
    end else if (xc1_q && (|dh_xe_clear)) begin
      xc1_ctx_q <= dh_xe_clear[0] ? dh_xe_clear_ctx[3:0] : dh_xe_clear_ctx[7:4];
    end
  end

  bnf_xor_store #(
      .XOR_CTX(XOR_CTX),
      .AXI_DW (AXI_DW),
      .Z_MAX  (Z_MAX),
      .BC_MAX (BC_MAX)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .xa_valid     (dh_xa_valid),
      .xa_ctx       (dh_xa_ctx),
      .xa_sec       (dh_xa_sec),
      .xa_word      (dh_xa_word),
      .xa_data      (dh_xa_data),
      .xa_drop_valid(xa_drop_valid),
      .xa_drop_ctx  (xa_drop_ctx),
      .xr_req_valid (dh_xr_req_valid),
      .xr_req_ready (dh_xr_req_ready),
      .xr_req_ctx   (dh_xr_req_ctx),
      .xr_req_sec   (dh_xr_req_sec),
      .xr_valid     (xs_xr_valid),
      .xr_ready     (xs_xr_ready),
      .xr_data      (xs_xr_data),
      .xr_last      (xs_xr_last),
      .xc_valid     (xc_valid),
      .xc_ctx       (xc_ctx),
      .xs_empty     (xs_empty)
  );

  bnf_xor_state #(
      .XOR_CTX(XOR_CTX)
  ) u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .dh_xe_staged     (dh_xe_staged),
      .dh_xe_staged_ctx (dh_xe_staged_ctx),
      .dh_xe_mfail      (dh_xe_mfail),
      .dh_xe_mfail_ctx  (dh_xe_mfail_ctx),
      .dh_xe_clear      (dh_xe_clear),
      .dh_xe_clear_ctx  (dh_xe_clear_ctx),
      .dh_xe_sinc       (dh_xe_sinc),
      .xa_drop_valid    (xa_drop_valid),
      .xa_drop_ctx      (xa_drop_ctx),
      .dh_xrec_live     (dh_xrec_live),
      .dh_xrec_mode     (dh_xrec_mode),
      .dh_xrec_ctx      (dh_xrec_ctx),
      .xs_empty         (xs_empty),
      .rg_perf_clear    (rg_perf_clear),
      .xs_count         (xs_count),
      .xs_broken        (xs_broken),
      .sts_xor_ctx_state(sts_xor_ctx_state),
      .sts_xor_err_cnt  (sts_xor_err_cnt)
  );

endmodule
