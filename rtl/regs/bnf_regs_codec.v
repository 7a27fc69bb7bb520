// bnf_regs_codec: codec registers and the code-table window of the register file (0x0600).
//
// Function: BF_CTRL, BF_THR_*, MS_CTRL, MS_SOFT_MAG, SOFT_LLR, RETRY_LADDER, RETRY_SET[0..7]
//   (byte-strobed RW); CTAB_SEL (code, word address), CTAB_DATA (a write broadcasts ctab_wr_*
//   and increments the address; unstrobed bytes are zero) and CTAB_STATUS (busy, loaded and
//   rejected codes). A header word 0 that passes the code-table rule (bnf_ctab_rule.vh, with
//   words 1 and 2 as last written; evaluated in the setup cycle) of a code the min-sum copy has
//   not rejected loads the code; one that fails marks it rejected and is broadcast with n_b = 0,
//   so every copy holds the code as never loaded; any other word clears both flags. A CTAB_DATA
//   write is decided in its first access cycle (ct_decide): refused (ct_refuse) when the code
//   is busy or out of range, else written. From the cycle after its setup phase (ct_setup)
//   until the word is in every copy, ctab_hold keeps the units from accepting a job of the code.
//   Outer BCH: header word 2 [19:16] of each code is kept in cfg_bch_t; a word 2 above
//   BCH_T_MAX is refused and marks the code, whose header word 0 writes are then refused until
//   a valid word 2; BCH_STATUS (0x0684, RO) shows BCH_T_MAX and the marked codes.
// Read port: rd_addr of the setup phase; rd_hit, rd_ro, rd_data and ct_wait combinational.
//   Write port: wr with wr_addr of the access phase.
// Latency: fields change, and ctab_wr_* pulses, the cycle after the write.
`include "bnf_assert.vh"

module bnf_regs_codec #(
    parameter integer NUM_CODES = 4,
    parameter integer BCH_T_MAX = 8,
    parameter integer AXI_DW    = 128,
    parameter integer CPC       = 2,
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14
) (
    // clock and reset
    input  wire                   clk,
    input  wire                   rst_n,
    // register access
    input  wire                   wr,
    input  wire [           15:0] wr_addr,
    input  wire [           31:0] pwdata,
    input  wire [            3:0] pstrb,
    input  wire [           15:0] rd_addr,
    input  wire                   rd_write,
    output reg                    rd_hit,
    output reg                    rd_ro,
    output reg  [           31:0] rd_data,
    // CTAB_DATA write: setup phase addresses it (ct_wait), its setup cycle without another
    // error (ct_setup), its first access cycle (ct_decide), refused in that cycle (ct_refuse)
    output wire                   ct_wait,
    input  wire                   ct_setup,
    input  wire                   ct_decide,
    output wire                   ct_refuse,
    // decoder fields
    output reg  [            5:0] cfg_bf_max_iter,
    output reg  [           47:0] cfg_bf_thr_w,
    output reg  [           11:0] cfg_bf_thr_t,
    output reg  [            5:0] cfg_ms_max_iter,
    output reg  [            2:0] cfg_ms_offset,
    output reg  [            6:0] cfg_ms_hard_mag,
    output reg  [           27:0] cfg_ms_soft_mag,
    output reg  [           23:0] cfg_soft_llr,
    output reg  [            3:0] cfg_retry_steps,
    output reg  [           11:0] cfg_soft_set,
    output wire [       8*32-1:0] cfg_retry_set,
    // code-table broadcast
    output reg                    ctab_wr_valid,
    output reg  [            1:0] ctab_wr_code,
    output reg  [           12:0] ctab_wr_addr,
    output reg  [           31:0] ctab_wr_data,
    output wire [  NUM_CODES-1:0] ctab_hold,
    input  wire [  NUM_CODES-1:0] code_busy,
    input  wire [  NUM_CODES-1:0] code_reject,
    output wire [  NUM_CODES-1:0] rg_code_loaded,
    // outer BCH strength per code (header word 2 [19:16]), code c in [4c+3:4c]
    output wire [4*NUM_CODES-1:0] cfg_bch_t,
    // jobs in the BCH correction engine's queue (BCH_STATUS [18:16])
    input  wire [            2:0] sts_bch_queue
);

  `include "bnf_defs.vh"
  `include "bnf_ctab_rule.vh"

  localparam integer NUM_RETRY_SETS = 8;
  localparam integer CTAB_AW = 13;  // the boot-2ch image reaches word 4,735
  // Byte offsets (the Registers page)
  localparam [15:0] A_BF_CTRL = 16'h0600;
  localparam [15:0] A_BF_THR_W01 = 16'h0604;
  localparam [15:0] A_BF_THR_W2 = 16'h0608;
  localparam [15:0] A_BF_THR_T = 16'h060C;
  localparam [15:0] A_MS_CTRL = 16'h0610;
  localparam [15:0] A_MS_SOFT_MAG = 16'h0614;
  localparam [15:0] A_SOFT_LLR = 16'h0618;
  localparam [15:0] A_RETRY_LADDER = 16'h061C;
  localparam [15:0] A_RETRY_SET = 16'h0620;  // set k at A_RETRY_SET + 4 * k
  localparam [15:0] A_CTAB_SEL = 16'h0640;
  localparam [15:0] A_CTAB_DATA = 16'h0644;
  localparam [15:0] A_CTAB_STATUS = 16'h0648;
  // Outer BCH block (0x0680): BCH_STATUS, the configuration's T_MAX and the refused codes
  localparam [15:0] A_BCH_STATUS = 16'h0684;
  // Reset values: the decoder defaults (the LDPC codec page, section Default settings)
  localparam [5:0] RST_BF_MAX_ITER = 6'd12;
  localparam [47:0] RST_BF_THR_W = {16'd10, 16'd16, 16'd48};
  localparam [11:0] RST_BF_THR_T = {3'd2, 3'd3, 3'd3, 3'd4};
  localparam [5:0] RST_MS_MAX_ITER = 6'd20;
  localparam [2:0] RST_MS_OFFSET = 3'd1;
  localparam [6:0] RST_MS_HARD_MAG = 7'd8;
  localparam [27:0] RST_MS_SOFT_MAG = {7'd10, 7'd5, 7'd2, 7'd1};
  // Entry t = {b2, b1, b0}: b0 the centre read, b1 the lower and b2 the higher reference.
  localparam [23:0] RST_SOFT_LLR = {3'd7, 3'd0, 3'd5, 3'd1, 3'd4, 3'd0, 3'd4, 3'd3};
  localparam [3:0] RST_RETRY_STEPS = 4'd4;
  // Soft read order: the die's default offset, then the lower, then the higher reference.
  localparam [11:0] RST_SOFT_SET = {4'd1, 4'd0, 4'hF};
  // Retry ladder: offset steps -1, +1, -2, +2, -3, +3, -4, +4 in the first feature byte.
  localparam [8*32-1:0] RST_RETRY_SET = {
    32'h04, 32'hFC, 32'h03, 32'hFD, 32'h02, 32'hFE, 32'h01, 32'hFF
  };
  // Code-table image: header word 0 carries n_b in [25:16], word 1 k_b in [9:0], word 2 n_row
  // in [11:0] and the outer BCH strength bch_t in [19:16].
  localparam [CTAB_AW-1:0] CTAB_HDR0 = 13'd0;
  localparam [CTAB_AW-1:0] CTAB_HDR1 = 13'd1;
  localparam [CTAB_AW-1:0] CTAB_HDR2 = 13'd2;
  localparam integer CTAB_NB_LSB = 16;
  localparam integer CTAB_NB_W = 10;
  localparam integer CTAB_KB_W = 10;
  localparam integer CTAB_NROW_W = 12;
  localparam integer CTAB_BCHT_LSB = 16;
  // Configuration values of the code-table rule.
  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam [3:0] BCH_T_LIMIT = BCH_T_MAX[3:0];
  // Hold of a code after the setup phase of its CTAB_DATA write: the first access cycle, the
  // second (ctab_wr_valid) and one more, because the slowest copies (the column-major copies'
  // headers, the min-sum copy's reject flag) take a broadcast word two cycles after
  // ctab_wr_valid. A job accepted in the cycle after the hold sees the new word everywhere.
  localparam [1:0] CT_HOLD_LAST = 2'd2;

  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_bch_t, BCH_T_MAX >= 1 && BCH_T_MAX <= 15)
  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_z_w, (1 << LOG2_Z) == Z_MAX && (1 << LOG2_W) == AXI_DW && Z_MAX <= AXI_DW)
  `BNF_ELAB_CHECK(g_chk_br_bc, BR_MAX >= 4 && BR_MAX < BC_MAX && BC_MAX <= 1023)

  reg  [          1:0] ct_code_q;
  reg  [  CTAB_AW-1:0] ct_addr_q;
  wire [NUM_CODES-1:0] ct_loaded_q;
  wire [NUM_CODES+3:0] ct_busy_pad;
  wire                 ct_busy_sel;
  wire                 ct_data_wr;
  reg  [NUM_CODES-1:0] ct_hold_q;
  reg  [          1:0] ct_hold_cnt_q;
  wire [         31:0] ct_wdata;
  wire                 ct_bch_refuse;
  wire                 ct_bch_hdr2_bad;
  reg  [NUM_CODES-1:0] ct_bch_bad_q;
  wire [NUM_CODES+3:0] ct_bch_bad_pad;
  reg  [NUM_CODES-1:0] ct_rej_q;

  // Byte-strobed write of a field of W bits at bit LSB of the written word.
  function automatic [31:0] f_merge(input [31:0] cur, input [31:0] wdata, input [3:0] strb);
    begin
      f_merge = (cur & ~{{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}}) |
          (wdata & {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}});
    end
  endfunction

  // Register images for the read port and the byte merge.
  wire [31:0] im_bf_ctrl;
  wire [31:0] im_bf_w01;
  wire [31:0] im_bf_w2;
  wire [31:0] im_bf_t;
  wire [31:0] im_ms_ctrl;
  wire [31:0] im_ms_soft;
  wire [31:0] im_soft_llr;
  wire [31:0] im_ladder;
  wire [31:0] im_ctab_sel;
  wire [31:0] im_ctab_status;

  assign im_bf_ctrl = {26'd0, cfg_bf_max_iter};
  assign im_bf_w01 = cfg_bf_thr_w[31:0];
  assign im_bf_w2 = {16'd0, cfg_bf_thr_w[47:32]};
  assign im_bf_t = {20'd0, cfg_bf_thr_t};
  assign im_ms_ctrl = {9'd0, cfg_ms_hard_mag, 5'd0, cfg_ms_offset, 2'd0, cfg_ms_max_iter};
  assign im_ms_soft = {4'd0, cfg_ms_soft_mag};
  assign im_soft_llr = {8'd0, cfg_soft_llr};
  assign im_ladder = {12'd0, cfg_soft_set, 4'd0, cfg_retry_steps};
  assign im_ctab_sel = {3'd0, ct_addr_q, 14'd0, ct_code_q};
  assign im_ctab_status = {
    {(20 - NUM_CODES) {1'b0}},
    code_reject | ct_rej_q,
    {(4 - NUM_CODES) {1'b0}},
    ct_loaded_q,
    {(8 - NUM_CODES) {1'b0}},
    code_busy
  };

  // Merged words are whole register images; only their field bits are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wm_bf_ctrl;
  wire [31:0] wm_bf_w2;
  wire [31:0] wm_bf_t;
  wire [31:0] wm_ms_ctrl;
  wire [31:0] wm_ms_soft;
  wire [31:0] wm_soft_llr;
  wire [31:0] wm_ladder;
  wire [31:0] wm_ctab_sel;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wm_bf_ctrl  = f_merge(im_bf_ctrl, pwdata, pstrb);
  assign wm_bf_w2    = f_merge(im_bf_w2, pwdata, pstrb);
  assign wm_bf_t     = f_merge(im_bf_t, pwdata, pstrb);
  assign wm_ms_ctrl  = f_merge(im_ms_ctrl, pwdata, pstrb);
  assign wm_ms_soft  = f_merge(im_ms_soft, pwdata, pstrb);
  assign wm_soft_llr = f_merge(im_soft_llr, pwdata, pstrb);
  assign wm_ladder   = f_merge(im_ladder, pwdata, pstrb);
  assign wm_ctab_sel = f_merge(im_ctab_sel, pwdata, pstrb);
  assign ct_wdata    = pwdata & {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // ---------------------------------------------------------------------------------------------
  // Decoder registers
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bf_max_iter <= RST_BF_MAX_ITER;
      cfg_bf_thr_w    <= RST_BF_THR_W;
      cfg_bf_thr_t    <= RST_BF_THR_T;
      cfg_ms_max_iter <= RST_MS_MAX_ITER;
      cfg_ms_offset   <= RST_MS_OFFSET;
      cfg_ms_hard_mag <= RST_MS_HARD_MAG;
      cfg_ms_soft_mag <= RST_MS_SOFT_MAG;
      cfg_soft_llr    <= RST_SOFT_LLR;
      cfg_retry_steps <= RST_RETRY_STEPS;
      cfg_soft_set    <= RST_SOFT_SET;
    end else if (wr) begin
      case (wr_addr)
        A_BF_CTRL: cfg_bf_max_iter <= wm_bf_ctrl[5:0];
        A_BF_THR_W01: cfg_bf_thr_w[31:0] <= f_merge(im_bf_w01, pwdata, pstrb);
        A_BF_THR_W2: cfg_bf_thr_w[47:32] <= wm_bf_w2[15:0];
        A_BF_THR_T: cfg_bf_thr_t <= wm_bf_t[11:0];
        A_MS_CTRL: begin
          cfg_ms_max_iter <= wm_ms_ctrl[5:0];
          cfg_ms_offset   <= wm_ms_ctrl[10:8];
          cfg_ms_hard_mag <= wm_ms_ctrl[22:16];
        end
        A_MS_SOFT_MAG: cfg_ms_soft_mag <= wm_ms_soft[27:0];
        A_SOFT_LLR: cfg_soft_llr <= wm_soft_llr[23:0];
        A_RETRY_LADDER: begin
          cfg_retry_steps <= wm_ladder[3:0];
          cfg_soft_set    <= wm_ladder[19:8];
        end
        default: begin
        end
      endcase
    end
  end

  // Retry ladder offset sets, one register each.
  genvar gk;
  generate
    for (gk = 0; gk < NUM_RETRY_SETS; gk = gk + 1) begin : g_retry_set
      reg  [31:0] set_q;
      wire        set_wr;
      assign set_wr = wr && (wr_addr == A_RETRY_SET + 16'd4 * gk[15:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_q <= RST_RETRY_SET[gk*32+:32];
        end else if (set_wr) begin
          set_q <= f_merge(set_q, pwdata, pstrb);
        end
      end
      assign cfg_retry_set[gk*32+:32] = set_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Code-table window
  // ---------------------------------------------------------------------------------------------
  // Codes at and above NUM_CODES read as busy, so writes to them are refused. The decision
  // takes the busy flags of the first access cycle: they show every job accepted up to the
  // setup cycle, and the hold keeps any job of the code from being accepted after it.
  assign ct_wait = rd_write && (rd_addr == A_CTAB_DATA);
  assign ct_busy_pad = {4'hF, code_busy};
  assign ct_busy_sel = ct_busy_pad[{1'b0, ct_code_q}];
  assign ct_refuse = ct_decide && (ct_busy_sel || ct_bch_refuse);
  assign ct_data_wr = ct_decide && !ct_busy_sel && !ct_bch_refuse;

  // Outer BCH strength check: a word 2 with bch_t above BCH_T_MAX is refused and marks the
  // code; header word 0 of a marked code is refused, so no copy loads it.
  assign ct_bch_bad_pad = {4'h0, ct_bch_bad_q};
  assign ct_bch_hdr2_bad = (ct_addr_q == CTAB_HDR2) && (ct_wdata[CTAB_BCHT_LSB+:4] > BCH_T_LIMIT);
  assign ct_bch_refuse = ct_bch_hdr2_bad ||
      ((ct_addr_q == {CTAB_AW{1'b0}}) && ct_bch_bad_pad[{1'b0, ct_code_q}]);

  // Hold of the selected code from the setup phase of a CTAB_DATA write (a refused write
  // holds it too). Consecutive transfers never overlap their holds: the next setup phase is
  // at the earliest in the last hold cycle, and its hold then replaces this one.
  genvar gh;
  generate
    for (gh = 0; gh < NUM_CODES; gh = gh + 1) begin : g_hold
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_hold_q[gh] <= 1'b0;
        end else if (ct_setup) begin
          ct_hold_q[gh] <= (ct_code_q == gh[1:0]);
        end else if (ct_hold_cnt_q == 2'd0) begin
          ct_hold_q[gh] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_hold_cnt_q <= 2'd0;
    end else if (ct_setup) begin
      ct_hold_cnt_q <= CT_HOLD_LAST;
    end else if (ct_hold_cnt_q != 2'd0) begin
      ct_hold_cnt_q <= ct_hold_cnt_q - 2'd1;
    end
  end

  assign ctab_hold = ct_hold_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_code_q <= 2'd0;
      ct_addr_q <= {CTAB_AW{1'b0}};
    end else begin
      if (wr && wr_addr == A_CTAB_SEL) begin
        ct_code_q <= wm_ctab_sel[1:0];
        ct_addr_q <= wm_ctab_sel[16+:CTAB_AW];
      end else if (ct_data_wr) begin
        ct_addr_q <= ct_addr_q + {{(CTAB_AW - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Code-table rule. Words 1 and 2 of each code are kept (k_b, n_row; bch_t below) as the rule
  // reads them with header word 0. Reset: they decide whether a code is loaded.
  // ---------------------------------------------------------------------------------------------
  reg  [  NUM_CODES*CTAB_KB_W-1:0] ct_kb_q;  // code c in bits c * CTAB_KB_W upwards
  reg  [NUM_CODES*CTAB_NROW_W-1:0] ct_nrow_q;  // code c in bits c * CTAB_NROW_W upwards
  reg                              ct_rule_ok_q;
  wire [          4*CTAB_KB_W-1:0] ct_kb_pad;
  wire [        4*CTAB_NROW_W-1:0] ct_nrow_pad;
  wire [                  4*4-1:0] ct_bcht_pad;
  wire                             ct_rule_ok;
  wire                             ct_hdr0;
  wire [            NUM_CODES+3:0] ct_rej_pad;
  wire                             ct_hdr_take;
  wire [                     31:0] ct_bc_data;

  assign ct_kb_pad = {{((4 - NUM_CODES) * CTAB_KB_W) {1'b0}}, ct_kb_q};
  assign ct_nrow_pad = {{((4 - NUM_CODES) * CTAB_NROW_W) {1'b0}}, ct_nrow_q};
  assign ct_bcht_pad = {{((4 - NUM_CODES) * 4) {1'b0}}, cfg_bch_t};

  // The rule on the written word and the stored words of the selected code, in the setup cycle
  // of the write (pwdata, pstrb, CTAB_SEL and the stored words are stable from then until the
  // decision): a compare stage of its own, registered for the decision in the access cycle.
  assign ct_rule_ok = f_ctab_code_ok(
      ct_wdata[3:0],
      ct_wdata[15:8],
      ct_wdata[CTAB_NB_LSB+:CTAB_NB_W],
      ct_kb_pad[ct_code_q*CTAB_KB_W+:CTAB_KB_W],
      ct_nrow_pad[ct_code_q*CTAB_NROW_W+:CTAB_NROW_W],
      ct_bcht_pad[ct_code_q*4+:4],
      LOG2_Z,
      LOG2_W,
      BR_MAX,
      BC_MAX,
      CPC,
      SECTOR_INFO_BYTES,
      SECTOR_BCH_INFO_BYTES
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_rule_ok_q <= 1'b0;
    end else if (ct_setup) begin
      ct_rule_ok_q <= ct_rule_ok;
    end
  end

  // Header word 0 is taken when it passes the rule and the min-sum copy has not rejected the
  // code's entries (its flag, effective two cycles after an entry's broadcast, is settled in
  // the first access cycle of the next write). A header word 0 that is not taken goes out with
  // n_b = 0: every copy then holds the code as never loaded.
  assign ct_hdr0 = (ct_addr_q == CTAB_HDR0);
  assign ct_rej_pad = {4'h0, code_reject};
  assign ct_hdr_take = ct_rule_ok_q && !ct_rej_pad[{1'b0, ct_code_q}];
  assign ct_bc_data = (ct_hdr0 && !ct_hdr_take) ?
      {ct_wdata[31:CTAB_NB_LSB+CTAB_NB_W], {CTAB_NB_W{1'b0}}, ct_wdata[CTAB_NB_LSB-1:0]} :
      ct_wdata;

  // Loaded and rejected flags per code: a header word 0 sets one of them, any other word of
  // the code clears both.
  genvar gn;
  generate
    for (gn = 0; gn < NUM_CODES; gn = gn + 1) begin : g_loaded
      reg loaded_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          loaded_q     <= 1'b0;
          ct_rej_q[gn] <= 1'b0;
        end else if (ct_data_wr && ct_code_q == gn[1:0]) begin
          loaded_q     <= ct_hdr0 && ct_hdr_take;
          ct_rej_q[gn] <= ct_hdr0 && !ct_hdr_take;
        end
      end
      assign ct_loaded_q[gn] = loaded_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_kb_q[gn*CTAB_KB_W+:CTAB_KB_W]       <= {CTAB_KB_W{1'b0}};
          ct_nrow_q[gn*CTAB_NROW_W+:CTAB_NROW_W] <= {CTAB_NROW_W{1'b0}};
        end else if (ct_data_wr && ct_code_q == gn[1:0]) begin
          if (ct_addr_q == CTAB_HDR1) begin
            ct_kb_q[gn*CTAB_KB_W+:CTAB_KB_W] <= ct_wdata[CTAB_KB_W-1:0];
          end
          if (ct_addr_q == CTAB_HDR2) begin
            ct_nrow_q[gn*CTAB_NROW_W+:CTAB_NROW_W] <= ct_wdata[CTAB_NROW_W-1:0];
          end
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctab_wr_valid <= 1'b0;
    end else begin
      ctab_wr_valid <= ct_data_wr;
    end
  end

  always @(posedge clk) begin
    if (ct_data_wr) begin
      ctab_wr_code <= ct_code_q;
      ctab_wr_addr <= ct_addr_q;
      ctab_wr_data <= ct_bc_data;
    end
  end

  assign rg_code_loaded = ct_loaded_q;

  // Strength per code: every accepted word-2 write stores it and clears the mark; a refused
  // one (only for its bch_t, the code being free) sets the mark.
  genvar gb;
  generate
    for (gb = 0; gb < NUM_CODES; gb = gb + 1) begin : g_bch_t
      reg [3:0] bch_t_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bch_t_q          <= 4'd0;
          ct_bch_bad_q[gb] <= 1'b0;
        end else if (ct_decide && !ct_busy_sel && (ct_code_q == gb[1:0]) &&
                     (ct_addr_q == CTAB_HDR2)) begin
          ct_bch_bad_q[gb] <= ct_bch_hdr2_bad;
          if (!ct_bch_hdr2_bad) begin
            bch_t_q <= ct_wdata[CTAB_BCHT_LSB+:4];
          end
        end
      end
      assign cfg_bch_t[4*gb+:4] = bch_t_q;
    end
  endgenerate

  wire [31:0] im_bch_status;
  assign im_bch_status = {13'd0, sts_bch_queue, 4'd0, ct_bch_bad_pad[3:0], 4'd0, BCH_T_LIMIT};

  // ---------------------------------------------------------------------------------------------
  // Read decode
  // ---------------------------------------------------------------------------------------------
  always @* begin : p_read
    integer k;
    rd_hit  = 1'b1;
    rd_ro   = 1'b0;
    rd_data = 32'd0;
    case (rd_addr)
      A_BF_CTRL: rd_data = im_bf_ctrl;
      A_BF_THR_W01: rd_data = im_bf_w01;
      A_BF_THR_W2: rd_data = im_bf_w2;
      A_BF_THR_T: rd_data = im_bf_t;
      A_MS_CTRL: rd_data = im_ms_ctrl;
      A_MS_SOFT_MAG: rd_data = im_ms_soft;
      A_SOFT_LLR: rd_data = im_soft_llr;
      A_RETRY_LADDER: rd_data = im_ladder;
      A_CTAB_SEL: rd_data = im_ctab_sel;
      A_CTAB_DATA: rd_data = 32'd0;
      A_CTAB_STATUS: begin
        rd_ro   = 1'b1;
        rd_data = im_ctab_status;
      end
      A_BCH_STATUS: begin
        rd_ro   = 1'b1;
        rd_data = im_bch_status;
      end
      default: rd_hit = 1'b0;
    endcase
    for (k = 0; k < NUM_RETRY_SETS; k = k + 1) begin
      if (rd_addr == A_RETRY_SET + 16'd4 * k[15:0]) begin
        rd_hit  = 1'b1;
        rd_data = cfg_retry_set[k*32+:32];
      end
    end
  end

endmodule
