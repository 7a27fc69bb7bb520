// bnf_ldpc_ms_ctab: the min-sum decoder's row-major copy of the code table.
//
// Function: captures the code-table broadcast. Header words 0..2 of each code go to flops
//   (z_log2, m_b, n_b, k_b, n_row; a code is usable while its n_b is nonzero and it is not
//   rejected; the load length is the combiner's n_b, not this copy's). Row-major entry q
//   of a code goes to lane q mod CPC, word code * NPAIR + q / CPC of that lane's bnf_ram_1p, as
//   {last, valid, column, shift}. Column-major entries and reserved words are ignored.
// Read port: rd_en reads pair rd_pair of code rd_code from every lane; the entries show on rd_*
//   in the next cycle. A broadcast write of an entry owns the RAM port: rd_block is then high and
//   rd_en is ignored (the reader retries; writes to a code in use are refused upstream).
// Reject: a code whose layer names one block column twice (or a column at or above BC_MAX), or
//   whose n_row fails the row-major part of the code-table rule (bnf_ctab_rule.vh: 4 * CPC or
//   fewer, not a multiple of CPC, or more than CTAB_ROW_MAX entries), cannot be decoded by the
//   node pipeline (its pending-write and credit rules assume neither); it is rejected
//   (hd_reject) from the entry that shows it, two cycles after that entry's broadcast, until a
//   header word 2 with a valid n_row is written. Header word 2 precedes the entries in the image.
// Latency: one cycle from rd_en to rd_*.
`include "bnf_assert.vh"

module bnf_ldpc_ms_ctab #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer NUM_CODES = 4,
    parameter integer CPC       = 2,
    parameter integer CTAB_AW   = 12
) (
    // clock and reset
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    // code-table broadcast
    input  wire                                                 ctab_wr_valid,
    input  wire [                                          1:0] ctab_wr_code,
    input  wire [                                  CTAB_AW-1:0] ctab_wr_addr,
    input  wire [                                         31:0] ctab_wr_data,
    // header fields of every code (code k in field k)
    output wire [                                NUM_CODES-1:0] hd_usable,
    output wire [                                NUM_CODES-1:0] hd_reject,
    output wire [                              NUM_CODES*4-1:0] hd_z_log2,
    output wire [                              NUM_CODES*8-1:0] hd_m_b,
    output wire [                             NUM_CODES*10-1:0] hd_k_b,
    output wire [                             NUM_CODES*12-1:0] hd_n_row,
    // entry read port
    input  wire                                                 rd_en,
    input  wire [((NUM_CODES > 1) ? $clog2(NUM_CODES) : 1)-1:0] rd_code,
    input  wire [  $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] rd_pair,
    output wire                                                 rd_block,
    output wire [                                      CPC-1:0] rd_last,
    output wire [                                      CPC-1:0] rd_valid,
    output wire [                       CPC*$clog2(BC_MAX)-1:0] rd_col,
    output wire [                        CPC*$clog2(Z_MAX)-1:0] rd_shift
);

  `include "bnf_ctab_rule.vh"

  // Image layout ("LDPC codec: formats and algorithms", section "Code-table image").
  localparam integer CTAB_COL_MAX = 4 * BC_MAX;
  localparam integer CTAB_ROW_MAX = CTAB_COL_MAX + 2 * BR_MAX;
  localparam integer ROW_BASE = 16 + CTAB_COL_MAX;
  // Row-major entry fields of the image word.
  localparam integer ENT_SHIFT_LSB = 0;
  localparam integer ENT_COL_LSB = 8;
  localparam integer ENT_VALID_BIT = 30;
  localparam integer ENT_LAST_BIT = 31;
  // Stored entry: {last, valid, col, shift}.
  localparam integer COLW = $clog2(BC_MAX);
  localparam integer ZW = $clog2(Z_MAX);
  localparam integer EW = 2 + COLW + ZW;
  localparam integer NPAIR = CTAB_ROW_MAX / CPC;
  localparam integer PAW = $clog2(NPAIR);
  localparam integer DEPTH = NUM_CODES * NPAIR;
  localparam integer AW = $clog2(DEPTH);
  localparam integer CODEW = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  // Sized constants for address compares.
  localparam [31:0] ROW_BASE32 = ROW_BASE;
  localparam [31:0] ROW_END32 = ROW_BASE + CTAB_ROW_MAX;
  localparam [31:0] CODES32 = NUM_CODES;
  localparam [CTAB_AW-1:0] A_ROW_BASE = ROW_BASE32[CTAB_AW-1:0];
  localparam [CTAB_AW-1:0] A_ROW_END = ROW_END32[CTAB_AW-1:0];
  localparam [CTAB_AW-1:0] A_HDR0 = 0;
  localparam [CTAB_AW-1:0] A_HDR1 = 1;
  localparam [CTAB_AW-1:0] A_HDR2 = 2;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_aw, (1 << CTAB_AW) >= ROW_BASE + CTAB_ROW_MAX)
  `BNF_ELAB_CHECK(g_chk_rows, CTAB_ROW_MAX % CPC == 0)

  // First RAM word of each code.
  // (NUM_CODES <= 4: a select of constants, no multiplier.)
  localparam [31:0] BASE1 = NPAIR;
  localparam [31:0] BASE2 = 2 * NPAIR;
  localparam [31:0] BASE3 = 3 * NPAIR;
  function [AW-1:0] f_code_base(input [CODEW-1:0] code);
    begin
      case ({
        {(2 - CODEW) {1'b0}}, code
      })
        2'd1: f_code_base = BASE1[AW-1:0];
        2'd2: f_code_base = BASE2[AW-1:0];
        2'd3: f_code_base = BASE3[AW-1:0];
        default: f_code_base = {AW{1'b0}};
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Broadcast decode
  // ---------------------------------------------------------------------------------------------
  wire               ct_code_ok;
  wire               ct_is_row;
  wire [CTAB_AW-1:0] ct_row_idx;
  wire [    PAW-1:0] ct_wr_pair;
  wire [    CPC-1:0] ct_wr_lane;
  wire [     AW-1:0] ct_wr_addr;
  wire [     EW-1:0] ct_wr_entry;

  assign ct_code_ok = ({1'b0, ctab_wr_code} < CODES32[2:0]);
  assign ct_is_row = ctab_wr_valid && ct_code_ok && (ctab_wr_addr >= A_ROW_BASE) &&
      (ctab_wr_addr < A_ROW_END);
  assign ct_row_idx = ctab_wr_addr - A_ROW_BASE;
  assign ct_wr_pair = ct_row_idx[PAW+CPC-2:CPC-1];
  assign ct_wr_addr = f_code_base(ctab_wr_code[CODEW-1:0]) + {{(AW - PAW) {1'b0}}, ct_wr_pair};
  // The row index bits above the pair index are zero for an entry in range.
  wire ct_unused_idx;
  assign ct_unused_idx = ^ct_row_idx[CTAB_AW-1:PAW+CPC-1];

  assign ct_wr_entry = {
    ctab_wr_data[ENT_LAST_BIT],
    ctab_wr_data[ENT_VALID_BIT],
    ctab_wr_data[ENT_COL_LSB+:COLW],
    ctab_wr_data[ENT_SHIFT_LSB+:ZW]
  };

  generate
    if (CPC == 2) begin : g_lane2
      assign ct_wr_lane = {ct_row_idx[0], ~ct_row_idx[0]};
    end else begin : g_lane1
      assign ct_wr_lane = 1'b1;
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Reject checks. Stage 1 registers each row-major entry write; stage 2 looks the entry's
  // column up in the columns seen so far in its layer (a BC_MAX:1 select), sets the code's
  // reject flag on a repeat and records the column; the last entry of a layer, an entry of
  // another code than the previous one, and a header word 2 write start a new layer.
  // ---------------------------------------------------------------------------------------------
  localparam [31:0] BC32 = BC_MAX;
  reg                  ct_e_v_q;
  reg  [    CODEW-1:0] ct_e_code_q;
  reg  [     COLW-1:0] ct_e_col_q;
  reg                  ct_e_valid_q;
  reg                  ct_e_last_q;
  reg  [    CODEW-1:0] ct_e_prev_q;  // code of the previous entry
  reg                  ct_e_open_q;  // a layer of ct_e_prev_q is open
  reg  [   BC_MAX-1:0] ct_seen_q;
  reg  [NUM_CODES-1:0] ct_rej_q;
  wire                 ct_hdr2_wr;
  wire                 ct_e_same;
  wire                 ct_e_range;
  wire                 ct_e_dup;

  assign ct_hdr2_wr = ctab_wr_valid && ct_code_ok && (ctab_wr_addr == A_HDR2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_e_v_q <= 1'b0;
    end else begin
      ct_e_v_q <= ct_is_row;
    end
  end

  always @(posedge clk) begin
    if (ct_is_row) begin
      ct_e_code_q  <= ctab_wr_code[CODEW-1:0];
      ct_e_col_q   <= ctab_wr_data[ENT_COL_LSB+:COLW];
      ct_e_valid_q <= ctab_wr_data[ENT_VALID_BIT];
      ct_e_last_q  <= ctab_wr_data[ENT_LAST_BIT];
    end
  end

  // The column field holds values up to 2^COLW - 1; one at or above BC_MAX is out of range.
  assign ct_e_range = ({{(32 - COLW) {1'b0}}, ct_e_col_q} < BC32);
  assign ct_e_same  = ct_e_open_q && (ct_e_code_q == ct_e_prev_q);
  assign ct_e_dup   = ct_e_v_q && ct_e_valid_q && ct_e_same && ct_e_range && ct_seen_q[ct_e_col_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_e_open_q <= 1'b0;
      ct_e_prev_q <= {CODEW{1'b0}};
      ct_seen_q   <= {BC_MAX{1'b0}};
    end else if (ct_hdr2_wr) begin
      ct_e_open_q <= 1'b0;
      ct_seen_q   <= {BC_MAX{1'b0}};
    end else if (ct_e_v_q) begin
      ct_e_prev_q <= ct_e_code_q;
      ct_e_open_q <= !ct_e_last_q;
      if (ct_e_last_q) begin
        ct_seen_q <= {BC_MAX{1'b0}};
      end else if (ct_e_valid_q && ct_e_range) begin
        ct_seen_q <= (ct_e_same ? ct_seen_q : {BC_MAX{1'b0}})
            | ({{(BC_MAX - 1) {1'b0}}, 1'b1} << ct_e_col_q);
      end else if (!ct_e_same) begin
        ct_seen_q <= {BC_MAX{1'b0}};
      end
    end
  end

  genvar r;
  generate
    for (r = 0; r < NUM_CODES; r = r + 1) begin : g_rej
      localparam [31:0] R32 = r;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_rej_q[r] <= 1'b0;
        end else if (ct_hdr2_wr && (ctab_wr_code == R32[1:0])) begin
          ct_rej_q[r] <= !f_ctab_nrow_ok(ctab_wr_data[11:0], CPC, CTAB_ROW_MAX);
        end else if (ct_e_v_q && (ct_e_code_q == R32[CODEW-1:0]) && ct_e_valid_q
                     && (ct_e_dup || !ct_e_range)) begin
          ct_rej_q[r] <= 1'b1;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Header flops per code
  // ---------------------------------------------------------------------------------------------
  reg [ 3:0] ct_z_log2_q[0:NUM_CODES-1];
  reg [ 7:0] ct_m_b_q   [0:NUM_CODES-1];
  reg [ 9:0] ct_n_b_q   [0:NUM_CODES-1];
  reg [ 9:0] ct_k_b_q   [0:NUM_CODES-1];
  reg [11:0] ct_n_row_q [0:NUM_CODES-1];

  genvar c;
  generate
    for (c = 0; c < NUM_CODES; c = c + 1) begin : g_hdr
      localparam [31:0] C32 = c;
      wire ct_hdr_wr;
      assign ct_hdr_wr = ctab_wr_valid && (ctab_wr_code == C32[1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_z_log2_q[c] <= 4'd0;
          ct_m_b_q[c]    <= 8'd0;
          ct_n_b_q[c]    <= 10'd0;
        end else if (ct_hdr_wr && ctab_wr_addr == A_HDR0) begin
          ct_z_log2_q[c] <= ctab_wr_data[3:0];
          ct_m_b_q[c]    <= ctab_wr_data[15:8];
          ct_n_b_q[c]    <= ctab_wr_data[25:16];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_k_b_q[c] <= 10'd0;
        end else if (ct_hdr_wr && ctab_wr_addr == A_HDR1) begin
          ct_k_b_q[c] <= ctab_wr_data[9:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_n_row_q[c] <= 12'd0;
        end else if (ct_hdr_wr && ctab_wr_addr == A_HDR2) begin
          ct_n_row_q[c] <= ctab_wr_data[11:0];
        end
      end

      assign hd_usable[c]       = (ct_n_b_q[c] != 10'd0) && !ct_rej_q[c];
      assign hd_reject[c]       = ct_rej_q[c];
      assign hd_z_log2[c*4+:4]  = ct_z_log2_q[c];
      assign hd_m_b[c*8+:8]     = ct_m_b_q[c];
      assign hd_k_b[c*10+:10]   = ct_k_b_q[c];
      assign hd_n_row[c*12+:12] = ct_n_row_q[c];
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Entry RAM per lane; the broadcast write has priority over the read
  // ---------------------------------------------------------------------------------------------
  wire [AW-1:0] ct_rd_addr;
  wire          ct_rd_go;

  assign rd_block   = ct_is_row;
  assign ct_rd_go   = rd_en && !ct_is_row;
  assign ct_rd_addr = f_code_base(rd_code) + {{(AW - PAW) {1'b0}}, rd_pair};

  genvar l;
  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_lane
      wire          ct_lane_we;
      wire [AW-1:0] ct_lane_addr;
      wire [EW-1:0] ct_lane_rdata;

      assign ct_lane_we   = ct_is_row && ct_wr_lane[l];
      assign ct_lane_addr = ct_is_row ? ct_wr_addr : ct_rd_addr;

      bnf_ram_1p #(
          .WIDTH(EW),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (ct_lane_we || ct_rd_go),
          .we   (ct_lane_we),
          .addr (ct_lane_addr),
          .wdata(ct_wr_entry),
          .rdata(ct_lane_rdata)
      );

      assign rd_last[l]           = ct_lane_rdata[EW-1];
      assign rd_valid[l]          = ct_lane_rdata[EW-2];
      assign rd_col[l*COLW+:COLW] = ct_lane_rdata[ZW+:COLW];
      assign rd_shift[l*ZW+:ZW]   = ct_lane_rdata[0+:ZW];
    end
  endgenerate

endmodule
