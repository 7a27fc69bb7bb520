// bnf_ldpc_ms_wr: Q store, finalize buffer and write pipeline W0..W3 of the min-sum decoder.
//
// Function: the Q store (one bnf_ram_2p per lane, Q_DEPTH pairs of Z_MAX {hard bit, Q}, plus a
//   sideband bnf_ram_2p with lane valid, edge index, column and shift) is written at S4 in issue
//   order. A finalized layer (f_v) goes into the finalize buffer (LAY_MAX words of the compact
//   message, flop-sized bnf_ram_2p slices) and the descriptor FIFO (flops: context, iteration,
//   last layer of the iteration, pair count). Write phases run in finalize order, one pair per
//   cycle, back to back:
//   W0: Q store and sideband read (q_release); finalize buffer read on the first pair
//       (fin_release).
//   W1: R_e = (Q_e < 0 ^ par ? -1 : +1) * (e == idx ? r2 : r1); P_new = sat(Q_e + R_e); sign
//       change (P_new < 0) != hard bit; inverse shift (Z - s) mod Z.
//   W2: inverse bnf_rotator per lane; OR of the sign changes; w2_* for the pending-bit clear.
//   W3: posterior write w3_* (lanes of a context that has terminated are squashed by
//       cx_squash); w3_ev_* reports the pair to the context control.
// Latency: W0 in t -> bank write in t + 3. The pipeline never stalls.
`include "bnf_assert.vh"

module bnf_ldpc_ms_wr #(
    parameter integer Z_MAX   = 128,
    parameter integer BC_MAX  = 144,
    parameter integer CPC     = 2,
    parameter integer Q_DEPTH = 128,
    parameter integer LAY_MAX = 4
) (
    // clock and reset
    input  wire                                clk,
    input  wire                                rst_n,
    // S4: Q store write
    input  wire                                qs_wr_en,
    input  wire [             CPC*Z_MAX*9-1:0] qs_data,
    input  wire [                     CPC-1:0] qs_lv,
    input  wire [                   CPC*6-1:0] qs_e,
    input  wire [      CPC*$clog2(BC_MAX)-1:0] qs_col,
    input  wire [       CPC*$clog2(Z_MAX)-1:0] qs_shift,
    // F: finalized layer
    input  wire                                f_v,
    input  wire                                f_ctx,
    input  wire [                         5:0] f_iter,
    input  wire                                f_lay_eoi,
    input  wire [                         6:0] f_npairs,
    input  wire [                Z_MAX*17-1:0] f_msg,
    // context circulant sizes and squash (context has decided)
    input  wire [                         7:0] cx_z_log2,
    input  wire [                         1:0] cx_squash,
    // credit returns
    output wire                                q_release,
    output wire                                fin_release,
    // W2: pending-bit clear and forwarding match
    output wire [                     CPC-1:0] w2_lv,
    output wire                                w2_ctx,
    output wire [      CPC*$clog2(BC_MAX)-1:0] w2_col,
    // W3: posterior write (w3_lv: lanes present, squashed or not)
    output wire [                     CPC-1:0] w3_lv,
    output wire [                     CPC-1:0] w3_wr_en,
    output wire                                w3_ctx,
    output wire [      CPC*$clog2(BC_MAX)-1:0] w3_col,
    output wire [CPC*$clog2(BC_MAX / CPC)-1:0] w3_addr,
    output wire [             CPC*Z_MAX*8-1:0] w3_data,
    // W3: pair report
    output wire                                w3_ev_v,
    output wire                                w3_ev_ctx,
    output wire                                w3_ev_chg,
    output wire                                w3_ev_lastp,
    output wire                                w3_ev_eoi,
    output wire [                         5:0] w3_ev_iter
);

  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer ZLW = $clog2(ZW + 1);
  localparam integer BAW = $clog2(BC_MAX / CPC);
  localparam integer EW = 6;
  localparam integer ITW = 6;
  localparam integer PW = 8;
  localparam integer MAGW = 5;
  localparam integer QEW = 9;
  localparam integer CMW = 17;
  localparam integer CM_R1 = 0;
  localparam integer CM_R2 = 5;
  localparam integer CM_IDX = 10;
  localparam integer CM_PAR = 16;
  localparam integer QAW = $clog2(Q_DEPTH);
  localparam integer LAW = $clog2(LAY_MAX);
  // Sideband word per lane: {shift, col, e, valid}.
  localparam integer SB_V = 0;
  localparam integer SB_E = 1;
  localparam integer SB_COL = SB_E + EW;
  localparam integer SB_SH = SB_COL + COLW;
  localparam integer SBW = SB_SH + ZW;
  // Descriptor: {npairs, eoi, iter, ctx}.
  localparam integer DS_CTX = 0;
  localparam integer DS_IT = 1;
  localparam integer DS_EOI = DS_IT + ITW;
  localparam integer DS_NP = DS_EOI + 1;
  localparam integer DSW = DS_NP + 7;
  // Finalize buffer slices (each within the RAM wrapper's flop limit).
  localparam integer FLOP_RAM_BITS = 4096;
  localparam integer FB_WIDTH = Z_MAX * CMW;
  localparam integer FB_SLICE_W = FLOP_RAM_BITS / LAY_MAX;
  localparam integer FB_SLICES = (FB_WIDTH + FB_SLICE_W - 1) / FB_SLICE_W;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_qd, (1 << QAW) == Q_DEPTH)
  `BNF_ELAB_CHECK(g_chk_ld, (1 << LAW) == LAY_MAX && LAY_MAX >= 2)

  // ---------------------------------------------------------------------------------------------
  // Q store and sideband store (FIFO order)
  // ---------------------------------------------------------------------------------------------
  reg  [          QAW-1:0] wr_q_wp_q;
  reg  [          QAW-1:0] wr_q_rp_q;
  wire                     wr_w0_v;
  wire [      CPC*SBW-1:0] wr_sb_wdata;
  wire [      CPC*SBW-1:0] wr_sb_rdata;
  wire [CPC*Z_MAX*QEW-1:0] wr_q_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q_wp_q <= {QAW{1'b0}};
      wr_q_rp_q <= {QAW{1'b0}};
    end else begin
      if (qs_wr_en) begin
        wr_q_wp_q <= wr_q_wp_q + 1'b1;
      end
      if (wr_w0_v) begin
        wr_q_rp_q <= wr_q_rp_q + 1'b1;
      end
    end
  end

  genvar l;
  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_qs
      assign wr_sb_wdata[l*SBW+:SBW] = {
        qs_shift[l*ZW+:ZW], qs_col[l*COLW+:COLW], qs_e[l*EW+:EW], qs_lv[l]
      };

      bnf_ram_2p #(
          .WIDTH(Z_MAX * QEW),
          .DEPTH(Q_DEPTH)
      ) u_q_store (
          .clk    (clk),
          .wr_en  (qs_wr_en),
          .wr_addr(wr_q_wp_q),
          .wr_data(qs_data[l*Z_MAX*QEW+:Z_MAX*QEW]),
          .rd_en  (wr_w0_v),
          .rd_addr(wr_q_rp_q),
          .rd_data(wr_q_rdata[l*Z_MAX*QEW+:Z_MAX*QEW])
      );
    end
  endgenerate

  bnf_ram_2p #(
      .WIDTH(CPC * SBW),
      .DEPTH(Q_DEPTH)
  ) u_side_store (
      .clk    (clk),
      .wr_en  (qs_wr_en),
      .wr_addr(wr_q_wp_q),
      .wr_data(wr_sb_wdata),
      .rd_en  (wr_w0_v),
      .rd_addr(wr_q_rp_q),
      .rd_data(wr_sb_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Finalize buffer and descriptor FIFO
  // ---------------------------------------------------------------------------------------------
  reg  [      LAW-1:0] wr_fin_wp_q;
  reg  [      LAW-1:0] wr_fin_rp_q;
  reg  [        LAW:0] wr_ds_cnt_q;
  reg  [      DSW-1:0] wr_ds_mem_q  [0:LAY_MAX-1];
  wire [      DSW-1:0] wr_ds_head;
  wire                 wr_start;
  wire [Z_MAX*CMW-1:0] wr_fin_rdata;

  // The buffer is split into slices of at most FLOP_RAM_BITS so that each stays in flops: a
  // few words of a wide message would otherwise occupy a row of mostly empty macros.
  genvar fs;
  generate
    for (fs = 0; fs < FB_SLICES; fs = fs + 1) begin : g_fin
      localparam integer FB_LSB = fs * FB_SLICE_W;
      localparam integer FB_W = (FB_LSB + FB_SLICE_W > FB_WIDTH) ? FB_WIDTH - FB_LSB : FB_SLICE_W;

      bnf_ram_2p #(
          .WIDTH(FB_W),
          .DEPTH(LAY_MAX)
      ) u_fin_buf (
          .clk    (clk),
          .wr_en  (f_v),
          .wr_addr(wr_fin_wp_q),
          .wr_data(f_msg[FB_LSB+:FB_W]),
          .rd_en  (wr_start),
          .rd_addr(wr_fin_rp_q),
          .rd_data(wr_fin_rdata[FB_LSB+:FB_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_fin_wp_q <= {LAW{1'b0}};
      wr_fin_rp_q <= {LAW{1'b0}};
      wr_ds_cnt_q <= {(LAW + 1) {1'b0}};
    end else begin
      if (f_v) begin
        wr_fin_wp_q <= wr_fin_wp_q + 1'b1;
      end
      if (wr_start) begin
        wr_fin_rp_q <= wr_fin_rp_q + 1'b1;
      end
      if (f_v != wr_start) begin
        wr_ds_cnt_q <= f_v ? wr_ds_cnt_q + 1'b1 : wr_ds_cnt_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (f_v) begin
      wr_ds_mem_q[wr_fin_wp_q] <= {f_npairs, f_lay_eoi, f_iter, f_ctx};
    end
  end

  assign wr_ds_head = wr_ds_mem_q[wr_fin_rp_q];

  // ---------------------------------------------------------------------------------------------
  // W0: write phase sequencing
  // ---------------------------------------------------------------------------------------------
  reg            wr_act_q;
  reg  [    6:0] wr_rem_q;
  reg            wr_ctx_q;
  reg  [ITW-1:0] wr_iter_q;
  reg            wr_eoi_q;
  wire           wr_w0_ctx;
  wire [ITW-1:0] wr_w0_iter;
  wire           wr_w0_eoi;
  wire           wr_w0_lastp;

  assign wr_start    = !wr_act_q && (wr_ds_cnt_q != 0);
  assign wr_w0_v     = wr_act_q || wr_start;
  assign wr_w0_ctx   = wr_act_q ? wr_ctx_q : wr_ds_head[DS_CTX];
  assign wr_w0_iter  = wr_act_q ? wr_iter_q : wr_ds_head[DS_IT+:ITW];
  assign wr_w0_eoi   = wr_act_q ? wr_eoi_q : wr_ds_head[DS_EOI];
  assign wr_w0_lastp = wr_act_q ? (wr_rem_q == 7'd1) : (wr_ds_head[DS_NP+:7] == 7'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_act_q <= 1'b0;
      wr_rem_q <= 7'd0;
    end else if (wr_start) begin
      wr_act_q <= (wr_ds_head[DS_NP+:7] != 7'd1);
      wr_rem_q <= wr_ds_head[DS_NP+:7] - 1'b1;
    end else if (wr_act_q) begin
      wr_act_q <= (wr_rem_q != 7'd1);
      wr_rem_q <= wr_rem_q - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wr_start) begin
      wr_ctx_q  <= wr_ds_head[DS_CTX];
      wr_iter_q <= wr_ds_head[DS_IT+:ITW];
      wr_eoi_q  <= wr_ds_head[DS_EOI];
    end
  end

  assign q_release   = wr_w0_v;
  assign fin_release = wr_start;

  // ---------------------------------------------------------------------------------------------
  // W1..W3 sideband
  // ---------------------------------------------------------------------------------------------
  reg                wr_v_q    [1:3];
  reg                wr_pctx_q [1:3];
  reg [     ITW-1:0] wr_piter_q[1:3];
  reg                wr_peoi_q [1:3];
  reg                wr_plast_q[1:3];
  reg [     CPC-1:0] wr_lv_q   [2:3];
  reg [CPC*COLW-1:0] wr_col_q  [2:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_v_q[1] <= 1'b0;
      wr_v_q[2] <= 1'b0;
      wr_v_q[3] <= 1'b0;
    end else begin
      wr_v_q[1] <= wr_w0_v;
      wr_v_q[2] <= wr_v_q[1];
      wr_v_q[3] <= wr_v_q[2];
    end
  end

  always @(posedge clk) begin
    if (wr_w0_v) begin
      wr_pctx_q[1]  <= wr_w0_ctx;
      wr_piter_q[1] <= wr_w0_iter;
      wr_peoi_q[1]  <= wr_w0_eoi;
      wr_plast_q[1] <= wr_w0_lastp;
    end
  end

  genvar k;
  generate
    for (k = 2; k <= 3; k = k + 1) begin : g_side
      always @(posedge clk) begin
        if (wr_v_q[k-1]) begin
          wr_pctx_q[k]  <= wr_pctx_q[k-1];
          wr_piter_q[k] <= wr_piter_q[k-1];
          wr_peoi_q[k]  <= wr_peoi_q[k-1];
          wr_plast_q[k] <= wr_plast_q[k-1];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_v_q[2]) begin
      wr_lv_q[3]  <= wr_lv_q[2];
      wr_col_q[3] <= wr_col_q[2];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // W1: new message, new posterior, sign change; W2: inverse rotation
  // ---------------------------------------------------------------------------------------------
  wire [      ZLW-1:0] wr_zl_w1;
  wire [      ZLW-1:0] wr_zl_w2;
  wire [         ZW:0] wr_zmax_w1;
  wire [    Z_MAX-1:0] wr_zmask_w1;
  reg  [CPC*Z_MAX-1:0] wr_chg_w2_q;
  reg                  wr_chg_w3_q;
  wire [      CPC-1:0] wr_lv_w1_all;
  wire [ CPC*COLW-1:0] wr_col_w1_all;

  assign wr_zl_w1 = wr_pctx_q[1] ? cx_z_log2[4+:ZLW] : cx_z_log2[0+:ZLW];
  wire wr_unused_zl;
  assign wr_unused_zl = ^cx_z_log2;
  assign wr_zl_w2 = wr_pctx_q[2] ? cx_z_log2[4+:ZLW] : cx_z_log2[0+:ZLW];
  assign wr_zmax_w1 = {{ZW{1'b0}}, 1'b1} << wr_zl_w1;

  genvar r;
  generate
    for (r = 0; r < Z_MAX; r = r + 1) begin : g_zm
      assign wr_zmask_w1[r] = (r < wr_zmax_w1);
    end
  endgenerate

  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_lane
      wire [      EW-1:0] wr_e_w1;
      wire                wr_lv_w1;
      wire [      ZW-1:0] wr_sh_w1;
      wire [      ZW-1:0] wr_ish_w1;
      reg  [      ZW-1:0] wr_ish_w2_q;
      reg  [Z_MAX*PW-1:0] wr_pn_w2_q;

      assign wr_lv_w1                    = wr_sb_rdata[l*SBW+SB_V];
      assign wr_e_w1                     = wr_sb_rdata[l*SBW+SB_E+:EW];
      assign wr_sh_w1                    = wr_sb_rdata[l*SBW+SB_SH+:ZW];
      assign wr_ish_w1                   = (~wr_sh_w1 + 1'b1) & (wr_zmax_w1[ZW-1:0] - 1'b1);

      assign wr_lv_w1_all[l]             = wr_lv_w1;
      assign wr_col_w1_all[l*COLW+:COLW] = wr_sb_rdata[l*SBW+SB_COL+:COLW];

      always @(posedge clk) begin
        if (wr_v_q[1]) begin
          wr_ish_w2_q <= wr_ish_w1;
        end
      end

      for (r = 0; r < Z_MAX; r = r + 1) begin : g_row
        wire        [ QEW-1:0] wr_qe;
        wire signed [  PW-1:0] wr_q;
        wire                   wr_hp;
        wire        [MAGW-1:0] wr_mag;
        wire                   wr_neg;
        wire signed [     8:0] wr_s;
        wire        [  PW-1:0] wr_pn;
        assign wr_qe = wr_q_rdata[(l*Z_MAX+r)*QEW+:QEW];
        assign wr_q = wr_qe[PW-1:0];
        assign wr_hp = wr_qe[PW];
        assign wr_mag = (wr_e_w1 == wr_fin_rdata[r*CMW+CM_IDX+:EW]) ?
            wr_fin_rdata[r*CMW+CM_R2+:MAGW] : wr_fin_rdata[r*CMW+CM_R1+:MAGW];
        assign wr_neg = wr_q[PW-1] ^ wr_fin_rdata[r*CMW+CM_PAR];
        assign wr_s   = wr_neg ? ({wr_q[PW-1], wr_q} - {4'd0, wr_mag}) :
                                 ({wr_q[PW-1], wr_q} + {4'd0, wr_mag});
        assign wr_pn = (wr_s > $signed(
            9'd127
        )) ? 8'h7f : ((wr_s < $signed(
            -9'sd127
        )) ? 8'h81 : wr_s[PW-1:0]);

        always @(posedge clk) begin
          if (wr_v_q[1]) begin
            wr_pn_w2_q[r*PW+:PW]   <= wr_pn;
            wr_chg_w2_q[l*Z_MAX+r] <= wr_lv_w1 && wr_zmask_w1[r] && (wr_pn[PW-1] != wr_hp);
          end
        end
      end

      bnf_rotator #(
          .Z_MAX (Z_MAX),
          .ELEM_W(PW)
      ) u_irot (
          .clk   (clk),
          .en    (wr_v_q[2]),
          .z_log2(wr_zl_w2),
          .shift (wr_ish_w2_q),
          .din   (wr_pn_w2_q),
          .dout  (w3_data[l*Z_MAX*PW+:Z_MAX*PW])
      );

      assign w3_addr[l*BAW+:BAW] = wr_col_q[3][l*COLW+CPC-1+:BAW];
    end
  endgenerate

  always @(posedge clk) begin
    if (wr_v_q[1]) begin
      wr_lv_q[2]  <= wr_lv_w1_all;
      wr_col_q[2] <= wr_col_w1_all;
    end
  end

  always @(posedge clk) begin
    if (wr_v_q[2]) begin
      wr_chg_w3_q <= (wr_chg_w2_q != {(CPC * Z_MAX) {1'b0}});
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------------
  wire wr_squash_w3;
  assign wr_squash_w3 = cx_squash[wr_pctx_q[3]];

  assign w2_lv        = wr_v_q[2] ? wr_lv_q[2] : {CPC{1'b0}};
  assign w2_ctx       = wr_pctx_q[2];
  assign w2_col       = wr_col_q[2];
  assign w3_lv        = wr_v_q[3] ? wr_lv_q[3] : {CPC{1'b0}};
  assign w3_wr_en     = (wr_v_q[3] && !wr_squash_w3) ? wr_lv_q[3] : {CPC{1'b0}};
  assign w3_ctx       = wr_pctx_q[3];
  assign w3_col       = wr_col_q[3];

  assign w3_ev_v      = wr_v_q[3];
  assign w3_ev_ctx    = wr_pctx_q[3];
  assign w3_ev_chg    = wr_chg_w3_q;
  assign w3_ev_lastp  = wr_plast_q[3];
  assign w3_ev_eoi    = wr_peoi_q[3];
  assign w3_ev_iter   = wr_piter_q[3];

endmodule
