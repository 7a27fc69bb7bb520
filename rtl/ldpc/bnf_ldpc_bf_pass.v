// bnf_ldpc_bf_pass: one bit-flip decoding pass over every block column (Bit-flip decoder page).
//
// Function: for column j with circulants (i_t, j, s_t): u = sum over t of
//   rot(S'[i_t], (Z - s_t) mod Z), f = (u >= min(T, d_j)), c_j ^= f in the hard-bit RAM and
//   S[i_t] ^= rot(f, s_t) through the commit lanes, S' holding exactly the updates of columns
//   0 .. j - 5 (BF_LAG = 4). Stages: s0 table read, s1 column register (row select), s2
//   selected rows, s3 reverse rotators, s4 count/compare (f), s5 forward rotators.
//   BF_COL_PER_CYC = 1: one column per cycle, four lanes; s5 is the commit of column j in the
//   cycle that column j + 4 is in s1. BF_COL_PER_CYC = 0: one circulant per cycle, a column
//   stays max(d_j, 2) cycles in s1; s5 enters a staging FIFO whose head (column j) is
//   committed in the last s1 cycle of column j + 4. After the last column the remaining
//   updates commit as they arrive.
// Latency: N_b + 7 cycles (one column per cycle) or sum of max(d_j, 2) + 8 (one circulant per
//   cycle) from start to done, done being a pulse once every commit, hard-bit write and flip
//   count has left.
// Handshakes: none; the pass never stalls (its table port, syndrome and RAM are its own).
// Flips: fl_valid/fl_count give popcount(f) of each column (bnf_popcount).
`include "bnf_assert.vh"

module bnf_ldpc_bf_pass #(
    parameter integer Z_MAX          = 128,
    parameter integer BC_MAX         = 144,
    parameter integer BR_MAX         = 14,
    parameter integer BF_COL_PER_CYC = 1
) (
    // clock and reset
    input  wire                                                      clk,
    input  wire                                                      rst_n,
    // pass start (a pulse) with the code's size and the threshold T
    input  wire                                                      start,
    input  wire [                       $clog2($clog2(Z_MAX)+1)-1:0] start_z_log2,
    input  wire [                              $clog2(BC_MAX+1)-1:0] start_n_b,
    input  wire [                                               2:0] start_thr,
    output wire                                                      busy,
    output wire                                                      done,
    // code-table read port
    output wire                                                      ct_rd_en,
    output wire [                                $clog2(BC_MAX)-1:0] ct_rd_col,
    input  wire [                                               3:0] ct_cv,
    input  wire [                              4*$clog2(BR_MAX)-1:0] ct_row,
    input  wire [                               4*$clog2(Z_MAX)-1:0] ct_sh,
    // syndrome read lanes
    output wire [((BF_COL_PER_CYC != 0) ? 4 : 1)*$clog2(BR_MAX)-1:0] sr_row,
    input  wire [         ((BF_COL_PER_CYC != 0) ? 4 : 1)*Z_MAX-1:0] sr_vec,
    // syndrome commit lanes
    output wire [                                               3:0] cm_valid,
    output wire [                              4*$clog2(BR_MAX)-1:0] cm_row,
    output wire [                                       4*Z_MAX-1:0] cm_vec,
    // hard-bit RAM
    output wire                                                      hb_rd_en,
    output wire [                                $clog2(BC_MAX)-1:0] hb_rd_addr,
    input  wire [                                         Z_MAX-1:0] hb_rd_data,
    output wire                                                      hb_wr_en,
    output wire [                                $clog2(BC_MAX)-1:0] hb_wr_addr,
    output wire [                                         Z_MAX-1:0] hb_wr_data,
    // flips of each column
    output wire                                                      fl_valid,
    output wire [                               $clog2(Z_MAX+1)-1:0] fl_count
);

  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  localparam integer SH_W = LOG2_Z;
  localparam integer ROW_W = $clog2(BR_MAX);
  localparam integer COL_W = $clog2(BC_MAX);
  localparam integer NB_W = $clog2(BC_MAX + 1);
  localparam integer CIRC_MAX = 4;
  localparam integer LANES = (BF_COL_PER_CYC != 0) ? 4 : 1;
  localparam integer LAG = 4;  // BF_LAG of the Codec page, "Bit-flip decoding"
  localparam [$clog2(BC_MAX+1)-1:0] LAG_COL = LAG[$clog2(BC_MAX+1)-1:0];
  localparam integer CNT_W = 3;  // unsatisfied checks per bit, 0 .. 4
  localparam integer PEND_W = 4;  // flip counts in flight, at most the popcount latency + 1
  localparam integer STG_W = CIRC_MAX + CIRC_MAX * ROW_W + CIRC_MAX * Z_MAX;

  `BNF_ELAB_CHECK(g_chk_mode, BF_COL_PER_CYC == 0 || BF_COL_PER_CYC == 1)
  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 8 && (1 << LOG2_Z) == Z_MAX)

  // ---------------------------------------------------------------------------------------
  // Pass registers.
  reg             bp_active_q;
  reg [ ZL_W-1:0] bp_zl_q;
  reg [ NB_W-1:0] bp_nb_q;
  reg [      2:0] bp_t_q;
  reg [Z_MAX-1:0] bp_zmask_q;
  reg [ SH_W-1:0] bp_shmask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_active_q <= 1'b0;
    end else if (start) begin
      bp_active_q <= 1'b1;
    end else if (done) begin
      bp_active_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bp_zl_q     <= start_z_log2;
      bp_nb_q     <= start_n_b;
      bp_t_q      <= start_thr;
      bp_zmask_q  <= ~({Z_MAX{1'b1}} << (32'd1 << start_z_log2));
      bp_shmask_q <= ~({SH_W{1'b1}} << start_z_log2);
    end
  end

  assign busy = bp_active_q;

  // ---------------------------------------------------------------------------------------
  // s0: table read one column ahead; the word waits on the RAM output until s1 takes it.
  reg  [NB_W-1:0] bp_cf_col_q;
  reg  [NB_W-1:0] bp_ld_col_q;
  reg             bp_ct_pend_q;
  wire            bp_w_load;

  assign ct_rd_en  = bp_active_q && (bp_cf_col_q < bp_nb_q) && (!bp_ct_pend_q || bp_w_load);
  assign ct_rd_col = bp_cf_col_q[COL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_ct_pend_q <= 1'b0;
    end else if (ct_rd_en) begin
      bp_ct_pend_q <= 1'b1;
    end else if (bp_w_load) begin
      bp_ct_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bp_cf_col_q <= {NB_W{1'b0}};
      bp_ld_col_q <= {NB_W{1'b0}};
    end else begin
      if (ct_rd_en) begin
        bp_cf_col_q <= bp_cf_col_q + {{(NB_W - 1) {1'b0}}, 1'b1};
      end
      if (bp_w_load) begin
        bp_ld_col_q <= bp_ld_col_q + {{(NB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // s1: the column register. d = circulants of the column, thr = min(T, d); the column stays
  // P cycles (1, or max(d, 2) with one circulant per cycle) and sends one token per cycle for
  // its first max(d, 1) cycles (one token with all lanes at one column per cycle).
  reg                       bp_w_valid_q;
  reg  [          NB_W-1:0] bp_w_col_q;
  reg  [      CIRC_MAX-1:0] bp_w_cv_q;
  reg  [CIRC_MAX*ROW_W-1:0] bp_w_row_q;
  reg  [ CIRC_MAX*SH_W-1:0] bp_w_sh_q;
  reg  [               2:0] bp_w_thr_q;
  reg  [               1:0] bp_w_k_q;  // cycle within the column
  reg  [               1:0] bp_w_plast_q;  // P - 1
  reg  [               1:0] bp_w_tlast_q;  // tokens - 1
  reg  [      CIRC_MAX-1:0] bp_w_ccv_q;  // circulant list shifted to the current one
  reg  [CIRC_MAX*ROW_W-1:0] bp_w_crow_q;
  reg  [ CIRC_MAX*SH_W-1:0] bp_w_csh_q;
  reg                       bp_wdone_q;  // every column has left s1
  wire [               2:0] bp_ld_d;
  wire [               2:0] bp_ld_thr;
  wire                      bp_w_fin;
  wire                      bp_w_tok;
  wire                      bp_w_first;
  wire                      bp_w_last;

  assign bp_ld_d   = {2'b00, ct_cv[0]} + {2'b00, ct_cv[1]} + {2'b00, ct_cv[2]} + {2'b00, ct_cv[3]};
  assign bp_ld_thr = (bp_t_q < bp_ld_d) ? bp_t_q : bp_ld_d;
  assign bp_w_load = bp_active_q && (!bp_w_valid_q || bp_w_fin) && bp_ct_pend_q;

  generate
    if (BF_COL_PER_CYC != 0) begin : g_w_col
      assign bp_w_fin   = bp_w_valid_q;
      assign bp_w_tok   = bp_w_valid_q;
      assign bp_w_first = 1'b1;
      assign bp_w_last  = 1'b1;
    end else begin : g_w_circ
      assign bp_w_fin   = bp_w_valid_q && (bp_w_k_q == bp_w_plast_q);
      assign bp_w_tok   = bp_w_valid_q && (bp_w_k_q <= bp_w_tlast_q);
      assign bp_w_first = (bp_w_k_q == 2'd0);
      assign bp_w_last  = (bp_w_k_q == bp_w_tlast_q);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_w_valid_q <= 1'b0;
      bp_wdone_q   <= 1'b0;
    end else begin
      if (bp_w_load) begin
        bp_w_valid_q <= 1'b1;
      end else if (bp_w_fin) begin
        bp_w_valid_q <= 1'b0;
      end
      if (start) begin
        bp_wdone_q <= 1'b0;
      end else if (bp_w_fin && (bp_w_col_q == bp_nb_q - {{(NB_W - 1) {1'b0}}, 1'b1})) begin
        bp_wdone_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bp_w_load) begin
      bp_w_col_q   <= bp_ld_col_q;
      bp_w_cv_q    <= ct_cv;
      bp_w_row_q   <= ct_row;
      bp_w_sh_q    <= ct_sh;
      bp_w_thr_q   <= bp_ld_thr;
      bp_w_k_q     <= 2'd0;
      bp_w_plast_q <= (bp_ld_d > 3'd2) ? bp_ld_d[1:0] - 2'd1 : 2'd1;
      bp_w_tlast_q <= (bp_ld_d > 3'd1) ? bp_ld_d[1:0] - 2'd1 : 2'd0;
      bp_w_ccv_q   <= ct_cv;
      bp_w_crow_q  <= ct_row;
      bp_w_csh_q   <= ct_sh;
    end else if (bp_w_valid_q) begin
      bp_w_k_q    <= bp_w_k_q + 2'd1;
      bp_w_ccv_q  <= bp_w_ccv_q >> 1;
      bp_w_crow_q <= bp_w_crow_q >> ROW_W;
      bp_w_csh_q  <= bp_w_csh_q >> SH_W;
    end
  end

  // Lanes of the token: all circulants of the column, or the current one.
  wire [      LANES-1:0] bp_tok_lv;
  wire [LANES*ROW_W-1:0] bp_tok_row;
  wire [ LANES*SH_W-1:0] bp_tok_sh;

  generate
    if (BF_COL_PER_CYC != 0) begin : g_tok_col
      assign bp_tok_lv  = bp_w_cv_q;
      assign bp_tok_row = bp_w_row_q;
      assign bp_tok_sh  = bp_w_sh_q;
    end else begin : g_tok_circ
      assign bp_tok_lv  = bp_w_ccv_q[0];
      assign bp_tok_row = bp_w_crow_q[ROW_W-1:0];
      assign bp_tok_sh  = bp_w_csh_q[SH_W-1:0];
    end
  endgenerate

  // The row-select multiplexer is in the syndrome store; its output is registered in s2.
  assign sr_row = bp_tok_row;

  // ---------------------------------------------------------------------------------------
  // s2: selected syndrome rows (zero for empty lanes) and the inverse shifts.
  reg                      bp_s2_valid_q;
  reg                      bp_s2_first_q;
  reg                      bp_s2_last_q;
  reg [   LANES*Z_MAX-1:0] bp_s2_sel_q;
  reg [    LANES*SH_W-1:0] bp_s2_ish_q;
  reg [          NB_W-1:0] bp_s2_col_q;
  reg [               2:0] bp_s2_thr_q;
  reg [      CIRC_MAX-1:0] bp_s2_cv_q;
  reg [CIRC_MAX*ROW_W-1:0] bp_s2_row_q;
  reg [ CIRC_MAX*SH_W-1:0] bp_s2_sh_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_s2_valid_q <= 1'b0;
    end else begin
      bp_s2_valid_q <= bp_w_tok;
    end
  end

  integer l2;
  always @(posedge clk) begin
    if (bp_w_tok) begin
      for (l2 = 0; l2 < LANES; l2 = l2 + 1) begin
        bp_s2_sel_q[l2*Z_MAX+:Z_MAX] <= sr_vec[l2*Z_MAX+:Z_MAX] & {Z_MAX{bp_tok_lv[l2]}};
        bp_s2_ish_q[l2*SH_W+:SH_W]   <= ({SH_W{1'b0}} - bp_tok_sh[l2*SH_W+:SH_W]) & bp_shmask_q;
      end
      bp_s2_first_q <= bp_w_first;
      bp_s2_last_q  <= bp_w_last;
      bp_s2_col_q   <= bp_w_col_q;
      bp_s2_thr_q   <= bp_w_thr_q;
      bp_s2_cv_q    <= bp_w_cv_q;
      bp_s2_row_q   <= bp_w_row_q;
      bp_s2_sh_q    <= bp_w_sh_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s3: reverse rotators, unsatisfied-check vectors of the token's lanes.
  reg                       bp_s3_valid_q;
  reg                       bp_s3_first_q;
  reg                       bp_s3_last_q;
  reg  [          NB_W-1:0] bp_s3_col_q;
  reg  [               2:0] bp_s3_thr_q;
  reg  [      CIRC_MAX-1:0] bp_s3_cv_q;
  reg  [CIRC_MAX*ROW_W-1:0] bp_s3_row_q;
  reg  [ CIRC_MAX*SH_W-1:0] bp_s3_sh_q;
  wire [   LANES*Z_MAX-1:0] bp_s3_un;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_rev
      bnf_rotator #(
          .Z_MAX (Z_MAX),
          .ELEM_W(1)
      ) u_rot_rev (
          .clk   (clk),
          .en    (bp_s2_valid_q),
          .z_log2(bp_zl_q),
          .shift (bp_s2_ish_q[l*SH_W+:SH_W]),
          .din   (bp_s2_sel_q[l*Z_MAX+:Z_MAX]),
          .dout  (bp_s3_un[l*Z_MAX+:Z_MAX])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_s3_valid_q <= 1'b0;
    end else begin
      bp_s3_valid_q <= bp_s2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (bp_s2_valid_q) begin
      bp_s3_first_q <= bp_s2_first_q;
      bp_s3_last_q  <= bp_s2_last_q;
      bp_s3_col_q   <= bp_s2_col_q;
      bp_s3_thr_q   <= bp_s2_thr_q;
      bp_s3_cv_q    <= bp_s2_cv_q;
      bp_s3_row_q   <= bp_s2_row_q;
      bp_s3_sh_q    <= bp_s2_sh_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s4: count and compare, f = (u >= thr) within Z. The hard bits of the column are read in
  // the same cycle so that they arrive with f.
  reg                       bp_s4_valid_q;
  reg  [         Z_MAX-1:0] bp_s4_f_q;
  reg  [          NB_W-1:0] bp_s4_col_q;
  reg  [      CIRC_MAX-1:0] bp_s4_cv_q;
  reg  [CIRC_MAX*ROW_W-1:0] bp_s4_row_q;
  reg  [ CIRC_MAX*SH_W-1:0] bp_s4_sh_q;
  reg  [   Z_MAX*CNT_W-1:0] bp_u_nxt;
  reg  [         Z_MAX-1:0] bp_f_nxt;
  wire                      bp_s4_take;

  generate
    if (BF_COL_PER_CYC != 0) begin : g_cnt_col
      // All circulants of the column are in this token.
      integer k;
      always @* begin
        for (k = 0; k < Z_MAX; k = k + 1) begin
          bp_u_nxt[k*CNT_W+:CNT_W] = {2'b00, bp_s3_un[k]} + {2'b00, bp_s3_un[Z_MAX+k]} +
              {2'b00, bp_s3_un[2*Z_MAX+k]} + {2'b00, bp_s3_un[3*Z_MAX+k]};
          bp_f_nxt[k] = (bp_u_nxt[k*CNT_W+:CNT_W] >= bp_s3_thr_q);
        end
      end
    end else begin : g_cnt_circ
      // One circulant per token: the count accumulates over the column's tokens.
      reg [Z_MAX*CNT_W-1:0] bp_u_acc_q;
      integer k;
      always @* begin
        for (k = 0; k < Z_MAX; k = k + 1) begin
          bp_u_nxt[k*CNT_W+:CNT_W] = (bp_s3_first_q ? {CNT_W{1'b0}} :
              bp_u_acc_q[k*CNT_W+:CNT_W]) + {2'b00, bp_s3_un[k]};
          bp_f_nxt[k] = (bp_u_nxt[k*CNT_W+:CNT_W] >= bp_s3_thr_q);
        end
      end
      always @(posedge clk) begin
        if (bp_s3_valid_q) begin
          bp_u_acc_q <= bp_u_nxt;
        end
      end
    end
  endgenerate

  assign bp_s4_take = bp_s3_valid_q && bp_s3_last_q;
  assign hb_rd_en   = bp_s4_take;
  assign hb_rd_addr = bp_s3_col_q[COL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_s4_valid_q <= 1'b0;
    end else begin
      bp_s4_valid_q <= bp_s4_take;
    end
  end

  always @(posedge clk) begin
    if (bp_s4_take) begin
      bp_s4_f_q   <= bp_f_nxt & bp_zmask_q;
      bp_s4_col_q <= bp_s3_col_q;
      bp_s4_cv_q  <= bp_s3_cv_q;
      bp_s4_row_q <= bp_s3_row_q;
      bp_s4_sh_q  <= bp_s3_sh_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // s5: forward rotators rot(f, s_t) for every circulant of the column; new hard bits.
  reg                       bp_s5_valid_q;
  reg  [          NB_W-1:0] bp_s5_col_q;
  reg  [      CIRC_MAX-1:0] bp_s5_cv_q;
  reg  [CIRC_MAX*ROW_W-1:0] bp_s5_row_q;
  reg  [         Z_MAX-1:0] bp_s5_cn_q;
  wire [CIRC_MAX*Z_MAX-1:0] bp_s5_fw;

  genvar t;
  generate
    for (t = 0; t < CIRC_MAX; t = t + 1) begin : g_fwd
      bnf_rotator #(
          .Z_MAX (Z_MAX),
          .ELEM_W(1)
      ) u_rot_fwd (
          .clk   (clk),
          .en    (bp_s4_valid_q),
          .z_log2(bp_zl_q),
          .shift (bp_s4_sh_q[t*SH_W+:SH_W]),
          .din   (bp_s4_f_q),
          .dout  (bp_s5_fw[t*Z_MAX+:Z_MAX])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_s5_valid_q <= 1'b0;
    end else begin
      bp_s5_valid_q <= bp_s4_valid_q;
    end
  end

  always @(posedge clk) begin
    if (bp_s4_valid_q) begin
      bp_s5_col_q <= bp_s4_col_q;
      bp_s5_cv_q  <= bp_s4_cv_q;
      bp_s5_row_q <= bp_s4_row_q;
      bp_s5_cn_q  <= hb_rd_data ^ bp_s4_f_q;
    end
  end

  assign hb_wr_en   = bp_s5_valid_q;
  assign hb_wr_addr = bp_s5_col_q[COL_W-1:0];
  assign hb_wr_data = bp_s5_cn_q;

  // ---------------------------------------------------------------------------------------
  // Commit of the syndrome updates.
  reg  [NB_W-1:0] bp_cm_cnt_q;
  wire            bp_commit;
  wire            bp_cm_due;  // in-pass commit point of column w_col - LAG
  wire            bp_stg_empty;
  wire            bp_stg_wr_ready;
  wire            bp_stg_rd_valid;

  generate
    if (BF_COL_PER_CYC != 0) begin : g_cm_col
      // Column j is in s5 exactly when column j + LAG is in s1 (one column per cycle, no
      // stall): commit straight from the forward rotators.
      assign bp_commit       = bp_s5_valid_q;
      assign bp_cm_due       = bp_s5_valid_q && bp_w_valid_q;
      assign bp_stg_empty    = 1'b1;
      assign bp_stg_wr_ready = 1'b1;
      assign bp_stg_rd_valid = bp_s5_valid_q;
      assign cm_valid        = bp_s5_cv_q & {CIRC_MAX{bp_s5_valid_q}};
      assign cm_row          = bp_s5_row_q;
      assign cm_vec          = bp_s5_fw;
    end else begin : g_cm_circ
      // Staging FIFO: column j is committed in the last s1 cycle of column j + LAG, or, once
      // every column has left s1, as soon as it is staged.
      wire [STG_W-1:0] bp_stg_rd_data;
      wire [      2:0] bp_stg_count;

      assign bp_cm_due = bp_w_fin && (bp_w_col_q >= LAG_COL);
      assign bp_commit = bp_wdone_q ? bp_stg_rd_valid : bp_cm_due;

      bnf_fifo_sync #(
          .WIDTH(STG_W),
          .DEPTH(4)
      ) u_stage (
          .clk     (clk),
          .rst_n   (rst_n),
          .wr_valid(bp_s5_valid_q),
          .wr_ready(bp_stg_wr_ready),
          .wr_data ({bp_s5_cv_q, bp_s5_row_q, bp_s5_fw}),
          .rd_valid(bp_stg_rd_valid),
          .rd_ready(bp_commit),
          .rd_data (bp_stg_rd_data),
          .count   (bp_stg_count)
      );

      assign bp_stg_empty = !bp_stg_rd_valid;
      assign cm_valid = bp_stg_rd_data[STG_W-1-:CIRC_MAX] &
          {CIRC_MAX{bp_commit && bp_stg_rd_valid}};
      assign cm_row = bp_stg_rd_data[CIRC_MAX*Z_MAX+:CIRC_MAX*ROW_W];
      assign cm_vec = bp_stg_rd_data[CIRC_MAX*Z_MAX-1:0];

      // The occupancy is not needed: at most three columns wait (Bit-flip decoder page).
      wire [2:0] bp_stg_count_unused;
      assign bp_stg_count_unused = bp_stg_count;
    end
  endgenerate

  always @(posedge clk) begin
    if (start) begin
      bp_cm_cnt_q <= {NB_W{1'b0}};
    end else if (bp_commit) begin
      bp_cm_cnt_q <= bp_cm_cnt_q + {{(NB_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flip count per column.
  reg [PEND_W-1:0] bp_fl_pend_q;

  bnf_popcount #(
      .W   (Z_MAX),
      .LEAF(8)
  ) u_flips (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bp_s4_valid_q),
      .din      (bp_s4_f_q),
      .out_valid(fl_valid),
      .count    (fl_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_fl_pend_q <= {PEND_W{1'b0}};
    end else begin
      bp_fl_pend_q <= bp_fl_pend_q + {{(PEND_W - 1) {1'b0}}, bp_s4_valid_q} -
          {{(PEND_W - 1) {1'b0}}, fl_valid};
    end
  end

  // Signals used in one mode only, and the commit-point and FIFO status kept for the checker.
  wire bp_mode_unused;
  assign bp_mode_unused = ^{bp_w_plast_q, bp_w_tlast_q, bp_s3_first_q, bp_cm_due,
      bp_stg_wr_ready, bp_stg_rd_valid};

  assign done = bp_active_q && bp_wdone_q && (bp_cm_cnt_q == bp_nb_q) && !bp_s2_valid_q &&
      !bp_s3_valid_q && !bp_s4_valid_q && !bp_s5_valid_q && bp_stg_empty &&
      (bp_fl_pend_q == {PEND_W{1'b0}});

endmodule
