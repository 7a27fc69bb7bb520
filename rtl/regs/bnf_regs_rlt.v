// bnf_regs_rlt: read-level tracking registers of the register file (0x0E00 .. 0x0EFF).
//
// Function: RLT_CTRL (sweep length, tie rule, tracking and retry-update enables), RLT_CLEAR
//   (a write pulses the clear of every tracked-offset table), RLT_TRK_SEL (the entry RLT_TRK
//   names), RLT_TRK (read: the selected entry as the sequencers report it; write: a pulse that
//   sets the entry) and the sweep list RLT_SET[0..7]; byte-strobed writes, read decode.
// Read port: rd_addr is the APB address of the setup phase; rd_hit and rd_data are
//   combinational (registered by bnf_regs). Write port: wr with wr_addr (the registered address
//   of the access phase), pwdata and pstrb.
// Latency: a field changes the cycle after the write; rg_rlt_clr and rg_rlt_trk_wr are
//   registered one-cycle pulses the cycle after the write.
`include "bnf_assert.vh"

module bnf_regs_rlt (
    // clock and reset
    input  wire            clk,
    input  wire            rst_n,
    // register access
    input  wire            wr,
    input  wire [    15:0] wr_addr,
    input  wire [    31:0] pwdata,
    input  wire [     3:0] pstrb,
    input  wire [    15:0] rd_addr,
    output reg             rd_hit,
    output reg  [    31:0] rd_data,
    // fields
    output wire [     3:0] cfg_rlt_num,
    output wire            cfg_rlt_tie_hi,
    output wire            cfg_rlt_trk_en,
    output wire            cfg_rlt_retry_upd,
    output wire [8*32-1:0] cfg_rlt_set,
    output wire [     7:0] cfg_rlt_sel_die,
    output wire [     3:0] cfg_rlt_sel_grp,
    // table access pulses and the selected entry {trk, idx}
    output wire            rg_rlt_clr,
    output wire            rg_rlt_trk_wr,
    output wire [     3:0] rg_rlt_trk_wdata,
    input  wire [     3:0] sts_rlt_trk
);

  // Byte offsets (the Read-level tracking page, "Registers (0x0E00)")
  localparam [15:0] A_RLT_CTRL = 16'h0E00;
  localparam [15:0] A_RLT_CLEAR = 16'h0E04;
  localparam [15:0] A_RLT_TRK_SEL = 16'h0E08;
  localparam [15:0] A_RLT_TRK = 16'h0E0C;
  localparam [15:0] A_RLT_SET0 = 16'h0E20;
  localparam integer NSETS = 8;

  // Reset values: eight sets, lowest tie wins, tracking and update off; the sweep list is a
  // signed step in the first byte, -4 .. +3.
  localparam [3:0] RST_NUM = 4'd8;

  function automatic [31:0] f_set_rst(input [2:0] k);
    begin
      f_set_rst = {24'h0, {5'd0, k} - 8'd4};
    end
  endfunction

  // Register address of sweep-list entry k.
  function automatic [15:0] f_set_addr(input [2:0] k);
    begin
      f_set_addr = A_RLT_SET0 + {11'd0, k, 2'b00};
    end
  endfunction

  // Bytes of cur whose strobe is set take the written data.
  function automatic [31:0] f_merge(input [31:0] cur, input [31:0] wdata, input [3:0] strb);
    begin
      f_merge = (cur & ~{{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}) |
          (wdata & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}});
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------------------------
  reg  [ 3:0] rl_num_q;
  reg         rl_tie_q;
  reg         rl_trk_en_q;
  reg         rl_upd_q;
  reg  [ 7:0] rl_sel_die_q;
  reg  [ 3:0] rl_sel_grp_q;
  reg         rl_clr_q;
  reg         rl_trk_wr_q;
  reg  [ 3:0] rl_trk_wdata_q;
  wire        rl_wr_ctrl;
  wire        rl_wr_sel;
  wire        rl_wr_trk;
  // Merged RLT_CTRL and RLT_TRK_SEL images; their reserved bits are not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] rl_ctrl_merged;
  wire [31:0] rl_sel_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rl_wr_ctrl = wr && (wr_addr == A_RLT_CTRL);
  assign rl_wr_sel = wr && (wr_addr == A_RLT_TRK_SEL);
  assign rl_wr_trk = wr && (wr_addr == A_RLT_TRK) && pstrb[0];
  assign rl_ctrl_merged = f_merge(
      {25'd0, rl_upd_q, rl_trk_en_q, rl_tie_q, rl_num_q}, pwdata, pstrb
  );
  assign rl_sel_merged = f_merge({20'd0, rl_sel_grp_q, rl_sel_die_q}, pwdata, pstrb);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rl_num_q     <= RST_NUM;
      rl_tie_q     <= 1'b0;
      rl_trk_en_q  <= 1'b0;
      rl_upd_q     <= 1'b0;
      rl_sel_die_q <= 8'd0;
      rl_sel_grp_q <= 4'd0;
      rl_clr_q     <= 1'b0;
      rl_trk_wr_q  <= 1'b0;
    end else begin
      if (rl_wr_ctrl) begin
        rl_num_q    <= rl_ctrl_merged[3:0];
        rl_tie_q    <= rl_ctrl_merged[4];
        rl_trk_en_q <= rl_ctrl_merged[5];
        rl_upd_q    <= rl_ctrl_merged[6];
      end
      if (rl_wr_sel) begin
        rl_sel_die_q <= rl_sel_merged[7:0];
        rl_sel_grp_q <= rl_sel_merged[11:8];
      end
      rl_clr_q    <= wr && (wr_addr == A_RLT_CLEAR);
      rl_trk_wr_q <= rl_wr_trk;
    end
  end

  always @(posedge clk) begin
    if (rl_wr_trk) begin
      rl_trk_wdata_q <= pwdata[3:0];
    end
  end

  genvar gk;
  generate
    for (gk = 0; gk < NSETS; gk = gk + 1) begin : g_set
      localparam [2:0] K = gk;
      reg  [31:0] rl_set_q;
      wire        rl_wr_set;
      assign rl_wr_set = wr && (wr_addr == f_set_addr(K));
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rl_set_q <= f_set_rst(K);
        end else if (rl_wr_set) begin
          rl_set_q <= f_merge(rl_set_q, pwdata, pstrb);
        end
      end
      assign cfg_rlt_set[gk*32+:32] = rl_set_q;
    end
  endgenerate

  assign cfg_rlt_num       = rl_num_q;
  assign cfg_rlt_tie_hi    = rl_tie_q;
  assign cfg_rlt_trk_en    = rl_trk_en_q;
  assign cfg_rlt_retry_upd = rl_upd_q;
  assign cfg_rlt_sel_die   = rl_sel_die_q;
  assign cfg_rlt_sel_grp   = rl_sel_grp_q;
  assign rg_rlt_clr        = rl_clr_q;
  assign rg_rlt_trk_wr     = rl_trk_wr_q;
  assign rg_rlt_trk_wdata  = rl_trk_wdata_q;

  // ---------------------------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------------------------
  always @* begin : p_read
    integer k;
    rd_hit  = 1'b0;
    rd_data = 32'd0;
    if (rd_addr == A_RLT_CTRL) begin
      rd_hit  = 1'b1;
      rd_data = {25'd0, rl_upd_q, rl_trk_en_q, rl_tie_q, rl_num_q};
    end
    if (rd_addr == A_RLT_CLEAR) begin
      rd_hit = 1'b1;
    end
    if (rd_addr == A_RLT_TRK_SEL) begin
      rd_hit  = 1'b1;
      rd_data = {20'd0, rl_sel_grp_q, rl_sel_die_q};
    end
    if (rd_addr == A_RLT_TRK) begin
      rd_hit  = 1'b1;
      rd_data = {28'd0, sts_rlt_trk};
    end
    for (k = 0; k < NSETS; k = k + 1) begin
      if (rd_addr == f_set_addr(k[2:0])) begin
        rd_hit  = 1'b1;
        rd_data = cfg_rlt_set[k*32+:32];
      end
    end
  end

endmodule
