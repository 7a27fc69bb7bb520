// bnf_dma_s2h_wstr_chk: bound checker of bnf_dma_s2h_wstr.
//
// A descriptor is pushed only while the FIFO has room; a W beat moves only with a descriptor
// and with the buffer's word, and a held W beat keeps its data and last flag; a CRC mismatch is
// flagged only with its verdict; the verdict and the W handshake are never unknown. A burst of
// a rebuild member sector (wf_memb) takes buffer words without W beats; a burst of a rebuilt
// sector (wf_rbo) takes its words from the rebuild context.
module bnf_dma_s2h_wstr_chk #(
    parameter int AXI_DW = 128
) (
    input logic              clk,
    input logic              rst_n,
    input logic              wd_push,
    input logic              wd_ready,
    input logic              wf_valid,
    input logic              wf_memb,
    input logic              wf_rbo,
    input logic              xo_rdat_valid,
    input logic              ds_rdat_valid,
    input logic              ds_rdat_ready,
    input logic              ds_w_valid,
    input logic              ds_w_ready,
    input logic [AXI_DW-1:0] ds_w_data,
    input logic              ds_w_last,
    input logic              ck_pend,
    input logic              ck_fail
);

  import bnf_chk_pkg::chk_fail;

  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) wd_push |-> wd_ready)
  else chk_fail($sformatf("%m: burst descriptor pushed into a full FIFO"));

  a_w_desc :
  assert property (@(posedge clk) disable iff (!rst_n) ds_w_valid |->
                   wf_valid && !wf_memb && (wf_rbo ? xo_rdat_valid : ds_rdat_valid))
  else chk_fail($sformatf("%m: W beat without a descriptor or buffer word"));

  a_rdat_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) ds_rdat_valid && ds_rdat_ready |->
                   !wf_rbo && (wf_memb || (ds_w_valid && ds_w_ready)))
  else chk_fail($sformatf("%m: buffer word taken without its W beat"));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ds_w_valid && !ds_w_ready |=>
                   ds_w_valid && $stable(
      ds_w_data
  ) && $stable(
      ds_w_last
  ))
  else chk_fail($sformatf("%m: W beat changed before it was taken"));

  a_fail_pend :
  assert property (@(posedge clk) disable iff (!rst_n) ck_fail |-> ck_pend)
  else chk_fail($sformatf("%m: CRC mismatch without a verdict"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {ck_pend, ck_fail, ds_w_valid, ds_rdat_ready, wd_ready}
  ))
  else chk_fail($sformatf("%m: unknown W handshake or CRC verdict"));

endmodule

bind bnf_dma_s2h_wstr bnf_dma_s2h_wstr_chk #(
    .AXI_DW(AXI_DW)
) u_bnf_dma_s2h_wstr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wd_push      (wd_push),
    .wd_ready     (wd_ready),
    .wf_valid     (wf_valid),
    .wf_memb      (wf_memb),
    .wf_rbo       (wf_rbo),
    .xo_rdat_valid(xo_rdat_valid),
    .ds_rdat_valid(ds_rdat_valid),
    .ds_rdat_ready(ds_rdat_ready),
    .ds_w_valid   (ds_w_valid),
    .ds_w_ready   (ds_w_ready),
    .ds_w_data    (ds_w_data),
    .ds_w_last    (ds_w_last),
    .ck_pend      (ck_pend),
    .ck_fail      (ck_fail)
);
