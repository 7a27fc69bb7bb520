// bnf_chseq_rlt: read-level tracking of one channel sequencer (specification: "Read-level
// tracking", section "Use in reads and the retry ladder").
//
// Function: holds the tracked-offset table of the channel's dies (bnf_rlt_table, die index = chip
//   enable). Its read port serves, in priority order: the lookup of an operation as the
//   operation register takes it, the read of an update on retry success, the read of the entry
//   that RLT_TRK_SEL selects. A read operation's offset set is translated from the looked-up
//   entry {trk, t}: the default becomes 8 + t, retry step k becomes 8 + j (j = t + s_k, s = -1,
//   +1, -2, +2, ..., when 0 <= j < sweep_num and j <= 6). An update (ce, group, step k) is held
//   in a one-entry register (a newer one replaces it), reads its entry and, when enabled and the
//   entry is tracked with j valid, writes {1, j}; register writes of RLT_TRK go first, then a
//   sweep's apply (held in a one-entry register), then the update.
// Latency: the operation's entry is known the cycle after op_take, with the operation in the
//   operation register (op_oset_eff is combinational from it); an update writes at the earliest
//   3 cycles after its pulse; sel_ent follows RLT_TRK_SEL within 3 cycles.
// Handshakes: none; upd and wr are pulses, always taken.
`include "bnf_assert.vh"

module bnf_chseq_rlt #(
    parameter integer DIES_PER_CH = 4
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // operation register: the operation being taken, and the one held
    input  wire                                                     op_take,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sd_op_ce,
    input  wire [                                              3:0] sd_op_grp,
    input  wire [                                              3:0] op_kind_q,
    input  wire [                                              3:0] op_oset_q,
    output wire [                                              3:0] op_oset_eff,
    // update on retry success (pulse)
    input  wire                                                     upd_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] upd_ce,
    input  wire [                                              3:0] upd_grp,
    input  wire [                                              2:0] upd_step,
    // register access: clear, write of the selected entry, selection and its entry {trk, idx}
    input  wire                                                     rg_clr,
    input  wire                                                     rg_wr_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] rg_sel_ce,
    input  wire [                                              3:0] rg_sel_grp,
    input  wire [                                              3:0] rg_wr_ent,
    output wire [                                              3:0] sel_ent,
    // a sweep's apply (pulse): {1, idx} to the entry of the die and block group
    input  wire                                                     sw_wr_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sw_wr_ce,
    input  wire [                                              3:0] sw_wr_grp,
    input  wire [                                              2:0] sw_wr_idx,
    // configuration
    input  wire                                                     cfg_rlt_trk_en,
    input  wire                                                     cfg_rlt_retry_upd,
    input  wire [                                              3:0] cfg_rlt_num
);

  `include "bnf_defs.vh"

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam [3:0] OSET_RLT0 = 4'd8;  // oset of sweep-list entry 0; entry j is 8 + j
  localparam [4:0] J_MAX = 5'd6;  // highest sweep-list entry with an oset of its own
  // read-port user of the registered response
  localparam [1:0] RS_NONE = 2'd0;
  localparam [1:0] RS_OP = 2'd1;
  localparam [1:0] RS_UPD = 2'd2;
  localparam [1:0] RS_SEL = 2'd3;

  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 2 && DIES_PER_CH <= 8)

  // Sweep-list entry of ladder step k next to tracked entry t, and whether it is usable.
  // s_k = -1, +1, -2, +2, -3, +3, -4, +4 for k = 0 .. 7.
  function automatic [3:0] f_step_entry(input [2:0] t, input [2:0] k, input [3:0] num);
    reg [4:0] step_dist;
    reg [4:0] j;
    reg       ok;
    reg [4:0] n;
    begin
      step_dist = {3'd0, k[2:1]} + 5'd1;
      n    = (num > 4'd8) ? 5'd8 : {1'b0, num};
      if (k[0]) begin
        j  = {2'd0, t} + step_dist;
        ok = 1'b1;
      end else begin
        j  = {2'd0, t} - step_dist;
        ok = ({2'd0, t} >= step_dist);
      end
      ok           = ok && (j < n) && (j <= J_MAX);
      f_step_entry = {ok, j[2:0]};
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Update on retry success: held request and its write
  // ---------------------------------------------------------------------------------------------
  reg             up_pend_q;
  reg  [CE_W-1:0] up_ce_q;
  reg  [     3:0] up_grp_q;
  reg  [     2:0] up_step_q;
  reg             uw_vld_q;  // computed write waiting for the write port
  reg  [CE_W-1:0] uw_ce_q;
  reg  [     3:0] uw_grp_q;
  reg  [     2:0] uw_idx_q;
  reg             sa_vld_q;  // a sweep's apply waiting for the write port
  reg  [CE_W-1:0] sa_ce_q;
  reg  [     3:0] sa_grp_q;
  reg  [     2:0] sa_idx_q;
  reg  [     1:0] rs_src_q;
  reg  [CE_W-1:0] rs_ce_q;
  reg  [     3:0] rs_grp_q;
  reg  [     2:0] rs_step_q;
  wire            rd_op;
  wire            rd_upd;
  wire            tb_rd_valid;
  wire [CE_W-1:0] tb_rd_ce;
  wire [     3:0] tb_rd_grp;
  wire            tb_rsp_valid;
  wire            tb_rsp_trk;
  wire [     2:0] tb_rsp_idx;
  wire [     3:0] up_entry;
  wire            up_write;
  wire            tb_wr_valid;
  wire [CE_W-1:0] tb_wr_ce;
  wire [     3:0] tb_wr_grp;
  wire            tb_wr_trk;
  wire [     2:0] tb_wr_idx;

  assign rd_op = op_take;
  assign rd_upd = up_pend_q && !op_take;
  assign tb_rd_valid = 1'b1;
  assign tb_rd_ce = rd_op ? sd_op_ce : (rd_upd ? up_ce_q : rg_sel_ce);
  assign tb_rd_grp = rd_op ? sd_op_grp : (rd_upd ? up_grp_q : rg_sel_grp);

  // The update's response: j from the entry as it is now, written when enabled and valid.
  assign up_entry = f_step_entry(tb_rsp_idx, rs_step_q, cfg_rlt_num);
  assign up_write    = (rs_src_q == RS_UPD) && tb_rsp_trk && up_entry[3] && cfg_rlt_trk_en &&
                       cfg_rlt_retry_upd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_pend_q <= 1'b0;
      uw_vld_q  <= 1'b0;
      sa_vld_q  <= 1'b0;
      rs_src_q  <= RS_NONE;
    end else begin
      if (upd_valid) begin
        up_pend_q <= 1'b1;
      end else if (rd_upd) begin
        up_pend_q <= 1'b0;
      end
      if (up_write) begin
        uw_vld_q <= 1'b1;
      end else if (!rg_wr_valid && !sa_vld_q) begin
        uw_vld_q <= 1'b0;
      end
      if (sw_wr_valid) begin
        sa_vld_q <= 1'b1;
      end else if (!rg_wr_valid) begin
        sa_vld_q <= 1'b0;
      end
      rs_src_q <= rd_op ? RS_OP : (rd_upd ? RS_UPD : RS_SEL);
    end
  end

  always @(posedge clk) begin
    if (upd_valid) begin
      up_ce_q   <= upd_ce;
      up_grp_q  <= upd_grp;
      up_step_q <= upd_step;
    end
    if (rd_upd) begin
      rs_ce_q   <= up_ce_q;
      rs_grp_q  <= up_grp_q;
      rs_step_q <= up_step_q;
    end
    if (sw_wr_valid) begin
      sa_ce_q  <= sw_wr_ce;
      sa_grp_q <= sw_wr_grp;
      sa_idx_q <= sw_wr_idx;
    end
    if (up_write) begin
      uw_ce_q  <= rs_ce_q;
      uw_grp_q <= rs_grp_q;
      uw_idx_q <= up_entry[2:0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Table: a register write goes first, a sweep's apply next; a computed update waits for a
  // cycle without either. An update computed while an older one still waits replaces it; the
  // sweep controller sends one apply per channel at a time, many cycles apart.
  // ---------------------------------------------------------------------------------------------
  assign tb_wr_valid = rg_wr_valid || sa_vld_q || uw_vld_q;
  assign tb_wr_ce    = rg_wr_valid ? rg_sel_ce : (sa_vld_q ? sa_ce_q : uw_ce_q);
  assign tb_wr_grp   = rg_wr_valid ? rg_sel_grp : (sa_vld_q ? sa_grp_q : uw_grp_q);
  assign tb_wr_trk   = rg_wr_valid ? rg_wr_ent[3] : 1'b1;
  assign tb_wr_idx   = rg_wr_valid ? rg_wr_ent[2:0] : (sa_vld_q ? sa_idx_q : uw_idx_q);

  bnf_rlt_table #(
      .NUM_DIES(DIES_PER_CH),
      .OSET_W  (3)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .tb_clr      (rg_clr),
      .tb_wr_valid (tb_wr_valid),
      .tb_wr_die   (tb_wr_ce),
      .tb_wr_grp   (tb_wr_grp),
      .tb_wr_trk   (tb_wr_trk),
      .tb_wr_idx   (tb_wr_idx),
      .tb_rd_valid (tb_rd_valid),
      .tb_rd_die   (tb_rd_ce),
      .tb_rd_grp   (tb_rd_grp),
      .tb_rsp_valid(tb_rsp_valid),
      .tb_rsp_trk  (tb_rsp_trk),
      .tb_rsp_idx  (tb_rsp_idx)
  );

  // ---------------------------------------------------------------------------------------------
  // Operation's entry: the response the cycle after op_take, then held until the next take.
  // ---------------------------------------------------------------------------------------------
  reg  [3:0] op_ent_q;
  reg  [3:0] sel_ent_q;
  wire [3:0] op_ent;
  wire [3:0] op_step_entry;
  reg  [3:0] op_oset_x;

  assign op_ent = (rs_src_q == RS_OP) ? {tb_rsp_trk, tb_rsp_idx} : op_ent_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_ent_q  <= 4'd0;
      sel_ent_q <= 4'd0;
    end else begin
      if (rs_src_q == RS_OP) begin
        op_ent_q <= {tb_rsp_trk, tb_rsp_idx};
      end
      if (rs_src_q == RS_SEL) begin
        sel_ent_q <= {tb_rsp_trk, tb_rsp_idx};
      end
    end
  end

  assign op_step_entry = f_step_entry(op_ent[2:0], op_oset_q[2:0], cfg_rlt_num);

  always @* begin
    op_oset_x = op_oset_q;
    if ((op_kind_q == OPK_READ) && cfg_rlt_trk_en && op_ent[3]) begin
      if (op_oset_q == OSET_DEFAULT) begin
        op_oset_x = OSET_RLT0 + {1'b0, op_ent[2:0]};
      end else if (!op_oset_q[3] && op_step_entry[3]) begin
        op_oset_x = OSET_RLT0 + {1'b0, op_step_entry[2:0]};
      end
    end
  end

  assign op_oset_eff = op_oset_x;
  assign sel_ent     = sel_ent_q;

  // The response's valid is every cycle's (the port reads every cycle).
  wire unused_ok = &{1'b0, tb_rsp_valid};

endmodule
