// bnf_ldpc_ms_node: node pipeline stages S1 to S4 and F of the layered min-sum decoder.
//
// Function: for each issued pair (i1_go) and each check row r < Z, lane by lane:
//   S1: sign store and (first pair of a layer) compact store read data, registered.
//   S2: rotate the posteriors (bnf_rotator, ELEM_W = 8): P_e[r] = P[j_e][(r + s_e) mod Z];
//       expand the old message R_e = (sq_e ^ par ? -1 : +1) * (e == idx ? r2 : r1), zero in
//       iteration 0.
//   S3: d = P_e - R_e, Q_e = sat(d) to [-127, 127], m_e = min(|d|, 31), hard bit P_e < 0.
//   S4: compare-select of the lanes with the running min1, min2, idx, sign parity and hard-bit
//       parity (lane 0 precedes lane 1; the running minimum wins ties); Q and hard bits to the
//       Q store (qs_*); sq_e = (Q_e < 0) to the sign store.
//   F (cycle after a layer's last pair at S4): r1/r2 = max(min - MS_OFFSET, 0) with idx and par
//       to the compact store and to the write pipeline (f_*); f_lay_ok when every check row's
//       hard decisions are satisfied.
// Latency: i1_go in t -> S4 in t + 4 -> F in t + 5. No stalls after I1.
`include "bnf_assert.vh"

module bnf_ldpc_ms_node #(
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer BR_MAX = 14,
    parameter integer CPC    = 2
) (
    // clock and reset
    input  wire                                               clk,
    input  wire                                               rst_n,
    // stage I1 pair (sign and compact store reads follow i1_v; the pair enters S1 with i1_go)
    input  wire                                               i1_v,
    input  wire                                               i1_go,
    input  wire                                               i1_ctx,
    input  wire [$clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] i1_pair,
    input  wire [                                    CPC-1:0] i1_lv,
    input  wire [                                  CPC*6-1:0] i1_e,
    input  wire [                     CPC*$clog2(BC_MAX)-1:0] i1_col,
    input  wire [                      CPC*$clog2(Z_MAX)-1:0] i1_shift,
    input  wire                                               i1_first,
    input  wire                                               i1_last,
    input  wire [    ((BR_MAX > 1) ? $clog2(BR_MAX) : 1)-1:0] i1_layer,
    input  wire [                                        5:0] i1_iter,
    input  wire                                               i1_lay_eoi,
    // S2 posteriors from the banks
    input  wire [                            CPC*Z_MAX*8-1:0] p_s2,
    // context circulant sizes and offsets (context c in field c)
    input  wire [                                        7:0] cx_z_log2,
    input  wire [                                        5:0] cx_offset,
    // S4: Q store write
    output wire                                               qs_wr_en,
    output wire [                            CPC*Z_MAX*9-1:0] qs_data,
    output wire [                                    CPC-1:0] qs_lv,
    output wire [                                  CPC*6-1:0] qs_e,
    output wire [                     CPC*$clog2(BC_MAX)-1:0] qs_col,
    output wire [                      CPC*$clog2(Z_MAX)-1:0] qs_shift,
    // F: finalized layer
    output wire                                               f_v,
    output wire                                               f_ctx,
    output wire [                                        5:0] f_iter,
    output wire                                               f_lay_eoi,
    output wire [                                        6:0] f_npairs,
    output wire [                               Z_MAX*17-1:0] f_msg,
    output wire                                               f_lay_ok
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer ZLW = $clog2(ZW + 1);
  localparam integer NPAIR = (4 * BC_MAX + 2 * BR_MAX) / CPC;
  localparam integer PAW = $clog2(NPAIR);
  localparam integer LAYW = (BR_MAX > 1) ? $clog2(BR_MAX) : 1;
  localparam integer EW = 6;
  localparam integer ITW = 6;
  localparam integer PW = 8;
  localparam integer MAGW = 5;
  localparam integer MAG_MAX = 31;
  localparam integer P_MAX = 127;
  // Compact message per check row: {par, idx, r2, r1}.
  localparam integer CM_R1 = 0;
  localparam integer CM_R2 = 5;
  localparam integer CM_IDX = 10;
  localparam integer CM_PAR = 16;
  localparam integer CMW = 17;
  // Q store element: {hard bit, Q}.
  localparam integer QEW = 9;
  // Sign and compact store sizes.
  localparam integer SG_D = 2 * NPAIR;
  localparam integer SGAW = $clog2(SG_D);
  localparam integer CM_D = 2 * BR_MAX;
  localparam integer CMAW = $clog2(CM_D);
  localparam [31:0] NPAIR32 = NPAIR;
  localparam [31:0] BR_MAX32 = BR_MAX;
  localparam [SGAW-1:0] SG_BASE1 = NPAIR32[SGAW-1:0];
  localparam [CMAW-1:0] CM_BASE1 = BR_MAX32[CMAW-1:0];

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_z, Z_MAX >= 2 && (1 << ZW) == Z_MAX)

  // Elements below Z = 2**z_log2.
  function [Z_MAX-1:0] f_zmask(input [3:0] zl);
    integer r;
    begin
      for (r = 0; r < Z_MAX; r = r + 1) begin
        f_zmask[r] = ((r >> zl) == 0);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Sideband pipeline S1..S4, F
  // ---------------------------------------------------------------------------------------------
  reg                nd_s1_v_q;
  reg                nd_s2_v_q;
  reg                nd_s3_v_q;
  reg                nd_s4_v_q;
  reg                nd_f_v_q;
  reg                nd_ctx_q       [1:4];
  reg [     PAW-1:0] nd_pair_q      [1:4];
  reg [     CPC-1:0] nd_lv_q        [1:4];
  reg [  CPC*EW-1:0] nd_e_q         [1:4];
  reg [CPC*COLW-1:0] nd_col_q       [1:4];
  reg [  CPC*ZW-1:0] nd_shift_q     [1:4];
  reg                nd_first_q     [1:4];
  reg                nd_last_q      [1:4];
  reg [    LAYW-1:0] nd_layer_q     [1:4];
  reg [     ITW-1:0] nd_iter_q      [1:4];
  reg                nd_lay_eoi_q   [1:4];
  reg                nd_f_ctx_q;
  reg [    LAYW-1:0] nd_f_layer_q;
  reg [     ITW-1:0] nd_f_iter_q;
  reg                nd_f_lay_eoi_q;
  reg [         6:0] nd_pcnt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nd_s1_v_q <= 1'b0;
      nd_s2_v_q <= 1'b0;
      nd_s3_v_q <= 1'b0;
      nd_s4_v_q <= 1'b0;
      nd_f_v_q  <= 1'b0;
    end else begin
      nd_s1_v_q <= i1_go;
      nd_s2_v_q <= nd_s1_v_q;
      nd_s3_v_q <= nd_s2_v_q;
      nd_s4_v_q <= nd_s3_v_q;
      nd_f_v_q  <= nd_s4_v_q && nd_last_q[4];
    end
  end

  always @(posedge clk) begin
    if (i1_go) begin
      nd_ctx_q[1]     <= i1_ctx;
      nd_pair_q[1]    <= i1_pair;
      nd_lv_q[1]      <= i1_lv;
      nd_e_q[1]       <= i1_e;
      nd_col_q[1]     <= i1_col;
      nd_shift_q[1]   <= i1_shift;
      nd_first_q[1]   <= i1_first;
      nd_last_q[1]    <= i1_last;
      nd_layer_q[1]   <= i1_layer;
      nd_iter_q[1]    <= i1_iter;
      nd_lay_eoi_q[1] <= i1_lay_eoi;
    end
  end

  genvar k;
  generate
    for (k = 2; k <= 4; k = k + 1) begin : g_side
      wire nd_adv;
      assign nd_adv = (k == 2) ? nd_s1_v_q : ((k == 3) ? nd_s2_v_q : nd_s3_v_q);
      always @(posedge clk) begin
        if (nd_adv) begin
          nd_ctx_q[k]     <= nd_ctx_q[k-1];
          nd_pair_q[k]    <= nd_pair_q[k-1];
          nd_lv_q[k]      <= nd_lv_q[k-1];
          nd_e_q[k]       <= nd_e_q[k-1];
          nd_col_q[k]     <= nd_col_q[k-1];
          nd_shift_q[k]   <= nd_shift_q[k-1];
          nd_first_q[k]   <= nd_first_q[k-1];
          nd_last_q[k]    <= nd_last_q[k-1];
          nd_layer_q[k]   <= nd_layer_q[k-1];
          nd_iter_q[k]    <= nd_iter_q[k-1];
          nd_lay_eoi_q[k] <= nd_lay_eoi_q[k-1];
        end
      end
    end
  endgenerate

  // Pairs of the layer so far, and the F stage sideband.
  always @(posedge clk) begin
    if (nd_s4_v_q) begin
      nd_pcnt_q      <= nd_first_q[4] ? 7'd1 : nd_pcnt_q + 1'b1;
      nd_f_ctx_q     <= nd_ctx_q[4];
      nd_f_layer_q   <= nd_layer_q[4];
      nd_f_iter_q    <= nd_iter_q[4];
      nd_f_lay_eoi_q <= nd_lay_eoi_q[4];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Sign store and compact store
  // ---------------------------------------------------------------------------------------------
  wire [SGAW-1:0] nd_sg_rd_addr;
  wire [SGAW-1:0] nd_sg_wr_addr;
  wire [CPC*Z_MAX-1:0] nd_sg_wr_data;
  wire [CPC*Z_MAX-1:0] nd_sg_rd_data;
  wire [CMAW-1:0] nd_cm_rd_addr;
  wire [CMAW-1:0] nd_cm_wr_addr;
  wire [Z_MAX*CMW-1:0] nd_cm_wr_data;
  wire [Z_MAX*CMW-1:0] nd_cm_rd_data;

  assign nd_sg_rd_addr = (i1_ctx ? SG_BASE1 : {SGAW{1'b0}}) + {{(SGAW - PAW) {1'b0}}, i1_pair};
  assign nd_sg_wr_addr = (nd_ctx_q[4] ? SG_BASE1 : {SGAW{1'b0}}) +
      {{(SGAW - PAW) {1'b0}}, nd_pair_q[4]};
  assign nd_cm_rd_addr = (i1_ctx ? CM_BASE1 : {CMAW{1'b0}}) + {{(CMAW - LAYW) {1'b0}}, i1_layer};
  assign nd_cm_wr_addr = (nd_f_ctx_q ? CM_BASE1 : {CMAW{1'b0}}) +
      {{(CMAW - LAYW) {1'b0}}, nd_f_layer_q};

  bnf_ram_2p #(
      .WIDTH(CPC * Z_MAX),
      .DEPTH(SG_D)
  ) u_sign_store (
      .clk    (clk),
      .wr_en  (nd_s4_v_q),
      .wr_addr(nd_sg_wr_addr),
      .wr_data(nd_sg_wr_data),
      .rd_en  (i1_v),
      .rd_addr(nd_sg_rd_addr),
      .rd_data(nd_sg_rd_data)
  );

  bnf_ram_2p #(
      .WIDTH(Z_MAX * CMW),
      .DEPTH(CM_D)
  ) u_compact_store (
      .clk    (clk),
      .wr_en  (nd_f_v_q),
      .wr_addr(nd_cm_wr_addr),
      .wr_data(nd_cm_wr_data),
      .rd_en  (i1_v && i1_first),
      .rd_addr(nd_cm_rd_addr),
      .rd_data(nd_cm_rd_data)
  );

  // S1 -> S2: old signs of the pair; old message held for the layer.
  reg [CPC*Z_MAX-1:0] nd_sg_s2_q;
  reg [Z_MAX*CMW-1:0] nd_cm_s2_q;

  always @(posedge clk) begin
    if (nd_s1_v_q) begin
      nd_sg_s2_q <= nd_sg_rd_data;
    end
  end

  always @(posedge clk) begin
    if (nd_s1_v_q && nd_first_q[1]) begin
      nd_cm_s2_q <= nd_cm_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // S2..S4 datapath per lane
  // ---------------------------------------------------------------------------------------------
  wire [ZLW-1:0] nd_zl_s2;
  wire           nd_it0_s2;

  assign nd_zl_s2  = nd_ctx_q[2] ? cx_z_log2[4+:ZLW] : cx_z_log2[0+:ZLW];
  assign nd_it0_s2 = (nd_iter_q[2] == {ITW{1'b0}});

  // Per lane and row at S4: magnitude, Q sign and hard bit.
  wire [MAGW-1:0] nd_m_s4 [0:CPC-1][0:Z_MAX-1];
  wire            nd_sq_s4[0:CPC-1][0:Z_MAX-1];
  wire            nd_hp_s4[0:CPC-1][0:Z_MAX-1];

  genvar l;
  genvar r;
  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_lane
      wire [  Z_MAX*PW-1:0] nd_prot_s3;
      wire [        EW-1:0] nd_e_s2;
      reg  [Z_MAX*MAGW-1:0] nd_rmag_s3_q;
      reg  [     Z_MAX-1:0] nd_rsgn_s3_q;
      reg  [  Z_MAX*PW-1:0] nd_q_s4_q;
      reg  [Z_MAX*MAGW-1:0] nd_m_s4_q;
      reg  [     Z_MAX-1:0] nd_hp_s4_q;

      assign nd_e_s2 = nd_e_q[2][l*EW+:EW];

      // S2: rotation into check-row order.
      bnf_rotator #(
          .Z_MAX (Z_MAX),
          .ELEM_W(PW)
      ) u_rot (
          .clk   (clk),
          .en    (nd_s2_v_q),
          .z_log2(nd_zl_s2),
          .shift (nd_shift_q[2][l*ZW+:ZW]),
          .din   (p_s2[l*Z_MAX*PW+:Z_MAX*PW]),
          .dout  (nd_prot_s3)
      );

      for (r = 0; r < Z_MAX; r = r + 1) begin : g_row
        // S2: expand the old check message of this edge.
        wire [MAGW-1:0] nd_r1;
        wire [MAGW-1:0] nd_r2;
        wire [  EW-1:0] nd_idx;
        wire            nd_par;
        wire [MAGW-1:0] nd_rmag_s2;
        wire            nd_rsgn_s2;
        assign nd_r1 = nd_cm_s2_q[r*CMW+CM_R1+:MAGW];
        assign nd_r2 = nd_cm_s2_q[r*CMW+CM_R2+:MAGW];
        assign nd_idx = nd_cm_s2_q[r*CMW+CM_IDX+:EW];
        assign nd_par = nd_cm_s2_q[r*CMW+CM_PAR];
        assign nd_rmag_s2 = nd_it0_s2 ? {MAGW{1'b0}} : ((nd_e_s2 == nd_idx) ? nd_r2 : nd_r1);
        assign nd_rsgn_s2 = !nd_it0_s2 && (nd_sg_s2_q[l*Z_MAX+r] ^ nd_par);

        always @(posedge clk) begin
          if (nd_s2_v_q) begin
            nd_rmag_s3_q[r*MAGW+:MAGW] <= nd_rmag_s2;
            nd_rsgn_s3_q[r]            <= nd_rsgn_s2;
          end
        end

        // S3: Q = sat(P - R), m = min(|P - R|, 31).
        wire signed [  PW-1:0] nd_p;
        wire signed [     8:0] nd_d;
        wire        [     8:0] nd_ad;
        wire        [  PW-1:0] nd_q;
        wire        [MAGW-1:0] nd_m;
        assign nd_p = nd_prot_s3[r*PW+:PW];
        assign nd_d  = nd_rsgn_s3_q[r] ? ({nd_p[PW-1], nd_p} + {4'd0, nd_rmag_s3_q[r*MAGW+:MAGW]}) :
                                         ({nd_p[PW-1], nd_p} - {4'd0, nd_rmag_s3_q[r*MAGW+:MAGW]});
        assign nd_ad = nd_d[8] ? (9'd0 - nd_d) : nd_d;
        assign nd_q = (nd_d > $signed(
            9'd127
        )) ? P_MAX[PW-1:0] : ((nd_d < $signed(
            -9'sd127
        )) ? 8'h81 : nd_d[PW-1:0]);
        assign nd_m = (nd_ad[8:MAGW] != 0) ? MAG_MAX[MAGW-1:0] : nd_ad[MAGW-1:0];

        always @(posedge clk) begin
          if (nd_s3_v_q) begin
            nd_q_s4_q[r*PW+:PW]     <= nd_q;
            nd_m_s4_q[r*MAGW+:MAGW] <= nd_m;
            nd_hp_s4_q[r]           <= nd_p[PW-1];
          end
        end

        assign nd_m_s4[l][r] = nd_m_s4_q[r*MAGW+:MAGW];
        assign nd_sq_s4[l][r] = nd_q_s4_q[r*PW+PW-1];
        assign nd_hp_s4[l][r] = nd_hp_s4_q[r];
        assign qs_data[(l*Z_MAX+r)*QEW+:QEW] = {nd_hp_s4_q[r], nd_q_s4_q[r*PW+:PW]};
        assign nd_sg_wr_data[l*Z_MAX+r] = nd_q_s4_q[r*PW+PW-1];
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // S4: compare-select per check row, and F: finalize
  // ---------------------------------------------------------------------------------------------
  wire [Z_MAX-1:0] nd_zmask_f;
  wire [Z_MAX-1:0] nd_hp_f;

  wire [      2:0] nd_off_f;

  assign nd_zmask_f = f_zmask(nd_f_ctx_q ? cx_z_log2[7:4] : cx_z_log2[3:0]);
  assign nd_off_f   = nd_f_ctx_q ? cx_offset[5:3] : cx_offset[2:0];

  generate
    for (r = 0; r < Z_MAX; r = r + 1) begin : g_cs
      reg  [MAGW-1:0] nd_min1_q;
      reg  [MAGW-1:0] nd_min2_q;
      reg  [  EW-1:0] nd_idx_q;
      reg             nd_par_q;
      reg             nd_hpar_q;
      wire [MAGW-1:0] nd_a1;
      wire [MAGW-1:0] nd_a2;
      wire [  EW-1:0] nd_ai;
      wire            nd_ap;
      wire            nd_ah;
      wire [MAGW-1:0] nd_pmin;
      wire [MAGW-1:0] nd_pmax;
      wire [  EW-1:0] nd_pidx;
      wire            nd_psq;
      wire            nd_php;
      wire            nd_take;
      wire [MAGW-1:0] nd_m2_take;

      // Running state, or the layer's initial state on its first pair.
      assign nd_a1 = nd_first_q[4] ? MAG_MAX[MAGW-1:0] : nd_min1_q;
      assign nd_a2 = nd_first_q[4] ? MAG_MAX[MAGW-1:0] : nd_min2_q;
      assign nd_ai = nd_first_q[4] ? {EW{1'b0}} : nd_idx_q;
      assign nd_ap = !nd_first_q[4] && nd_par_q;
      assign nd_ah = !nd_first_q[4] && nd_hpar_q;

      if (CPC == 2) begin : g_pair2
        wire nd_v0;
        wire nd_v1;
        wire nd_l1_wins;
        assign nd_v0 = nd_lv_q[4][0];
        assign nd_v1 = nd_lv_q[4][1];
        // Lane 1 holds the later edge: it wins only on a strictly smaller magnitude.
        assign nd_l1_wins = nd_v1 && (!nd_v0 || (nd_m_s4[1][r] < nd_m_s4[0][r]));
        assign nd_pmin = nd_l1_wins ? nd_m_s4[1][r] : nd_m_s4[0][r];
        assign nd_pidx = nd_l1_wins ? nd_e_q[4][EW+:EW] : nd_e_q[4][0+:EW];
        assign nd_pmax = (nd_v0 && nd_v1) ? (nd_l1_wins ? nd_m_s4[0][r] : nd_m_s4[1][r]) :
                                            MAG_MAX[MAGW-1:0];
        assign nd_psq = (nd_v0 && nd_sq_s4[0][r]) ^ (nd_v1 && nd_sq_s4[1][r]);
        assign nd_php = (nd_v0 && nd_hp_s4[0][r]) ^ (nd_v1 && nd_hp_s4[1][r]);
        assign nd_m2_take = (nd_pmax < nd_a1) ? nd_pmax : nd_a1;
      end else begin : g_pair1
        assign nd_pmin = nd_m_s4[0][r];
        assign nd_pidx = nd_e_q[4][0+:EW];
        assign nd_pmax = MAG_MAX[MAGW-1:0];
        assign nd_psq = nd_lv_q[4][0] && nd_sq_s4[0][r];
        assign nd_php = nd_lv_q[4][0] && nd_hp_s4[0][r];
        // One edge per cycle: the running min1 becomes min2 when the new edge is smaller.
        assign nd_m2_take = nd_a1;
        wire nd_unused_pmax;
        assign nd_unused_pmax = ^nd_pmax;
      end

      // The pair's minimum replaces min1 only when strictly smaller (earlier edges win ties).
      assign nd_take = (nd_lv_q[4] != {CPC{1'b0}}) && (nd_pmin < nd_a1);

      always @(posedge clk) begin
        if (nd_s4_v_q) begin
          nd_min1_q <= nd_take ? nd_pmin : nd_a1;
          nd_idx_q  <= nd_take ? nd_pidx : nd_ai;
          nd_min2_q <= nd_take ? nd_m2_take : ((nd_pmin < nd_a2) ? nd_pmin : nd_a2);
          nd_par_q  <= nd_ap ^ nd_psq;
          nd_hpar_q <= nd_ah ^ nd_php;
        end
      end

      // F: offset applied to both minima.
      wire [MAGW-1:0] nd_off;
      wire [MAGW-1:0] nd_f_r1;
      wire [MAGW-1:0] nd_f_r2;
      assign nd_off = {2'b00, nd_off_f};
      assign nd_f_r1 = (nd_min1_q > nd_off) ? (nd_min1_q - nd_off) : {MAGW{1'b0}};
      assign nd_f_r2 = (nd_min2_q > nd_off) ? (nd_min2_q - nd_off) : {MAGW{1'b0}};
      assign nd_cm_wr_data[r*CMW+:CMW] = {nd_par_q, nd_idx_q, nd_f_r2, nd_f_r1};
      assign nd_hp_f[r] = nd_hpar_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  assign qs_wr_en  = nd_s4_v_q;
  assign qs_lv     = nd_lv_q[4];
  assign qs_e      = nd_e_q[4];
  assign qs_col    = nd_col_q[4];
  assign qs_shift  = nd_shift_q[4];

  assign f_v       = nd_f_v_q;
  assign f_ctx     = nd_f_ctx_q;
  assign f_iter    = nd_f_iter_q;
  assign f_lay_eoi = nd_f_lay_eoi_q;
  assign f_npairs  = nd_pcnt_q;
  assign f_msg     = nd_cm_wr_data;
  assign f_lay_ok  = ((nd_hp_f & nd_zmask_f) == {Z_MAX{1'b0}});

endmodule
