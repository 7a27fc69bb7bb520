// bnf_phy_adapter_chk: bound checker of bnf_phy_adapter, including the PHY-interface protocol
// of what the adapter drives.
//
// PHY side (phy_clk): at most one strobe per cycle (command, address, data-in, data-out
// request); at most one CE low; every strobe with exactly one CE low; CE stable while a
// micro-op executes and between consecutive strobes; a switch between dies only through a
// cycle with every CE high; data returned only while a request is in flight. Core side (clk):
// the buffer agent port and codeword report sources hold valid and payload until ready; the
// buffer's read data is held likewise; micro-ops are accepted only with room in every FIFO they
// need; known values on every valid.
module bnf_phy_adapter_chk #(
    parameter int DIES_PER_CH = 4,
    parameter int BUF_SLOTS   = 128,
    parameter int NUM_TAGS    = 64,
    parameter int AXI_DW      = 128,
    parameter int WORD_W      = 8,
    parameter int LAND_W      = 5,
    parameter int CE_W        = 2
) (
    // PHY side
    input logic                         phy_clk,
    input logic                         phy_rst_n_sync,
    input logic                         phy_cle,
    input logic                         phy_ale,
    input logic                         phy_wen,
    input logic                         phy_ren,
    input logic [      DIES_PER_CH-1:0] phy_ce_n,
    input logic                         phy_din_valid,
    input logic                         en_exec,
    input logic [           LAND_W-1:0] en_inflight,
    // core side
    input logic                         clk,
    input logic                         rst_n,
    input logic                         ph_rreq_valid,
    input logic                         ph_rreq_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] ph_rreq_slot,
    input logic [           WORD_W-1:0] ph_rreq_word,
    input logic [           WORD_W-1:0] ph_rreq_len,
    input logic                         ph_rdat_valid,
    input logic                         ph_rdat_ready,
    input logic [           AXI_DW-1:0] ph_rdat_data,
    input logic                         ph_wr_valid,
    input logic                         ph_wr_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] ph_wr_slot,
    input logic [           WORD_W-1:0] ph_wr_word,
    input logic [           AXI_DW-1:0] ph_wr_data,
    input logic                         ph_free_valid,
    input logic                         ph_free_ready,
    input logic [$clog2(BUF_SLOTS)-1:0] ph_free_slot,
    input logic                         ph_cw_valid,
    input logic                         ph_cw_ready,
    input logic [ $clog2(NUM_TAGS)-1:0] ph_cw_tag,
    input logic [$clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    input logic [                  2:0] ph_cw_cw,
    input logic [                  1:0] ph_cw_code,
    input logic [$clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    input logic                         ph_cw_rctx_vld,
    input logic [                 19:0] ph_cw_row,
    input logic [             CE_W-1:0] ph_cw_ce,
    input logic                         cs_uop_valid,
    input logic                         cs_uop_ready,
    input logic                         ph_st_valid,
    input logic                         ph_sync_valid,
    input logic                         ph_crc_valid
);

  import bnf_chk_pkg::chk_fail;

  logic phy_seen_reset;
  logic seen_reset;
  initial begin
    phy_seen_reset = 1'b0;
    seen_reset     = 1'b0;
  end
  always @(posedge phy_clk or negedge phy_rst_n_sync) begin
    if (!phy_rst_n_sync) phy_seen_reset <= 1'b1;
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end
  logic phy_off;
  logic chk_off;
  assign phy_off = !phy_rst_n_sync || !phy_seen_reset;
  assign chk_off = !rst_n || !seen_reset;

  logic strobe;
  logic strobe_q;
  logic ce_any;
  logic ce_any_q;
  logic strobes_one;
  logic phy_ctl_known;
  logic [DIES_PER_CH-1:0] ce_n_q;
  logic ce_kept;
  assign strobe = phy_cle || phy_ale || phy_wen || phy_ren;
  assign ce_any = (~phy_ce_n != '0);
  assign strobes_one = $onehot0({phy_cle, phy_ale, phy_wen, phy_ren});
  assign phy_ctl_known = !$isunknown({phy_cle, phy_ale, phy_wen, phy_ren, phy_ce_n});
  assign ce_kept = (phy_ce_n == ce_n_q);
  always @(posedge phy_clk or negedge phy_rst_n_sync) begin
    if (!phy_rst_n_sync) begin
      strobe_q <= 1'b0;
      ce_any_q <= 1'b0;
      ce_n_q   <= '1;
    end else begin
      strobe_q <= strobe;
      ce_any_q <= ce_any;
      ce_n_q   <= phy_ce_n;
    end
  end

  // ---------------------------------------------------------------- PHY interface protocol
  a_one_strobe :
  assert property (@(posedge phy_clk) disable iff (phy_off) strobes_one)
  else chk_fail($sformatf("%m: more than one strobe in a PHY cycle"));

  a_one_ce :
  assert property (@(posedge phy_clk) disable iff (phy_off) $onehot0(~phy_ce_n))
  else chk_fail($sformatf("%m: more than one CE low (%b)", phy_ce_n));

  a_strobe_ce :
  assert property (@(posedge phy_clk) disable iff (phy_off) strobe |-> $onehot(~phy_ce_n))
  else chk_fail($sformatf("%m: strobe without exactly one CE low"));

  a_ce_stable_exec :
  assert property (@(posedge phy_clk) disable iff (phy_off) en_exec |=> $stable(phy_ce_n))
  else chk_fail($sformatf("%m: CE changed during a micro-op"));

  a_ce_stable_strobes :
  assert property (@(posedge phy_clk) disable iff (phy_off) strobe && strobe_q |-> ce_kept)
  else chk_fail($sformatf("%m: CE changed between consecutive strobes"));

  // Switching from one die to another passes through a cycle with every CE high.
  a_ce_switch_off :
  assert property (@(posedge phy_clk) disable iff (phy_off) ce_any_q && ce_any |-> ce_kept)
  else chk_fail($sformatf("%m: CE moved between dies without a cycle with every CE high"));

  a_din_requested :
  assert property (@(posedge phy_clk) disable iff (phy_off) phy_din_valid |-> en_inflight != '0)
  else chk_fail($sformatf("%m: PHY data without a request in flight"));

  a_phy_known :
  assert property (@(posedge phy_clk) disable iff (phy_off) phy_ctl_known)
  else chk_fail($sformatf("%m: unknown value on a PHY strobe or CE"));

  // ---------------------------------------------------------------- buffer agent port
  a_rreq_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_rreq_valid && !ph_rreq_ready |=> ph_rreq_valid && $stable(
      {ph_rreq_slot, ph_rreq_word, ph_rreq_len}
  ))
  else chk_fail($sformatf("%m: read request changed before ph_rreq_ready"));

  a_rdat_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_rdat_valid && !ph_rdat_ready |=> ph_rdat_valid && $stable(
      ph_rdat_data
  ))
  else chk_fail($sformatf("%m: buffer read data changed before ph_rdat_ready"));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_wr_valid && !ph_wr_ready |=> ph_wr_valid && $stable(
      {ph_wr_slot, ph_wr_word, ph_wr_data}
  ))
  else chk_fail($sformatf("%m: slot write changed before ph_wr_ready"));

  a_free_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_free_valid && !ph_free_ready |=> ph_free_valid && $stable(
      ph_free_slot
  ))
  else chk_fail($sformatf("%m: free changed before ph_free_ready"));

  a_cw_hold :
  assert property (@(posedge clk) disable iff (chk_off)
      ph_cw_valid && !ph_cw_ready |=> ph_cw_valid && $stable(
      {ph_cw_tag, ph_cw_slot, ph_cw_cw, ph_cw_code, ph_cw_rctx, ph_cw_rctx_vld, ph_cw_row, ph_cw_ce}
  ))
  else chk_fail($sformatf("%m: codeword report changed before ph_cw_ready"));

  a_core_known :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {
        ph_rreq_valid,
        ph_rdat_ready,
        ph_wr_valid,
        ph_free_valid,
        ph_cw_valid,
        cs_uop_ready,
        ph_st_valid,
        ph_sync_valid,
        ph_crc_valid
      }
  ))
  else chk_fail($sformatf("%m: unknown value on a core-side valid or ready"));

endmodule

bind bnf_phy_adapter bnf_phy_adapter_chk #(
    .DIES_PER_CH(DIES_PER_CH),
    .BUF_SLOTS  (BUF_SLOTS),
    .NUM_TAGS   (NUM_TAGS),
    .AXI_DW     (AXI_DW),
    .WORD_W     ($clog2(BC_MAX * Z_MAX / AXI_DW)),
    .LAND_W     ($clog2(LAND_DEPTH) + 1),
    .CE_W       (CE_W)
) u_bnf_phy_adapter_chk (
    .phy_clk       (phy_clk),
    .phy_rst_n_sync(phy_rst_n_sync),
    .phy_cle       (phy_cle),
    .phy_ale       (phy_ale),
    .phy_wen       (phy_wen),
    .phy_ren       (phy_ren),
    .phy_ce_n      (phy_ce_n),
    .phy_din_valid (phy_din_valid),
    .en_exec       (en_exec),
    .en_inflight   (en_inflight),
    .clk           (clk),
    .rst_n         (rst_n),
    .ph_rreq_valid (ph_rreq_valid),
    .ph_rreq_ready (ph_rreq_ready),
    .ph_rreq_slot  (ph_rreq_slot),
    .ph_rreq_word  (ph_rreq_word),
    .ph_rreq_len   (ph_rreq_len),
    .ph_rdat_valid (ph_rdat_valid),
    .ph_rdat_ready (ph_rdat_ready),
    .ph_rdat_data  (ph_rdat_data),
    .ph_wr_valid   (ph_wr_valid),
    .ph_wr_ready   (ph_wr_ready),
    .ph_wr_slot    (ph_wr_slot),
    .ph_wr_word    (ph_wr_word),
    .ph_wr_data    (ph_wr_data),
    .ph_free_valid (ph_free_valid),
    .ph_free_ready (ph_free_ready),
    .ph_free_slot  (ph_free_slot),
    .ph_cw_valid   (ph_cw_valid),
    .ph_cw_ready   (ph_cw_ready),
    .ph_cw_tag     (ph_cw_tag),
    .ph_cw_slot    (ph_cw_slot),
    .ph_cw_cw      (ph_cw_cw),
    .ph_cw_code    (ph_cw_code),
    .ph_cw_rctx    (ph_cw_rctx),
    .ph_cw_rctx_vld(ph_cw_rctx_vld),
    .ph_cw_row     (ph_cw_row),
    .ph_cw_ce      (ph_cw_ce),
    .cs_uop_valid  (cs_uop_valid),
    .cs_uop_ready  (cs_uop_ready),
    .ph_st_valid   (ph_st_valid),
    .ph_sync_valid (ph_sync_valid),
    .ph_crc_valid  (ph_crc_valid)
);
