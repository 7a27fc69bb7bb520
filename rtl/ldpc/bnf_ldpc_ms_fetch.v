// bnf_ldpc_ms_fetch: row-major entry prefetch of the two codeword contexts.
//
// Function: each context has a pair pointer that walks its code's row-major list from pair 0 to
//   fe_last_pair and wraps, and a FIFO of FIFO_D pairs. While fe_run[c] is high the context's
//   FIFO is kept filled through the shared code-table read port; while it is low the pointer is
//   at 0, the FIFO is empty and read data returning for the context is dropped.
// Arbitration: the port goes to the running context with room (queued plus in-flight pairs below
//   FIFO_D) that holds fewer pairs; context 0 on a tie. A cycle with ct_rd_block issues nothing.
// Latency: a pair read in cycle t is in the FIFO (fe_avail) in t + 2; with FIFO_D = 4 one
//   context can be popped every cycle.
// Handshake: fe_pop[c] takes the head of context c's FIFO; only while fe_avail[c].
`include "bnf_assert.vh"

module bnf_ldpc_ms_fetch #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer NUM_CODES = 4,
    parameter integer CPC       = 2
) (
    // clock and reset
    input  wire                                                   clk,
    input  wire                                                   rst_n,
    // context control (context c in bit or field c)
    input  wire [                                            1:0] fe_run,
    input  wire [2*((NUM_CODES > 1) ? $clog2(NUM_CODES) : 1)-1:0] fe_code,
    input  wire [  2*$clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] fe_last_pair,
    // code-table read port
    output wire                                                   ct_rd_en,
    output wire [  ((NUM_CODES > 1) ? $clog2(NUM_CODES) : 1)-1:0] ct_rd_code,
    output wire [    $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] ct_rd_pair,
    input  wire                                                   ct_rd_block,
    input  wire [                                        CPC-1:0] ct_rd_last,
    input  wire [                                        CPC-1:0] ct_rd_valid,
    input  wire [                         CPC*$clog2(BC_MAX)-1:0] ct_rd_col,
    input  wire [                          CPC*$clog2(Z_MAX)-1:0] ct_rd_shift,
    // FIFO heads and pops
    output wire [                                            1:0] fe_avail,
    output wire [  2*$clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] fe_pair,
    output wire [                                            1:0] fe_last,
    output wire [                                      2*CPC-1:0] fe_valid,
    output wire [                       2*CPC*$clog2(BC_MAX)-1:0] fe_col,
    output wire [                        2*CPC*$clog2(Z_MAX)-1:0] fe_shift,
    input  wire [                                            1:0] fe_pop
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer PAW = $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC);
  localparam integer CODEW = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  // FIFO depth per context and its pointer width.
  localparam integer FIFO_D = 4;
  localparam integer FPW = 2;
  localparam [FPW:0] FIFO_D_C = 3'd4;
  // Stored pair: {pair, last, valid[CPC], col[CPC], shift[CPC]}.
  localparam integer VW_LSB = 0;
  localparam integer SH_LSB = VW_LSB + CPC;
  localparam integer COL_LSB = SH_LSB + CPC * ZW;
  localparam integer LAST_BIT = COL_LSB + CPC * COLW;
  localparam integer PAIR_LSB = LAST_BIT + 1;
  localparam integer FW = PAIR_LSB + PAW;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_fifo, (1 << FPW) == FIFO_D && FPW == 2)

  // ---------------------------------------------------------------------------------------------
  // Per-context occupancy and the port arbitration
  // ---------------------------------------------------------------------------------------------
  reg  [  FPW:0] fe_cnt_q      [         0:1];
  reg            fe_infl_q     [         0:1];
  reg  [PAW-1:0] fe_ptr_q      [         0:1];
  reg  [FPW-1:0] fe_wp_q       [         0:1];
  reg  [FPW-1:0] fe_rp_q       [         0:1];
  reg  [ FW-1:0] fe_mem_q      [0:2*FIFO_D-1];
  reg            fe_ret_v_q;
  reg            fe_ret_ctx_q;
  reg  [PAW-1:0] fe_ret_pair_q;

  wire [  FPW:0] fe_occ0;
  wire [  FPW:0] fe_occ1;
  wire           fe_want0;
  wire           fe_want1;
  wire           fe_pick1;
  wire           fe_issue;

  assign fe_occ0 = fe_cnt_q[0] + {{FPW{1'b0}}, fe_infl_q[0]};
  assign fe_occ1 = fe_cnt_q[1] + {{FPW{1'b0}}, fe_infl_q[1]};
  assign fe_want0 = fe_run[0] && (fe_occ0 < FIFO_D_C);
  assign fe_want1 = fe_run[1] && (fe_occ1 < FIFO_D_C);
  assign fe_pick1 = fe_want1 && (!fe_want0 || (fe_occ1 < fe_occ0));
  assign fe_issue = (fe_want0 || fe_want1) && !ct_rd_block;

  assign ct_rd_en = fe_issue;
  assign ct_rd_code = fe_pick1 ? fe_code[CODEW+:CODEW] : fe_code[0+:CODEW];
  assign ct_rd_pair = fe_pick1 ? fe_ptr_q[1] : fe_ptr_q[0];

  // Read data returns one cycle after the read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_ret_v_q   <= 1'b0;
      fe_ret_ctx_q <= 1'b0;
    end else begin
      fe_ret_v_q   <= fe_issue;
      fe_ret_ctx_q <= fe_pick1;
    end
  end

  always @(posedge clk) begin
    if (fe_issue) begin
      fe_ret_pair_q <= ct_rd_pair;
    end
  end

  wire [FW-1:0] fe_ret_word;
  assign fe_ret_word = {fe_ret_pair_q, ct_rd_last[CPC-1], ct_rd_col, ct_rd_shift, ct_rd_valid};

  // ---------------------------------------------------------------------------------------------
  // Per-context pointer and FIFO
  // ---------------------------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      localparam [31:0] C32 = c;
      wire           fe_push;
      wire           fe_issue_c;
      wire [    2:0] fe_wr_idx;
      wire [    2:0] fe_rd_idx;
      wire [PAW-1:0] fe_last_c;
      wire [ FW-1:0] fe_head;

      assign fe_issue_c = fe_issue && (fe_pick1 == C32[0]);
      assign fe_push    = fe_ret_v_q && (fe_ret_ctx_q == C32[0]) && fe_run[c];
      assign fe_wr_idx  = {C32[0], fe_wp_q[c]};
      assign fe_rd_idx  = {C32[0], fe_rp_q[c]};
      assign fe_last_c  = fe_last_pair[c*PAW+:PAW];

      // Pair pointer: wraps after the code's last pair; back to 0 while the context is stopped.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_ptr_q[c] <= {PAW{1'b0}};
        end else if (!fe_run[c]) begin
          fe_ptr_q[c] <= {PAW{1'b0}};
        end else if (fe_issue_c) begin
          fe_ptr_q[c] <= (fe_ptr_q[c] == fe_last_c) ? {PAW{1'b0}} : fe_ptr_q[c] + 1'b1;
        end
      end

      // In-flight read (at most one per context: a read returns in the next cycle).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_infl_q[c] <= 1'b0;
        end else begin
          fe_infl_q[c] <= fe_issue_c;
        end
      end

      // FIFO pointers and count; cleared while the context is stopped.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fe_wp_q[c]  <= {FPW{1'b0}};
          fe_rp_q[c]  <= {FPW{1'b0}};
          fe_cnt_q[c] <= {(FPW + 1) {1'b0}};
        end else if (!fe_run[c]) begin
          fe_wp_q[c]  <= {FPW{1'b0}};
          fe_rp_q[c]  <= {FPW{1'b0}};
          fe_cnt_q[c] <= {(FPW + 1) {1'b0}};
        end else begin
          if (fe_push) begin
            fe_wp_q[c] <= fe_wp_q[c] + 1'b1;
          end
          if (fe_pop[c]) begin
            fe_rp_q[c] <= fe_rp_q[c] + 1'b1;
          end
          fe_cnt_q[c] <= fe_cnt_q[c] + {{FPW{1'b0}}, fe_push} - {{FPW{1'b0}}, fe_pop[c]};
        end
      end

      always @(posedge clk) begin
        if (fe_push) begin
          fe_mem_q[fe_wr_idx] <= fe_ret_word;
        end
      end

      assign fe_head                      = fe_mem_q[fe_rd_idx];

      assign fe_avail[c]                  = (fe_cnt_q[c] != 0);
      assign fe_pair[c*PAW+:PAW]          = fe_head[PAIR_LSB+:PAW];
      assign fe_last[c]                   = fe_head[LAST_BIT];
      assign fe_valid[c*CPC+:CPC]         = fe_head[VW_LSB+:CPC];
      assign fe_col[c*CPC*COLW+:CPC*COLW] = fe_head[COL_LSB+:CPC*COLW];
      assign fe_shift[c*CPC*ZW+:CPC*ZW]   = fe_head[SH_LSB+:CPC*ZW];
    end
  endgenerate

endmodule
