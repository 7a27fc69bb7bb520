// bnf_ldpc_ms_wr_chk: bound checker of bnf_ldpc_ms_wr (Q store, finalize buffer, write phases).
//
// Checks that the Q store and the finalize buffer never overflow or underflow, and that each
// write phase reads exactly the Q-store pairs of its layer: it starts at the pair after the
// previous layer's last and ends with the last pair the node wrote before finalizing the layer.
module bnf_ldpc_ms_wr_chk #(
    parameter int Q_DEPTH = 128,
    parameter int LAY_MAX = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     qs_wr_en,
    input logic                     f_v,
    input logic                     wr_start,
    input logic                     wr_w0_v,
    input logic                     wr_w0_lastp,
    input logic [$clog2(LAY_MAX):0] ds_cnt
);

  import bnf_chk_pkg::chk_fail;

  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // Reference: pairs written and read so far, and the end of each finalized layer.
  longint n_wr;
  longint n_rd;
  longint cur_end;
  longint ends[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_wr = 0;
      n_rd = 0;
      cur_end = 0;
      ends.delete();
    end else if (!chk_off) begin
      // F follows the layer's last S4 write by one cycle: a write in the F cycle is the next
      // layer's.
      if (f_v) ends.push_back(n_wr);
      if (wr_start) begin
        if (ends.size() == 0) begin
          chk_fail($sformatf("%m: write phase without a finalized layer"));
        end else begin
          if (n_rd != cur_end) begin
            chk_fail($sformatf(
                     "%m: write phase starts at pair %0d, layer starts at %0d", n_rd, cur_end));
          end
          cur_end = ends.pop_front();
        end
      end
      if (wr_w0_v) begin
        if (n_rd >= n_wr) chk_fail($sformatf("%m: Q store read while empty"));
        if (wr_w0_lastp && n_rd + 1 != cur_end) begin
          chk_fail($sformatf(
                   "%m: write phase ends at pair %0d, layer ends at %0d", n_rd + 1, cur_end));
        end
        n_rd++;
      end
      if (qs_wr_en) begin
        if (n_wr - n_rd >= longint'(Q_DEPTH)) chk_fail($sformatf("%m: Q store written while full"));
        n_wr++;
      end
    end
  end

  a_fin_bound :
  assert property (@(posedge clk) disable iff (chk_off)
      int'(ds_cnt) <= LAY_MAX && !(f_v && int'(ds_cnt) == LAY_MAX && !wr_start))
  else chk_fail($sformatf("%m: finalize buffer overflow (%0d layers)", ds_cnt));

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({wr_w0_v, f_v, qs_wr_en}))
  else chk_fail($sformatf("%m: unknown write-pipeline control"));

endmodule

bind bnf_ldpc_ms_wr bnf_ldpc_ms_wr_chk #(
    .Q_DEPTH(Q_DEPTH),
    .LAY_MAX(LAY_MAX)
) u_bnf_ldpc_ms_wr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .qs_wr_en   (qs_wr_en),
    .f_v        (f_v),
    .wr_start   (wr_start),
    .wr_w0_v    (wr_w0_v),
    .wr_w0_lastp(wr_w0_lastp),
    .ds_cnt     (wr_ds_cnt_q)
);
