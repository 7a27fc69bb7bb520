// bnf_xor_state: per-context state of the cross-die XOR parity engine.
//
// Function: per stripe context the member count (0 to 31) and the broken flag, updated from the
//   DMA's events: a member staged counts (at 31 it breaks the context instead), a member's
//   staging failure or a dropped accumulate write breaks it, a clear by a parity program (one per
//   job record) resets both. Builds XOR_CTX_STATE per context from these, the store's empty flags and the DMA's job
//   records, and counts the XOR_ERR_CNT events (saturating, cleared by perf_clear).
// Latency: an event is visible on xs_count / xs_broken the cycle after it.
// Handshakes: every input event is a pulse; outputs are registers or logic of registers.
`include "bnf_assert.vh"

module bnf_xor_state #(
    parameter integer XOR_CTX = 4
) (
    // clock and reset
    input  wire                  clk,
    input  wire                  rst_n,
    // events from the DMA host-to-slot half (pulses, each with its context)
    input  wire                  dh_xe_staged,
    input  wire [           3:0] dh_xe_staged_ctx,
    input  wire                  dh_xe_mfail,
    input  wire [           3:0] dh_xe_mfail_ctx,
    input  wire [           1:0] dh_xe_clear,
    input  wire [           7:0] dh_xe_clear_ctx,
    input  wire                  dh_xe_sinc,
    // dropped accumulate write of the store (pulse)
    input  wire                  xa_drop_valid,
    input  wire [           3:0] xa_drop_ctx,
    // the DMA's two job records: held, XOR mode, context (record r in [r*W +: W])
    input  wire [           1:0] dh_xrec_live,
    input  wire [           3:0] dh_xrec_mode,
    input  wire [           7:0] dh_xrec_ctx,
    // the store's empty flags
    input  wire [ XOR_CTX*8-1:0] xs_empty,
    // counter clear
    input  wire                  rg_perf_clear,
    // levels to the DMA
    output wire [ XOR_CTX*5-1:0] xs_count,
    output wire [   XOR_CTX-1:0] xs_broken,
    // levels to the register file
    output wire [XOR_CTX*32-1:0] sts_xor_ctx_state,
    output wire [          31:0] sts_xor_err_cnt
);
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam [4:0] CNT_MAX = 5'd31;
  localparam [15:0] EV_MAX = 16'hFFFF;
  localparam [1:0] CS_FREE = 2'd0;  // XOR_CTX_STATE state: free
  localparam [1:0] CS_ACCUM = 2'd1;  // accumulating
  localparam [1:0] CS_PARITY = 2'd2;  // a parity program's job record holds it

  `BNF_ELAB_CHECK(g_chk_ctx, XOR_CTX >= 2 && XOR_CTX <= 16 && (XOR_CTX & (XOR_CTX - 1)) == 0)

  reg [4:0] cx_cnt_q[0:XOR_CTX-1];
  reg [4:0] cx_cnt_nxt[0:XOR_CTX-1];
  reg [XOR_CTX-1:0] cx_brk_q;
  reg [XOR_CTX-1:0] cx_brk_nxt;
  reg [15:0] ev_sinc_q;
  reg [15:0] ev_mfail_q;

  // ---------------------------------------------------------------- count and broken flag
  integer c;
  always @* begin
    for (c = 0; c < XOR_CTX; c = c + 1) begin
      cx_cnt_nxt[c] = cx_cnt_q[c];
      cx_brk_nxt[c] = cx_brk_q[c];
      if ((dh_xe_clear[0] && (dh_xe_clear_ctx[3:0] == c[3:0])) ||
          (dh_xe_clear[1] && (dh_xe_clear_ctx[7:4] == c[3:0]))) begin
        cx_cnt_nxt[c] = 5'd0;
        cx_brk_nxt[c] = 1'b0;
      end else begin
        if (dh_xe_staged && (dh_xe_staged_ctx == c[3:0])) begin
          if (cx_cnt_q[c] == CNT_MAX) begin
            cx_brk_nxt[c] = 1'b1;
          end else begin
            cx_cnt_nxt[c] = cx_cnt_q[c] + 5'd1;
          end
        end
        if ((dh_xe_mfail && (dh_xe_mfail_ctx == c[3:0])) ||
            (xa_drop_valid && (xa_drop_ctx == c[3:0]))) begin
          cx_brk_nxt[c] = 1'b1;
        end
      end
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < XOR_CTX; i = i + 1) begin
        cx_cnt_q[i] <= 5'd0;
      end
      cx_brk_q <= {XOR_CTX{1'b0}};
    end else begin
      for (i = 0; i < XOR_CTX; i = i + 1) begin
        cx_cnt_q[i] <= cx_cnt_nxt[i];
      end
      cx_brk_q <= cx_brk_nxt;
    end
  end

  // ---------------------------------------------------------------- event counters
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_sinc_q  <= 16'd0;
      ev_mfail_q <= 16'd0;
    end else if (rg_perf_clear) begin
      ev_sinc_q  <= 16'd0;
      ev_mfail_q <= 16'd0;
    end else begin
      if (dh_xe_sinc && (ev_sinc_q != EV_MAX)) begin
        ev_sinc_q <= ev_sinc_q + 16'd1;
      end
      if (dh_xe_mfail && (ev_mfail_q != EV_MAX)) begin
        ev_mfail_q <= ev_mfail_q + 16'd1;
      end
    end
  end

  assign sts_xor_err_cnt = {ev_mfail_q, ev_sinc_q};

  // ---------------------------------------------------------------- outputs
  genvar g;
  generate
    for (g = 0; g < XOR_CTX; g = g + 1) begin : g_ctx
      localparam [3:0] CI = g;
      wire [1:0] rec_mem;
      wire [1:0] rec_par;
      wire [1:0] nmem;
      wire       is_free;
      wire [1:0] st;
      assign rec_mem[0] = dh_xrec_live[0] && (dh_xrec_mode[1:0] == XMODE_MEMBER) &&
          (dh_xrec_ctx[3:0] == CI);
      assign rec_mem[1] = dh_xrec_live[1] && (dh_xrec_mode[3:2] == XMODE_MEMBER) &&
          (dh_xrec_ctx[7:4] == CI);
      assign rec_par[0] = dh_xrec_live[0] && (dh_xrec_mode[1:0] == XMODE_PARITY) &&
          (dh_xrec_ctx[3:0] == CI);
      assign rec_par[1] = dh_xrec_live[1] && (dh_xrec_mode[3:2] == XMODE_PARITY) &&
          (dh_xrec_ctx[7:4] == CI);
      assign nmem = {1'b0, rec_mem[0]} + {1'b0, rec_mem[1]};
      assign is_free = (cx_cnt_q[g] == 5'd0) && !cx_brk_q[g] && (&xs_empty[g*8+:8]) &&
          (rec_mem == 2'b00);
      assign st = (|rec_par) ? CS_PARITY : (is_free ? CS_FREE : CS_ACCUM);
      assign xs_count[g*5+:5] = cx_cnt_q[g];
      assign xs_broken[g] = cx_brk_q[g];
      assign sts_xor_ctx_state[g*32+:32] = {14'd0, nmem, 3'd0, cx_cnt_q[g], 5'd0, cx_brk_q[g], st};
    end
  endgenerate

endmodule
