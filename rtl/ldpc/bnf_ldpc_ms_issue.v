// bnf_ldpc_ms_issue: layer scheduling, edge indices and the posterior read-after-write hazard.
//
// Function: stage I0 picks the context whose next layer reads (the other context than the last
//   layer's when it may start, else the same one; mid-layer the layer's context), pops a pair of
//   entries from its entry FIFO and numbers the valid entries (edge index e). Stage I1 checks the
//   pair against the pending-write bits (one per context, lane and bank address = block column),
//   reads the posterior banks and issues the pair (i1_go) into the node pipeline.
// Hazard rule at I1, per valid lane: pending bit set and the column's write not at W2 -> stall;
//   the column's write at W3 this cycle (bank read and write of one address) -> stall; pending
//   bit set and the write at W2 -> issue and forward from W3 in S1 (i1_fwd). Issue sets the bit,
//   W2 clears it; the set wins.
// Credits: a layer starts only with a finalize-buffer slot (LAY_MAX per decoder, released by
//   fin_release) and, for its first iteration lookahead, when rd_iter <= dec_cnt + 1 and
//   rd_iter < the job's iteration limit; a pair issues only with a Q-store slot (Q_DEPTH,
//   released by q_release).
// Latency: a popped pair is at I1 in the next cycle; I1 issues when no hazard.
`include "bnf_assert.vh"

module bnf_ldpc_ms_issue #(
    parameter integer Z_MAX   = 128,
    parameter integer BC_MAX  = 144,
    parameter integer BR_MAX  = 14,
    parameter integer CPC     = 2,
    parameter integer Q_DEPTH = 128,
    parameter integer LAY_MAX = 4
) (
    // clock and reset
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // context control
    input  wire [                                          1:0] cx_run,
    input  wire [                                          1:0] cx_start,
    input  wire [                                         15:0] cx_m_b,
    input  wire [                                         11:0] cx_dec_cnt,
    input  wire [                                         11:0] cx_max_iter,
    output wire                                                 lay_start,
    output wire                                                 lay_start_ctx,
    // entry FIFO heads
    input  wire [                                          1:0] fe_avail,
    input  wire [2*$clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] fe_pair,
    input  wire [                                          1:0] fe_last,
    input  wire [                                    2*CPC-1:0] fe_valid,
    input  wire [                     2*CPC*$clog2(BC_MAX)-1:0] fe_col,
    input  wire [                      2*CPC*$clog2(Z_MAX)-1:0] fe_shift,
    output wire [                                          1:0] fe_pop,
    // credit returns from the write pipeline
    input  wire                                                 q_release,
    input  wire                                                 fin_release,
    // write pipeline stages W2 and W3 (valid lanes, context, columns)
    input  wire [                                      CPC-1:0] w2_lv,
    input  wire                                                 w2_ctx,
    input  wire [                       CPC*$clog2(BC_MAX)-1:0] w2_col,
    input  wire [                                      CPC-1:0] w3_lv,
    input  wire                                                 w3_ctx,
    input  wire [                       CPC*$clog2(BC_MAX)-1:0] w3_col,
    // stage I1: posterior bank reads
    output wire [                                      CPC-1:0] i1_rd_en,
    output wire [                 CPC*$clog2(BC_MAX / CPC)-1:0] i1_rd_addr,
    // stage I1: the pair (fields valid while i1_v; it enters S1 with i1_go)
    output wire                                                 i1_v,
    output wire                                                 i1_go,
    output wire                                                 i1_ctx,
    output wire [  $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] i1_pair,
    output wire [                                      CPC-1:0] i1_lv,
    output wire [                                    CPC*6-1:0] i1_e,
    output wire [                       CPC*$clog2(BC_MAX)-1:0] i1_col,
    output wire [                        CPC*$clog2(Z_MAX)-1:0] i1_shift,
    output wire                                                 i1_first,
    output wire                                                 i1_last,
    output wire [      ((BR_MAX > 1) ? $clog2(BR_MAX) : 1)-1:0] i1_layer,
    output wire [                                          5:0] i1_iter,
    output wire                                                 i1_lay_eoi,
    output wire [                                      CPC-1:0] i1_fwd
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer PAW = $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC);
  localparam integer BANK_D = BC_MAX / CPC;
  localparam integer BAW = $clog2(BANK_D);
  localparam integer LAYW = (BR_MAX > 1) ? $clog2(BR_MAX) : 1;
  localparam integer EW = 6;
  localparam integer ITW = 6;
  localparam integer QCW = $clog2(Q_DEPTH + 1);
  localparam integer LCW = $clog2(LAY_MAX + 1);
  localparam [31:0] Q_DEPTH32 = Q_DEPTH;
  localparam [31:0] LAY_MAX32 = LAY_MAX;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_bc, BC_MAX % CPC == 0)

  // Bank address of a block column: the column without its lane bit.
  function [BAW-1:0] f_bank_addr(input [COLW-1:0] col);
    reg unused_lane;
    begin
      unused_lane = col[0];
      f_bank_addr = col[COLW-1:CPC-1];
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  reg                 is_cur_act_q;
  reg                 is_cur_ctx_q;
  reg                 is_last_ctx_q;
  reg  [        EW:0] is_ecnt_q;
  reg  [    LAYW-1:0] is_rd_layer_q   [      0:1];
  reg  [     ITW-1:0] is_rd_iter_q    [      0:1];
  reg  [     QCW-1:0] is_q_cnt_q;
  reg  [     LCW-1:0] is_lay_cnt_q;
  reg  [  BANK_D-1:0] is_pend_q       [0:2*CPC-1];

  reg                 is_i1_v_q;
  reg                 is_i1_ctx_q;
  reg  [     PAW-1:0] is_i1_pair_q;
  reg  [     CPC-1:0] is_i1_lv_q;
  reg  [  CPC*EW-1:0] is_i1_e_q;
  reg  [CPC*COLW-1:0] is_i1_col_q;
  reg  [  CPC*ZW-1:0] is_i1_shift_q;
  reg                 is_i1_first_q;
  reg                 is_i1_last_q;
  reg  [    LAYW-1:0] is_i1_layer_q;
  reg  [     ITW-1:0] is_i1_iter_q;
  reg                 is_i1_lay_eoi_q;

  // ---------------------------------------------------------------------------------------------
  // I0: layer start eligibility and context selection
  // ---------------------------------------------------------------------------------------------
  wire [         1:0] is_can_start;
  wire                is_lay_room;
  wire                is_adv;
  wire                is_pref;
  wire                is_sel_ctx;
  wire                is_sel_v;
  wire                is_pop;
  wire                is_first;

  assign is_lay_room = (is_lay_cnt_q < LAY_MAX32[LCW-1:0]);

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_start
      wire [ITW:0] is_dec_p1;
      wire         is_iter_ok;
      assign is_dec_p1 = {1'b0, cx_dec_cnt[c*ITW+:ITW]} + 1'b1;
      // Layer 0 opens an iteration: below the limit, and at most one iteration ahead of the
      // last decision (the termination flags exist for two iterations per context).
      assign is_iter_ok = (is_rd_layer_q[c] != {LAYW{1'b0}}) ||
          ((is_rd_iter_q[c] < cx_max_iter[c*ITW+:ITW]) && ({1'b0, is_rd_iter_q[c]} <= is_dec_p1));
      assign is_can_start[c] = cx_run[c] && fe_avail[c] && is_lay_room && is_iter_ok;
    end
  endgenerate

  assign is_adv = !is_i1_v_q || i1_go;
  assign is_pref = !is_last_ctx_q;
  assign is_sel_ctx = is_cur_act_q ? is_cur_ctx_q :
                      (is_can_start[is_pref] ? is_pref : is_last_ctx_q);
  assign is_sel_v = is_cur_act_q ? fe_avail[is_cur_ctx_q] : (|is_can_start);
  assign is_pop = is_adv && is_sel_v;
  assign is_first = !is_cur_act_q;

  assign fe_pop = {is_pop && is_sel_ctx, is_pop && !is_sel_ctx};
  assign lay_start = is_pop && is_first;
  assign lay_start_ctx = is_sel_ctx;

  // Head of the selected FIFO, edge indices and layer position.
  wire [     PAW-1:0] is_h_pair;
  wire                is_h_last;
  wire [     CPC-1:0] is_h_lv;
  wire [CPC*COLW-1:0] is_h_col;
  wire [  CPC*ZW-1:0] is_h_shift;
  wire [        EW:0] is_e_base;
  wire [  CPC*EW-1:0] is_h_e;
  wire [        EW:0] is_ecnt_next;
  wire [    LAYW-1:0] is_h_layer;
  wire [     ITW-1:0] is_h_iter;
  wire [         7:0] is_h_m_b;
  wire                is_h_lay_eoi;

  assign is_h_pair  = fe_pair[is_sel_ctx*PAW+:PAW];
  assign is_h_last  = fe_last[is_sel_ctx];
  assign is_h_lv    = fe_valid[is_sel_ctx*CPC+:CPC];
  assign is_h_col   = fe_col[is_sel_ctx*CPC*COLW+:CPC*COLW];
  assign is_h_shift = fe_shift[is_sel_ctx*CPC*ZW+:CPC*ZW];
  assign is_e_base  = is_first ? {(EW + 1) {1'b0}} : is_ecnt_q;
  assign is_h_layer = is_rd_layer_q[is_sel_ctx];
  assign is_h_iter  = is_rd_iter_q[is_sel_ctx];
  assign is_h_m_b   = cx_m_b[is_sel_ctx*8+:8];
  assign is_h_lay_eoi = ({{(8 - LAYW) {1'b0}}, is_h_layer} == is_h_m_b - 1'b1);

  generate
    if (CPC == 2) begin : g_e2
      wire [EW:0] is_e1;
      assign is_e1        = is_e_base + {{EW{1'b0}}, is_h_lv[0]};
      assign is_h_e       = {is_e1[EW-1:0], is_e_base[EW-1:0]};
      assign is_ecnt_next = is_e1 + {{EW{1'b0}}, is_h_lv[1]};
    end else begin : g_e1
      assign is_h_e       = is_e_base[EW-1:0];
      assign is_ecnt_next = is_e_base + {{EW{1'b0}}, is_h_lv[0]};
    end
  endgenerate

  // Layer-in-progress state of I0.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_cur_act_q  <= 1'b0;
      is_cur_ctx_q  <= 1'b0;
      is_last_ctx_q <= 1'b1;
      is_ecnt_q     <= {(EW + 1) {1'b0}};
    end else if (is_pop) begin
      is_cur_act_q <= !is_h_last;
      is_cur_ctx_q <= is_sel_ctx;
      is_ecnt_q    <= is_ecnt_next;
      if (is_first) begin
        is_last_ctx_q <= is_sel_ctx;
      end
    end
  end

  // Per-context read position: layer and iteration of the next layer to read.
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_pos
      wire is_pos_adv;
      assign is_pos_adv = is_pop && (is_sel_ctx == c) && is_h_last;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          is_rd_layer_q[c] <= {LAYW{1'b0}};
          is_rd_iter_q[c]  <= {ITW{1'b0}};
        end else if (cx_start[c]) begin
          is_rd_layer_q[c] <= {LAYW{1'b0}};
          is_rd_iter_q[c]  <= {ITW{1'b0}};
        end else if (is_pos_adv) begin
          if (is_h_lay_eoi) begin
            is_rd_layer_q[c] <= {LAYW{1'b0}};
            is_rd_iter_q[c]  <= is_rd_iter_q[c] + 1'b1;
          end else begin
            is_rd_layer_q[c] <= is_rd_layer_q[c] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // I1 register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_i1_v_q <= 1'b0;
    end else if (is_pop) begin
      is_i1_v_q <= 1'b1;
    end else if (i1_go) begin
      is_i1_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (is_pop) begin
      is_i1_ctx_q     <= is_sel_ctx;
      is_i1_pair_q    <= is_h_pair;
      is_i1_lv_q      <= is_h_lv;
      is_i1_e_q       <= is_h_e;
      is_i1_col_q     <= is_h_col;
      is_i1_shift_q   <= is_h_shift;
      is_i1_first_q   <= is_first;
      is_i1_last_q    <= is_h_last;
      is_i1_layer_q   <= is_h_layer;
      is_i1_iter_q    <= is_h_iter;
      is_i1_lay_eoi_q <= is_h_lay_eoi;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // I1: hazard check against the pending-write bits and the write pipeline
  // ---------------------------------------------------------------------------------------------
  wire [CPC-1:0] is_haz;
  wire [CPC-1:0] is_w2_match;
  wire [CPC-1:0] is_w3_match;
  wire           is_q_room;

  genvar l;
  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_haz
      wire [COLW-1:0] is_col_l;
      wire [ BAW-1:0] is_addr_l;
      wire            is_pend_l;
      assign is_col_l = is_i1_col_q[l*COLW+:COLW];
      assign is_addr_l = f_bank_addr(is_col_l);
      assign is_pend_l = is_pend_q[is_i1_ctx_q*CPC+l][is_addr_l];
      assign is_w2_match[l] = w2_lv[l] && (w2_ctx == is_i1_ctx_q) &&
          (w2_col[l*COLW+:COLW] == is_col_l);
      assign is_w3_match[l] = w3_lv[l] && (w3_ctx == is_i1_ctx_q) &&
          (w3_col[l*COLW+:COLW] == is_col_l);
      assign is_haz[l] = is_i1_lv_q[l] && ((is_pend_l && !is_w2_match[l]) || is_w3_match[l]);
      // The read does not wait for the hazard result: a stalled pair reads again next cycle.
      assign i1_rd_en[l] = is_i1_v_q && is_i1_lv_q[l] && !is_w3_match[l];
      assign i1_rd_addr[l*BAW+:BAW] = is_addr_l;
    end
  endgenerate

  assign is_q_room = (is_q_cnt_q < Q_DEPTH32[QCW-1:0]);
  assign i1_go     = is_i1_v_q && !(|is_haz) && is_q_room;
  assign i1_fwd    = is_w2_match & is_i1_lv_q;

  // Pending-write bits: set by an issued read, cleared when the write passes W2; set wins.
  genvar b;
  generate
    for (b = 0; b < 2 * CPC; b = b + 1) begin : g_pend
      localparam integer BL = b % CPC;
      localparam [31:0] BC32 = b / CPC;
      wire [BANK_D-1:0] is_set_mask;
      wire [BANK_D-1:0] is_clr_mask;
      wire              is_set_en;
      wire              is_clr_en;
      assign is_set_en = i1_go && (is_i1_ctx_q == BC32[0]) && is_i1_lv_q[BL];
      assign is_clr_en = w2_lv[BL] && (w2_ctx == BC32[0]);
      assign is_set_mask = is_set_en ? ({{(BANK_D - 1) {1'b0}}, 1'b1} << f_bank_addr(
          is_i1_col_q[BL*COLW+:COLW]
      )) : {BANK_D{1'b0}};
      assign is_clr_mask = is_clr_en ? ({{(BANK_D - 1) {1'b0}}, 1'b1} << f_bank_addr(
          w2_col[BL*COLW+:COLW]
      )) : {BANK_D{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          is_pend_q[b] <= {BANK_D{1'b0}};
        end else if (is_set_en || is_clr_en) begin
          is_pend_q[b] <= (is_pend_q[b] & ~is_clr_mask) | is_set_mask;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Credits
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_q_cnt_q <= {QCW{1'b0}};
    end else if (i1_go != q_release) begin
      is_q_cnt_q <= i1_go ? is_q_cnt_q + 1'b1 : is_q_cnt_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_lay_cnt_q <= {LCW{1'b0}};
    end else if (lay_start != fin_release) begin
      is_lay_cnt_q <= lay_start ? is_lay_cnt_q + 1'b1 : is_lay_cnt_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign i1_v       = is_i1_v_q;
  assign i1_ctx     = is_i1_ctx_q;
  assign i1_pair    = is_i1_pair_q;
  assign i1_lv      = is_i1_lv_q;
  assign i1_e       = is_i1_e_q;
  assign i1_col     = is_i1_col_q;
  assign i1_shift   = is_i1_shift_q;
  assign i1_first   = is_i1_first_q;
  assign i1_last    = is_i1_last_q;
  assign i1_layer   = is_i1_layer_q;
  assign i1_iter    = is_i1_iter_q;
  assign i1_lay_eoi = is_i1_lay_eoi_q;

endmodule
