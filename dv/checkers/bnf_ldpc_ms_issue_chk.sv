// bnf_ldpc_ms_issue_chk: bound checker of bnf_ldpc_ms_issue (read-after-write hazard, credits).
//
// Checks that an issued read of a block column whose pending-write bit is set is forwarded from
// the write at W2 (never a read of a stale posterior), that no issued read addresses a column
// written at W3 in the same cycle, that a context starts decoding with all its pending bits
// clear, the credit bounds (Q-store slots, finalize-buffer layers), that the FIFO pops are
// one-hot or zero and only from a non-empty FIFO, and that a stalled pair holds still at I1.
// It also checks the hazard rule against a reference: a column read by a layer is pending from
// its read until its write passes W2, and the design's pending-write bits equal that reference
// in every cycle (column j of a context in lane j mod CPC at bank address j / CPC).
module bnf_ldpc_ms_issue_chk #(
    parameter int BC_MAX  = 144,
    parameter int CPC     = 2,
    parameter int Q_DEPTH = 128,
    parameter int LAY_MAX = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                    1:0] cx_start,
    input logic [                    1:0] fe_avail,
    input logic [                    1:0] fe_pop,
    input logic                           lay_start,
    input logic                           q_release,
    input logic                           fin_release,
    input logic [                CPC-1:0] w2_lv,
    input logic                           w2_ctx,
    input logic [ CPC*$clog2(BC_MAX)-1:0] w2_col,
    input logic [                CPC-1:0] w3_lv,
    input logic                           w3_ctx,
    input logic [ CPC*$clog2(BC_MAX)-1:0] w3_col,
    input logic                           i1_v,
    input logic                           i1_go,
    input logic                           i1_ctx,
    input logic [                CPC-1:0] i1_lv,
    input logic [ CPC*$clog2(BC_MAX)-1:0] i1_col,
    input logic [                CPC-1:0] i1_fwd,
    input logic                           i1_first,
    input logic                           i1_last,
    input logic [$clog2(Q_DEPTH + 1)-1:0] q_cnt,
    input logic [$clog2(LAY_MAX + 1)-1:0] lay_cnt,
    // the design's pending-write bits, bank b = context * CPC + lane (b = 2, 3 unused at CPC 1)
    input logic [       BC_MAX / CPC-1:0] pend0,
    input logic [       BC_MAX / CPC-1:0] pend1,
    input logic [       BC_MAX / CPC-1:0] pend2,
    input logic [       BC_MAX / CPC-1:0] pend3
);

  import bnf_chk_pkg::chk_fail;

  localparam int COLW = $clog2(BC_MAX);

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Reference pending set per context and column: set by an issued read, cleared at W2.
  bit ref_pend[2][BC_MAX];
  bit ref_err;
  string ref_msg;

  // The design's bits as one array: pend_rtl[c][j] for context c and block column j.
  bit pend_rtl[2][BC_MAX];
  always_comb begin
    for (int j = 0; j < BC_MAX; j++) begin
      if (CPC > 1) begin
        pend_rtl[0][j] = (j % CPC == 0) ? pend0[j/CPC] : pend1[j/CPC];
        pend_rtl[1][j] = (j % CPC == 0) ? pend2[j/CPC] : pend3[j/CPC];
      end else begin
        pend_rtl[0][j] = pend0[j];
        pend_rtl[1][j] = pend1[j];
      end
    end
  end

  // Sampled at the clock edge before either side updates: the design's bits (registers) and the
  // reference (updated below, after the comparison) both hold the previous cycle's state.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (ref_pend[c, j]) ref_pend[c][j] = 1'b0;
    end else if (!chk_off) begin
      ref_err = 1'b0;
      for (int c = 0; c < 2; c++) begin
        for (int j = 0; j < BC_MAX; j++) begin
          if (pend_rtl[c][j] != ref_pend[c][j] && !ref_err) begin
            ref_err = 1'b1;
            ref_msg = $sformatf(
                "pending-write bit of column %0d (context %0d) is %0b, expected %0b",
                j,
                c,
                pend_rtl[c][j],
                ref_pend[c][j]
            );
          end
        end
      end
      for (int l = 0; l < CPC; l++) begin
        int col;
        col = int'(i1_col[l*COLW+:COLW]);
        if (i1_go && i1_lv[l]) begin
          bit w2_same;
          w2_same = w2_lv[l] && w2_ctx == i1_ctx && int'(w2_col[l*COLW+:COLW]) == col;
          if (ref_pend[i1_ctx][col] && !(w2_same && i1_fwd[l])) begin
            ref_err = 1'b1;
            ref_msg =
                $sformatf("read of column %0d (context %0d) with its write pending", col, i1_ctx);
          end
          if (!ref_pend[i1_ctx][col] && i1_fwd[l]) begin
            ref_err = 1'b1;
            ref_msg = $sformatf("forward of column %0d without a pending write", col);
          end
        end
      end
      if (ref_err) chk_fail($sformatf("%m: %s", ref_msg));
      for (int l = 0; l < CPC; l++) begin
        if (w2_lv[l]) ref_pend[w2_ctx][int'(w2_col[l*COLW+:COLW])] = 1'b0;
      end
      for (int l = 0; l < CPC; l++) begin
        if (i1_go && i1_lv[l]) ref_pend[i1_ctx][int'(i1_col[l*COLW+:COLW])] = 1'b1;
      end
    end
  end

  // Per-lane hazard properties.
  for (genvar l = 0; l < CPC; l++) begin : g_lane
    a_no_w3_collision :
    assert property (@(posedge clk) disable iff (chk_off)
        i1_go && i1_lv[l] |->
        !(w3_lv[l] && w3_ctx == i1_ctx && w3_col[l*COLW+:COLW] == i1_col[l*COLW+:COLW]))
    else chk_fail($sformatf("%m: lane %0d read of the column being written at W3", l));

    a_fwd_from_w2 :
    assert property (@(posedge clk) disable iff (chk_off)
        i1_go && i1_fwd[l] |->
        (w2_lv[l] && w2_ctx == i1_ctx && w2_col[l*COLW+:COLW] == i1_col[l*COLW+:COLW]))
    else chk_fail($sformatf("%m: lane %0d forward without the write at W2", l));

    c_forward :
    cover property (@(posedge clk) disable iff (chk_off) i1_go && i1_fwd[l]);
  end

  // A context starts decoding with none of its columns pending.
  always @(posedge clk) begin
    if (!chk_off) begin
      for (int c = 0; c < 2; c++) begin
        if (cx_start[c]) begin
          for (int j = 0; j < BC_MAX; j++) begin
            if (ref_pend[c][j])
              chk_fail($sformatf("%m: context %0d starts with column %0d pending", c, j));
          end
        end
      end
    end
  end

  a_pop_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(fe_pop))
  else chk_fail($sformatf("%m: pops of both entry FIFOs in one cycle"));

  a_pop_avail :
  assert property (@(posedge clk) disable iff (chk_off) (fe_pop & ~fe_avail) == 2'b00)
  else chk_fail($sformatf("%m: pop of an empty entry FIFO"));

  a_q_credit :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(q_cnt) <= Q_DEPTH && !(q_release && q_cnt == 0 && !i1_go))
  else chk_fail($sformatf("%m: Q-store credit count %0d out of range", q_cnt));

  a_lay_credit :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(lay_cnt) <= LAY_MAX && !(fin_release && lay_cnt == 0 && !lay_start))
  else chk_fail($sformatf("%m: finalize credit count %0d out of range", lay_cnt));

  a_i1_hold :
  assert property (@(posedge clk) disable iff (chk_off) i1_v && !i1_go |=> i1_v && $stable(
      {i1_ctx, i1_lv, i1_col, i1_first, i1_last}
  ))
  else chk_fail($sformatf("%m: stalled pair changed at I1"));

  a_i1_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({i1_v, i1_go, fe_pop}))
  else chk_fail($sformatf("%m: unknown issue control"));

  c_stall :
  cover property (@(posedge clk) disable iff (chk_off) i1_v && !i1_go);

endmodule

bind bnf_ldpc_ms_issue bnf_ldpc_ms_issue_chk #(
    .BC_MAX (BC_MAX),
    .CPC    (CPC),
    .Q_DEPTH(Q_DEPTH),
    .LAY_MAX(LAY_MAX)
) u_bnf_ldpc_ms_issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .cx_start   (cx_start),
    .fe_avail   (fe_avail),
    .fe_pop     (fe_pop),
    .lay_start  (lay_start),
    .q_release  (q_release),
    .fin_release(fin_release),
    .w2_lv      (w2_lv),
    .w2_ctx     (w2_ctx),
    .w2_col     (w2_col),
    .w3_lv      (w3_lv),
    .w3_ctx     (w3_ctx),
    .w3_col     (w3_col),
    .i1_v       (i1_v),
    .i1_go      (i1_go),
    .i1_ctx     (i1_ctx),
    .i1_lv      (i1_lv),
    .i1_col     (i1_col),
    .i1_fwd     (i1_fwd),
    .i1_first   (i1_first),
    .i1_last    (i1_last),
    .q_cnt      (is_q_cnt_q),
    .lay_cnt    (is_lay_cnt_q),
    .pend0      (is_pend_q[0]),
    .pend1      (is_pend_q[1]),
    .pend2      (is_pend_q[(CPC>1)?2 : 1]),
    .pend3      (is_pend_q[(CPC>1)?3 : 1])
);
