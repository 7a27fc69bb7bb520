// bnf_ldpc_bf_pass_chk: bound checker of bnf_ldpc_bf_pass, the update-lag timing.
//
// Checks that the syndrome updates of a pass are committed in column order, each exactly once,
// and that the commit of column j during the pass happens while column j + 4 is in its last
// row-select cycle (so column j + 4 reads the syndrome without it and column j + 5 with it:
// BF_LAG = 4 of the Codec page); that the staging FIFO (one circulant per cycle) holds the
// column due at each in-pass commit and is never written full; that every column has been
// committed at done; and that the hard-bit RAM is never read and written at one address.
module bnf_ldpc_bf_pass_chk #(
    parameter int Z_MAX          = 128,
    parameter int BC_MAX         = 144,
    parameter int BR_MAX         = 14,
    parameter int BF_COL_PER_CYC = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        start,
    input logic                        done,
    input logic [$clog2(BC_MAX+1)-1:0] n_b,
    input logic                        w_valid,
    input logic                        w_fin,
    input logic [$clog2(BC_MAX+1)-1:0] w_col,
    input logic                        wdone,
    input logic                        push,
    input logic [$clog2(BC_MAX+1)-1:0] push_col,
    input logic                        commit,
    input logic                        cm_due,
    input logic                        stg_rd_valid,
    input logic                        stg_wr_ready,
    input logic [$clog2(BC_MAX+1)-1:0] cm_cnt,
    input logic                        hb_rd_en,
    input logic [  $clog2(BC_MAX)-1:0] hb_rd_addr,
    input logic                        hb_wr_en,
    input logic [  $clog2(BC_MAX)-1:0] hb_wr_addr
);

  import bnf_chk_pkg::chk_fail;

  localparam int LAG = 4;

  int unsigned staged[$];  // columns whose update is computed, not yet committed
  int unsigned next_commit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged.delete();
      next_commit <= 0;
    end else begin
      if (start) begin
        if (staged.size() != 0) chk_fail($sformatf("%m: pass start with staged updates"));
        staged.delete();
        next_commit <= 0;
      end
      if (push) staged.push_back(int'(push_col));
      if (commit) begin
        if (staged.size() == 0) begin
          chk_fail($sformatf("%m: commit of column %0d before its update is staged", next_commit));
        end else begin
          if (staged[0] != next_commit)
            chk_fail($sformatf("%m: commit of column %0d, expected %0d", staged[0], next_commit));
          // In the pass: the committed column is the one LAG columns behind the row select.
          if (cm_due && !wdone && int'(w_col) != staged[0] + LAG)
            chk_fail(
                $sformatf(
                "%m: column %0d committed while column %0d is read (lag %0d)", staged[0], w_col, LAG
                ));
          void'(staged.pop_front());
        end
        next_commit <= next_commit + 1;
      end
    end
  end

  a_due_is_commit :
  assert property (@(posedge clk) disable iff (!rst_n) cm_due && !wdone |-> commit)
  else chk_fail($sformatf("%m: in-pass commit point without a commit"));

  a_due_point :
  assert property (@(posedge clk) disable iff (!rst_n) commit && !wdone |-> cm_due && w_fin &&
      int'(w_col) >= LAG)
  else chk_fail($sformatf("%m: commit during the pass outside a column's last read cycle"));

  a_stage_ready :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> stg_rd_valid)
  else chk_fail($sformatf("%m: commit with an empty staging FIFO"));

  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> stg_wr_ready)
  else chk_fail($sformatf("%m: staging FIFO written while full"));

  a_done_all :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> cm_cnt == n_b && staged.size() == 0)
  else chk_fail($sformatf("%m: pass done after %0d of %0d commits", cm_cnt, n_b));

  a_hb_rw :
  assert property (@(posedge clk) disable iff (!rst_n) hb_rd_en && hb_wr_en |->
      hb_rd_addr != hb_wr_addr)
  else
    chk_fail($sformatf("%m: hard-bit RAM read and write of column %0d in one cycle", hb_rd_addr));

endmodule

bind bnf_ldpc_bf_pass bnf_ldpc_bf_pass_chk #(
    .Z_MAX         (Z_MAX),
    .BC_MAX        (BC_MAX),
    .BR_MAX        (BR_MAX),
    .BF_COL_PER_CYC(BF_COL_PER_CYC)
) u_bnf_ldpc_bf_pass_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (start),
    .done        (done),
    .n_b         (bp_nb_q),
    .w_valid     (bp_w_valid_q),
    .w_fin       (bp_w_fin),
    .w_col       (bp_w_col_q),
    .wdone       (bp_wdone_q),
    .push        (bp_s5_valid_q),
    .push_col    (bp_s5_col_q),
    .commit      (bp_commit),
    .cm_due      (bp_cm_due),
    .stg_rd_valid(bp_stg_rd_valid),
    .stg_wr_ready(bp_stg_wr_ready),
    .cm_cnt      (bp_cm_cnt_q),
    .hb_rd_en    (hb_rd_en),
    .hb_rd_addr  (hb_rd_addr),
    .hb_wr_en    (hb_wr_en),
    .hb_wr_addr  (hb_wr_addr)
);
