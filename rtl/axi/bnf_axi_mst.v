// bnf_axi_mst: AXI4 master shared by the descriptor fetch, completion and DMA requesters.
//
// Function: read requesters qf (descriptor fetch, IDs 0-3) and dh (DMA host reads, IDs 5-10)
//   share AR through a round-robin arbiter; write requesters qc (completions, ID 4) and ds (DMA
//   host writes, IDs 11-15) share AW the same way. Each granted AW pushes its requester into a
//   write-order FIFO whose head selects the requester whose W beats go out, so W follows AW order
//   across requesters. R and B are routed back by ID range. A credit counter per requester
//   bounds its outstanding bursts to OUTST: its AR or AW waits at the limit.
// Latency: a requester's AR/AW/W reaches the AXI port one cycle after its handshake (register
//   slice); R and B reach the requester one cycle after the AXI handshake.
// Handshakes: AXI valid/ready on every channel; a two-entry register slice (bnf_axi_slice) on
//   each of the five channels, so every AXI output is registered and the ready inputs do not
//   reach the requesters combinationally. Requesters issue legal bursts (at most 16 beats, no
//   4 KiB crossing) with IDs from their ranges; the master keeps them unchanged.
`include "bnf_assert.vh"

module bnf_axi_mst #(
    parameter integer AXI_DW  = 128,
    parameter integer AXI_IDW = 4,
    parameter integer AXI_AW  = 48,
    parameter integer OUTST   = 8
) (
    // clock and reset
    input  wire                clk,
    input  wire                rst_n,
    // qf: descriptor fetch read requester
    input  wire                qf_ar_valid,
    output wire                qf_ar_ready,
    input  wire [ AXI_IDW-1:0] qf_ar_id,
    input  wire [  AXI_AW-1:0] qf_ar_addr,
    input  wire [         7:0] qf_ar_len,
    output wire                qf_r_valid,
    input  wire                qf_r_ready,
    output wire [ AXI_IDW-1:0] qf_r_id,
    output wire [  AXI_DW-1:0] qf_r_data,
    output wire [         1:0] qf_r_resp,
    output wire                qf_r_last,
    // dh: DMA host-read requester
    input  wire                dh_ar_valid,
    output wire                dh_ar_ready,
    input  wire [ AXI_IDW-1:0] dh_ar_id,
    input  wire [  AXI_AW-1:0] dh_ar_addr,
    input  wire [         7:0] dh_ar_len,
    output wire                dh_r_valid,
    input  wire                dh_r_ready,
    output wire [ AXI_IDW-1:0] dh_r_id,
    output wire [  AXI_DW-1:0] dh_r_data,
    output wire [         1:0] dh_r_resp,
    output wire                dh_r_last,
    // qc: completion write requester
    input  wire                qc_aw_valid,
    output wire                qc_aw_ready,
    input  wire [ AXI_IDW-1:0] qc_aw_id,
    input  wire [  AXI_AW-1:0] qc_aw_addr,
    input  wire [         7:0] qc_aw_len,
    input  wire                qc_w_valid,
    output wire                qc_w_ready,
    input  wire [  AXI_DW-1:0] qc_w_data,
    input  wire [AXI_DW/8-1:0] qc_w_strb,
    input  wire                qc_w_last,
    output wire                qc_b_valid,
    input  wire                qc_b_ready,
    output wire [ AXI_IDW-1:0] qc_b_id,
    output wire [         1:0] qc_b_resp,
    // ds: DMA host-write requester
    input  wire                ds_aw_valid,
    output wire                ds_aw_ready,
    input  wire [ AXI_IDW-1:0] ds_aw_id,
    input  wire [  AXI_AW-1:0] ds_aw_addr,
    input  wire [         7:0] ds_aw_len,
    input  wire                ds_w_valid,
    output wire                ds_w_ready,
    input  wire [  AXI_DW-1:0] ds_w_data,
    input  wire [AXI_DW/8-1:0] ds_w_strb,
    input  wire                ds_w_last,
    output wire                ds_b_valid,
    input  wire                ds_b_ready,
    output wire [ AXI_IDW-1:0] ds_b_id,
    output wire [         1:0] ds_b_resp,
    // AXI4 master: write address
    output wire [ AXI_IDW-1:0] m_axi_awid,
    output wire [  AXI_AW-1:0] m_axi_awaddr,
    output wire [         7:0] m_axi_awlen,
    output wire [         2:0] m_axi_awsize,
    output wire [         1:0] m_axi_awburst,
    output wire [         3:0] m_axi_awcache,
    output wire [         2:0] m_axi_awprot,
    output wire                m_axi_awvalid,
    input  wire                m_axi_awready,
    // AXI4 master: write data
    output wire [  AXI_DW-1:0] m_axi_wdata,
    output wire [AXI_DW/8-1:0] m_axi_wstrb,
    output wire                m_axi_wlast,
    output wire                m_axi_wvalid,
    input  wire                m_axi_wready,
    // AXI4 master: write response
    input  wire [ AXI_IDW-1:0] m_axi_bid,
    input  wire [         1:0] m_axi_bresp,
    input  wire                m_axi_bvalid,
    output wire                m_axi_bready,
    // AXI4 master: read address
    output wire [ AXI_IDW-1:0] m_axi_arid,
    output wire [  AXI_AW-1:0] m_axi_araddr,
    output wire [         7:0] m_axi_arlen,
    output wire [         2:0] m_axi_arsize,
    output wire [         1:0] m_axi_arburst,
    output wire [         3:0] m_axi_arcache,
    output wire [         2:0] m_axi_arprot,
    output wire                m_axi_arvalid,
    input  wire                m_axi_arready,
    // AXI4 master: read data
    input  wire [ AXI_IDW-1:0] m_axi_rid,
    input  wire [  AXI_DW-1:0] m_axi_rdata,
    input  wire [         1:0] m_axi_rresp,
    input  wire                m_axi_rlast,
    input  wire                m_axi_rvalid,
    output wire                m_axi_rready
);

  `include "bnf_defs.vh"

  localparam integer SW = AXI_DW / 8;
  localparam integer CW = $clog2(OUTST + 1);
  // Outstanding write bursts are bounded by the two write credit pools, so the write-order
  // FIFO never fills; its ready still gates AW as a safety net.
  localparam integer WORD_DEPTH = 2 ** $clog2(2 * OUTST);
  localparam integer AR_PW = AXI_IDW + AXI_AW + 8;
  localparam integer W_PW = AXI_DW + SW + 1;
  localparam integer R_PW = AXI_IDW + AXI_DW + 2 + 1;
  localparam integer B_PW = AXI_IDW + 2;
  // Constant burst attributes: full-width INCR, modifiable and bufferable, unprivileged secure
  // data accesses.
  localparam integer SIZE_LOG2 = $clog2(SW);
  localparam [2:0] AX_SIZE = SIZE_LOG2[2:0];
  localparam [3:0] AX_CACHE = 4'b0011;
  localparam [2:0] AX_PROT = 3'b000;
  // Requester indices of the arbiters and the write-order FIFO.
  localparam integer RQ_Q = 0;
  localparam integer RQ_D = 1;

  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_idw, AXI_IDW == 4)
  `BNF_ELAB_CHECK(g_chk_aw, AXI_AW >= 32 && AXI_AW <= 64)
  `BNF_ELAB_CHECK(g_chk_outst, OUTST >= 1 && OUTST <= 64)

  // ---------------------------------------------------------------------------------------------
  // Read address: credits, round robin, slice
  // ---------------------------------------------------------------------------------------------
  wire             ax_qf_cred_avail;
  wire             ax_dh_cred_avail;
  // The counts are observed by the checker only; the arbiters use avail.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   CW-1:0] ax_qf_cred_cnt;
  wire [   CW-1:0] ax_dh_cred_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      1:0] ax_ar_req;
  wire [      1:0] ax_ar_gnt;
  wire             ax_ar_gnt_idx;
  wire             ax_ar_in_ready;
  wire             ax_ar_in_valid;
  wire             ax_ar_fire;
  reg  [AR_PW-1:0] ax_ar_in_data;
  wire [AR_PW-1:0] ax_ar_out_data;
  wire             ax_qf_ar_fire;
  wire             ax_dh_ar_fire;
  wire             ax_qf_r_done;
  wire             ax_dh_r_done;

  assign ax_ar_req[RQ_Q] = qf_ar_valid && ax_qf_cred_avail;
  assign ax_ar_req[RQ_D] = dh_ar_valid && ax_dh_cred_avail;
  assign ax_ar_in_valid  = |ax_ar_req;
  assign ax_ar_fire      = ax_ar_in_valid && ax_ar_in_ready;
  assign ax_qf_ar_fire   = ax_ar_fire && ax_ar_gnt[RQ_Q];
  assign ax_dh_ar_fire   = ax_ar_fire && ax_ar_gnt[RQ_D];
  assign qf_ar_ready     = ax_ar_gnt[RQ_Q] && ax_ar_in_ready;
  assign dh_ar_ready     = ax_ar_gnt[RQ_D] && ax_ar_in_ready;

  bnf_arb_rr #(
      .N(2)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ax_ar_req),
      .gnt    (ax_ar_gnt),
      .gnt_idx(ax_ar_gnt_idx),
      .adv    (ax_ar_fire)
  );

  always @* begin
    if (ax_ar_gnt_idx == RQ_D[0]) begin
      ax_ar_in_data = {dh_ar_id, dh_ar_addr, dh_ar_len};
    end else begin
      ax_ar_in_data = {qf_ar_id, qf_ar_addr, qf_ar_len};
    end
  end

  bnf_credit_cnt #(
      .MAX (OUTST),
      .INIT(OUTST)
  ) u_qf_cred (
      .clk  (clk),
      .rst_n(rst_n),
      .take (ax_qf_ar_fire),
      .give (ax_qf_r_done),
      .count(ax_qf_cred_cnt),
      .avail(ax_qf_cred_avail)
  );

  bnf_credit_cnt #(
      .MAX (OUTST),
      .INIT(OUTST)
  ) u_dh_cred (
      .clk  (clk),
      .rst_n(rst_n),
      .take (ax_dh_ar_fire),
      .give (ax_dh_r_done),
      .count(ax_dh_cred_cnt),
      .avail(ax_dh_cred_avail)
  );

  bnf_axi_slice #(
      .WIDTH(AR_PW)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ax_ar_in_valid),
      .in_ready (ax_ar_in_ready),
      .in_data  (ax_ar_in_data),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ax_ar_out_data)
  );

  assign m_axi_arid    = ax_ar_out_data[AR_PW-1-:AXI_IDW];
  assign m_axi_araddr  = ax_ar_out_data[8+:AXI_AW];
  assign m_axi_arlen   = ax_ar_out_data[7:0];
  assign m_axi_arsize  = AX_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AX_CACHE;
  assign m_axi_arprot  = AX_PROT;

  // ---------------------------------------------------------------------------------------------
  // Read data: slice, route by ID (0-3 descriptor fetch, otherwise DMA)
  // ---------------------------------------------------------------------------------------------
  wire               ax_r_valid;
  wire               ax_r_ready;
  wire [   R_PW-1:0] ax_r_data;
  wire [AXI_IDW-1:0] ax_r_id;
  wire               ax_r_to_qf;

  bnf_axi_slice #(
      .WIDTH(R_PW)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid),
      .in_ready (m_axi_rready),
      .in_data  ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast}),
      .out_valid(ax_r_valid),
      .out_ready(ax_r_ready),
      .out_data (ax_r_data)
  );

  assign ax_r_id      = ax_r_data[R_PW-1-:AXI_IDW];
  assign ax_r_to_qf   = (ax_r_id[AXI_IDW-1:2] == AXID_FETCH0[AXI_IDW-1:2]);
  assign ax_r_ready   = ax_r_to_qf ? qf_r_ready : dh_r_ready;
  assign ax_qf_r_done = ax_r_valid && ax_r_to_qf && qf_r_ready && ax_r_data[0];
  assign ax_dh_r_done = ax_r_valid && !ax_r_to_qf && dh_r_ready && ax_r_data[0];

  assign qf_r_valid   = ax_r_valid && ax_r_to_qf;
  assign qf_r_id      = ax_r_id;
  assign qf_r_data    = ax_r_data[3+:AXI_DW];
  assign qf_r_resp    = ax_r_data[2:1];
  assign qf_r_last    = ax_r_data[0];
  assign dh_r_valid   = ax_r_valid && !ax_r_to_qf;
  assign dh_r_id      = ax_r_id;
  assign dh_r_data    = ax_r_data[3+:AXI_DW];
  assign dh_r_resp    = ax_r_data[2:1];
  assign dh_r_last    = ax_r_data[0];

  // ---------------------------------------------------------------------------------------------
  // Write address: credits, round robin, write-order FIFO, slice
  // ---------------------------------------------------------------------------------------------
  wire                        ax_qc_cred_avail;
  wire                        ax_ds_cred_avail;
  // The counts are observed by the checker only; the arbiters use avail.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [              CW-1:0] ax_qc_cred_cnt;
  wire [              CW-1:0] ax_ds_cred_cnt;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                 1:0] ax_aw_req;
  wire [                 1:0] ax_aw_gnt;
  wire                        ax_aw_gnt_idx;
  wire                        ax_aw_in_ready;
  wire                        ax_aw_in_valid;
  wire                        ax_aw_fire;
  reg  [           AR_PW-1:0] ax_aw_in_data;
  wire [           AR_PW-1:0] ax_aw_out_data;
  wire                        ax_qc_aw_fire;
  wire                        ax_ds_aw_fire;
  wire                        ax_qc_b_done;
  wire                        ax_ds_b_done;
  wire                        ax_wo_wr_ready;
  wire                        ax_wo_rd_valid;
  wire                        ax_wo_rd_ready;
  wire                        ax_wo_src;
  // Occupancy unused: credits bound the FIFO (see WORD_DEPTH).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(WORD_DEPTH):0] ax_wo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ax_aw_req[RQ_Q] = qc_aw_valid && ax_qc_cred_avail && ax_wo_wr_ready;
  assign ax_aw_req[RQ_D] = ds_aw_valid && ax_ds_cred_avail && ax_wo_wr_ready;
  assign ax_aw_in_valid  = |ax_aw_req;
  assign ax_aw_fire      = ax_aw_in_valid && ax_aw_in_ready;
  assign ax_qc_aw_fire   = ax_aw_fire && ax_aw_gnt[RQ_Q];
  assign ax_ds_aw_fire   = ax_aw_fire && ax_aw_gnt[RQ_D];
  assign qc_aw_ready     = ax_aw_gnt[RQ_Q] && ax_aw_in_ready;
  assign ds_aw_ready     = ax_aw_gnt[RQ_D] && ax_aw_in_ready;

  bnf_arb_rr #(
      .N(2)
  ) u_aw_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ax_aw_req),
      .gnt    (ax_aw_gnt),
      .gnt_idx(ax_aw_gnt_idx),
      .adv    (ax_aw_fire)
  );

  always @* begin
    if (ax_aw_gnt_idx == RQ_D[0]) begin
      ax_aw_in_data = {ds_aw_id, ds_aw_addr, ds_aw_len};
    end else begin
      ax_aw_in_data = {qc_aw_id, qc_aw_addr, qc_aw_len};
    end
  end

  bnf_credit_cnt #(
      .MAX (OUTST),
      .INIT(OUTST)
  ) u_qc_cred (
      .clk  (clk),
      .rst_n(rst_n),
      .take (ax_qc_aw_fire),
      .give (ax_qc_b_done),
      .count(ax_qc_cred_cnt),
      .avail(ax_qc_cred_avail)
  );

  bnf_credit_cnt #(
      .MAX (OUTST),
      .INIT(OUTST)
  ) u_ds_cred (
      .clk  (clk),
      .rst_n(rst_n),
      .take (ax_ds_aw_fire),
      .give (ax_ds_b_done),
      .count(ax_ds_cred_cnt),
      .avail(ax_ds_cred_avail)
  );

  // Write order: one entry per granted AW, popped by the last W beat of that burst.
  bnf_fifo_sync #(
      .WIDTH(1),
      .DEPTH(WORD_DEPTH)
  ) u_worder (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ax_aw_fire),
      .wr_ready(ax_wo_wr_ready),
      .wr_data (ax_aw_gnt_idx),
      .rd_valid(ax_wo_rd_valid),
      .rd_ready(ax_wo_rd_ready),
      .rd_data (ax_wo_src),
      .count   (ax_wo_count)
  );

  bnf_axi_slice #(
      .WIDTH(AR_PW)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ax_aw_in_valid),
      .in_ready (ax_aw_in_ready),
      .in_data  (ax_aw_in_data),
      .out_valid(m_axi_awvalid),
      .out_ready(m_axi_awready),
      .out_data (ax_aw_out_data)
  );

  assign m_axi_awid    = ax_aw_out_data[AR_PW-1-:AXI_IDW];
  assign m_axi_awaddr  = ax_aw_out_data[8+:AXI_AW];
  assign m_axi_awlen   = ax_aw_out_data[7:0];
  assign m_axi_awsize  = AX_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AX_CACHE;
  assign m_axi_awprot  = AX_PROT;

  // ---------------------------------------------------------------------------------------------
  // Write data: the write-order FIFO head selects the requester
  // ---------------------------------------------------------------------------------------------
  wire            ax_w_in_valid;
  wire            ax_w_in_ready;
  wire            ax_w_fire;
  reg  [W_PW-1:0] ax_w_in_data;
  wire [W_PW-1:0] ax_w_out_data;
  wire            ax_w_last;

  assign ax_w_in_valid  = ax_wo_rd_valid && (ax_wo_src ? ds_w_valid : qc_w_valid);
  assign ax_w_fire      = ax_w_in_valid && ax_w_in_ready;
  assign ax_w_last      = ax_wo_src ? ds_w_last : qc_w_last;
  assign ax_wo_rd_ready = ax_w_fire && ax_w_last;
  assign qc_w_ready     = ax_wo_rd_valid && !ax_wo_src && ax_w_in_ready;
  assign ds_w_ready     = ax_wo_rd_valid && ax_wo_src && ax_w_in_ready;

  always @* begin
    if (ax_wo_src) begin
      ax_w_in_data = {ds_w_data, ds_w_strb, ds_w_last};
    end else begin
      ax_w_in_data = {qc_w_data, qc_w_strb, qc_w_last};
    end
  end

  bnf_axi_slice #(
      .WIDTH(W_PW)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ax_w_in_valid),
      .in_ready (ax_w_in_ready),
      .in_data  (ax_w_in_data),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data (ax_w_out_data)
  );

  assign m_axi_wdata = ax_w_out_data[W_PW-1-:AXI_DW];
  assign m_axi_wstrb = ax_w_out_data[1+:SW];
  assign m_axi_wlast = ax_w_out_data[0];

  // ---------------------------------------------------------------------------------------------
  // Write response: slice, route by ID (4 completions, otherwise DMA)
  // ---------------------------------------------------------------------------------------------
  wire               ax_b_valid;
  wire               ax_b_ready;
  wire [   B_PW-1:0] ax_b_data;
  wire [AXI_IDW-1:0] ax_b_id;
  wire               ax_b_to_qc;

  bnf_axi_slice #(
      .WIDTH(B_PW)
  ) u_b_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_bvalid),
      .in_ready (m_axi_bready),
      .in_data  ({m_axi_bid, m_axi_bresp}),
      .out_valid(ax_b_valid),
      .out_ready(ax_b_ready),
      .out_data (ax_b_data)
  );

  assign ax_b_id      = ax_b_data[B_PW-1-:AXI_IDW];
  assign ax_b_to_qc   = (ax_b_id == AXID_CPL[AXI_IDW-1:0]);
  assign ax_b_ready   = ax_b_to_qc ? qc_b_ready : ds_b_ready;
  assign ax_qc_b_done = ax_b_valid && ax_b_to_qc && qc_b_ready;
  assign ax_ds_b_done = ax_b_valid && !ax_b_to_qc && ds_b_ready;

  assign qc_b_valid   = ax_b_valid && ax_b_to_qc;
  assign qc_b_id      = ax_b_id;
  assign qc_b_resp    = ax_b_data[1:0];
  assign ds_b_valid   = ax_b_valid && !ax_b_to_qc;
  assign ds_b_id      = ax_b_id;
  assign ds_b_resp    = ax_b_data[1:0];

endmodule
