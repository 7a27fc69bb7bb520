// bnf_ldpc_ctab: one consumer's column-major copy of the LDPC code table.
//
// Function: captures the code-table broadcast (the Codec page, "Code-table image"): headers of
//   every code in flops, column-major entries assembled into one RAM word per block column
//   (up to four circulants {valid, block row, shift}). Answers header lookups
//   (combinational) and column reads (synchronous). loaded[c] is set by a header 0 write that
//   passes the block structure part of the code-table rule (bnf_ctab_rule.vh) and cleared by
//   every other write to code c.
// Latency: column read data in the cycle after rd_en, held until the next rd_en. A broadcast
//   write reaches the RAM two cycles after it is broadcast; headers one cycle after.
// Handshakes: none; the broadcast has no ready. A read of the word being written in the same
//   cycle is dropped (the output keeps its previous word): only a code in use being rewritten
//   causes it, which the register file refuses.
// Storage: bnf_ram_2p, NUM_CODES * BC_MAX words of CIRC_MAX fields; the write port takes the
//   broadcast and the read port the consumer, so neither waits for the other.
`include "bnf_assert.vh"

module bnf_ldpc_ctab #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer NUM_CODES = 4,
    parameter integer AXI_DW    = 128
) (
    // clock and reset
    input  wire                               clk,
    input  wire                               rst_n,
    // code-table broadcast
    input  wire                               ctab_wr_valid,
    input  wire [                        1:0] ctab_wr_code,
    input  wire [                       12:0] ctab_wr_addr,
    input  wire [                       31:0] ctab_wr_data,
    // codes with a valid header
    output wire [              NUM_CODES-1:0] loaded,
    // header lookup (combinational)
    input  wire [                        1:0] hdr_code,
    output wire                               hdr_loaded,
    output wire [$clog2($clog2(Z_MAX)+1)-1:0] hdr_z_log2,
    output wire [       $clog2(BR_MAX+1)-1:0] hdr_m_b,
    output wire [       $clog2(BC_MAX+1)-1:0] hdr_n_b,
    output wire [       $clog2(BC_MAX+1)-1:0] hdr_k_b,
    // column read (data in the next cycle)
    input  wire                               rd_en,
    input  wire [                        1:0] rd_code,
    input  wire [         $clog2(BC_MAX)-1:0] rd_col,
    output wire [                        3:0] rd_circ_valid,
    output wire [       4*$clog2(BR_MAX)-1:0] rd_circ_row,
    output wire [        4*$clog2(Z_MAX)-1:0] rd_circ_shift
);

  `include "bnf_ctab_rule.vh"

  // Widths.
  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  localparam integer SH_W = LOG2_Z;
  localparam integer ROW_W = $clog2(BR_MAX);
  localparam integer MB_W = $clog2(BR_MAX + 1);
  localparam integer COL_W = $clog2(BC_MAX);
  localparam integer NB_W = $clog2(BC_MAX + 1);
  localparam integer CIRC_MAX = 4;
  localparam integer POS_W = 3;
  localparam integer FLD_W = 1 + ROW_W + SH_W;
  localparam integer CW_W = CIRC_MAX * FLD_W;
  localparam integer DEPTH = NUM_CODES * BC_MAX;
  localparam integer AW = $clog2(DEPTH);
  localparam integer CODE_W = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  localparam [POS_W-1:0] POS_FULL = CIRC_MAX[POS_W-1:0];
  localparam [AW-1:0] BC_MAX_AW = BC_MAX[AW-1:0];

  // Code-table image: word addresses and field positions (the Codec page, section
  // "Code-table image"). The image address is 13 bits: the boot-2ch image reaches word 4,735.
  localparam integer CTAB_AW = 13;
  localparam [CTAB_AW-1:0] ADDR_HDR0 = 13'd0;
  localparam [CTAB_AW-1:0] ADDR_HDR1 = 13'd1;
  localparam [CTAB_AW-1:0] COL_BASE = 13'd16;
  localparam integer COL_END = 16 + 4 * BC_MAX;  // first word after the column section
  localparam integer IMG_END = COL_END + 4 * BC_MAX + 2 * BR_MAX;  // first word after the image
  localparam integer H0_ZL_LSB = 0;  // [3:0] z_log2
  localparam integer H0_MB_LSB = 8;  // [15:8] m_b
  localparam integer H0_NB_LSB = 16;  // [25:16] n_b
  localparam integer H1_KB_LSB = 0;  // [9:0] k_b
  localparam integer H1_KB_W = 10;
  localparam integer H1_NCOL_LSB = 16;  // [27:16] n_col
  localparam integer NCOL_W = $clog2(4 * BC_MAX + 1);
  localparam integer CE_SHIFT_LSB = 0;  // [7:0] shift
  localparam integer CE_ROW_LSB = 8;  // [13:8] block row
  localparam integer CE_COL_LSB = 14;  // [23:14] block column
  localparam integer M_B_MIN = 4;  // the parity structure needs four block rows

  `BNF_ELAB_CHECK(g_chk_z_max, Z_MAX >= 2 && Z_MAX <= 256 && (1 << LOG2_Z) == Z_MAX)
  `BNF_ELAB_CHECK(g_chk_axi_dw, (1 << LOG2_W) == AXI_DW && Z_MAX <= AXI_DW)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_br_max, BR_MAX >= M_B_MIN && BR_MAX <= 64)
  `BNF_ELAB_CHECK(g_chk_bc_max, BC_MAX > BR_MAX && BC_MAX <= 1023)
  `BNF_ELAB_CHECK(g_chk_image, IMG_END <= (1 << CTAB_AW))

  // ---------------------------------------------------------------------------------------
  // Stage 1: registered broadcast.
  reg               ct_wr_valid_s1;
  reg [        1:0] ct_wr_code_s1;
  reg [CTAB_AW-1:0] ct_wr_addr_s1;
  reg [       31:0] ct_wr_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_wr_valid_s1 <= 1'b0;
    end else begin
      ct_wr_valid_s1 <= ctab_wr_valid;
    end
  end

  always @(posedge clk) begin
    if (ctab_wr_valid) begin
      ct_wr_code_s1 <= ctab_wr_code;
      ct_wr_addr_s1 <= ctab_wr_addr;
      ct_wr_data_s1 <= ctab_wr_data;
    end
  end

  // n_col of each code (header word 1), which bounds the column-major entries; code c in bits
  // c * NCOL_W upwards. Reset, as it decides which writes reach the RAM.
  reg  [NUM_CODES*NCOL_W-1:0] ct_ncol_q;

  // Decode of the registered write.
  wire                        ct_code_ok;
  wire [          CODE_W-1:0] ct_code;
  wire                        ct_is_hdr0;
  wire                        ct_is_hdr1;
  wire                        ct_is_entry;
  wire [                31:0] ct_ent_col_ext;
  wire [           COL_W-1:0] ct_ent_col;
  wire [           ROW_W-1:0] ct_ent_row;
  wire [            SH_W-1:0] ct_ent_shift;
  wire                        ct_ent_col_ok;
  wire [          NCOL_W-1:0] ct_ncol_cur;

  assign ct_code_ok = ({30'd0, ct_wr_code_s1} < NUM_CODES);
  assign ct_code = ct_wr_code_s1[CODE_W-1:0];
  assign ct_is_hdr0 = ct_wr_valid_s1 && ct_code_ok && (ct_wr_addr_s1 == ADDR_HDR0);
  assign ct_is_hdr1 = ct_wr_valid_s1 && ct_code_ok && (ct_wr_addr_s1 == ADDR_HDR1);
  assign ct_ent_col_ext = {22'd0, ct_wr_data_s1[CE_COL_LSB+:10]};
  assign ct_ent_col_ok = (ct_ent_col_ext < BC_MAX);
  assign ct_ent_col = ct_wr_data_s1[CE_COL_LSB+:COL_W];
  assign ct_ent_row = ct_wr_data_s1[CE_ROW_LSB+:ROW_W];
  assign ct_ent_shift = ct_wr_data_s1[CE_SHIFT_LSB+:SH_W];
  assign ct_ncol_cur = ct_ncol_q[ct_code*NCOL_W+:NCOL_W];
  // Only the n_col entries of word 1 are circulants; the rest of the section is zero padding.
  assign ct_is_entry    = ct_wr_valid_s1 && ct_code_ok && (ct_wr_addr_s1 >= COL_BASE) &&
      ({19'd0, ct_wr_addr_s1} < COL_END) && ct_ent_col_ok &&
      ({19'd0, ct_wr_addr_s1 - COL_BASE} < {{(32 - NCOL_W) {1'b0}}, ct_ncol_cur});

  // ---------------------------------------------------------------------------------------
  // Column assembly: the column being written, its last image address and fields so far.
  reg                ct_asm_valid_q;
  reg  [ CODE_W-1:0] ct_asm_code_q;
  reg  [  COL_W-1:0] ct_asm_col_q;
  reg  [CTAB_AW-1:0] ct_asm_addr_q;
  reg  [  POS_W-1:0] ct_asm_pos_q;
  reg  [   CW_W-1:0] ct_asm_word_q;
  wire               ct_asm_match;
  wire [  POS_W-1:0] ct_pos;
  wire [   CW_W-1:0] ct_base_word;
  reg  [   CW_W-1:0] ct_new_word;
  wire               ct_ram_we;
  wire [     AW-1:0] ct_ram_waddr;

  // An entry continues the column when it has the same code and block column and follows the
  // previous entry's image address; a fifth entry of a column (pos = CIRC_MAX) is dropped.
  assign ct_asm_match = ct_asm_valid_q && (ct_asm_code_q == ct_code) &&
      (ct_asm_col_q == ct_ent_col) && (ct_wr_addr_s1 == ct_asm_addr_q + 13'd1);
  assign ct_pos = ct_asm_match ? ct_asm_pos_q : {POS_W{1'b0}};
  assign ct_base_word = ct_asm_match ? ct_asm_word_q : {CW_W{1'b0}};

  integer f;
  always @* begin
    ct_new_word = ct_base_word;
    for (f = 0; f < CIRC_MAX; f = f + 1) begin
      if ({{(32 - POS_W) {1'b0}}, ct_pos} == f) begin
        ct_new_word[f*FLD_W+:FLD_W] = {1'b1, ct_ent_row, ct_ent_shift};
      end
    end
  end

  assign ct_ram_we = ct_is_entry && (ct_pos < POS_FULL);
  assign ct_ram_waddr = {{(AW - CODE_W) {1'b0}}, ct_code} * BC_MAX_AW +
      {{(AW - COL_W) {1'b0}}, ct_ent_col};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ct_asm_valid_q <= 1'b0;
    end else if (ct_wr_valid_s1) begin
      ct_asm_valid_q <= ct_is_entry;
    end
  end

  always @(posedge clk) begin
    if (ct_is_entry) begin
      ct_asm_code_q <= ct_code;
      ct_asm_col_q  <= ct_ent_col;
      ct_asm_addr_q <= ct_wr_addr_s1;
      ct_asm_pos_q  <= (ct_pos < POS_FULL) ? ct_pos + 3'd1 : ct_pos;
      ct_asm_word_q <= ct_new_word;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Headers per code and the loaded bits.
  reg [ZL_W-1:0] ct_zl_q[0:NUM_CODES-1];
  reg [MB_W-1:0] ct_mb_q[0:NUM_CODES-1];
  reg [NB_W-1:0] ct_nb_q[0:NUM_CODES-1];
  reg [NUM_CODES*NB_W-1:0] ct_kb_q;  // k_b of code c in bits c * NB_W upwards, reset
  reg [NUM_CODES-1:0] ct_loaded_q;
  wire [H1_KB_W-1:0] ct_h1_kb;
  wire [H1_KB_W-1:0] ct_kb_stored;
  wire ct_hdr_valid;

  assign ct_h1_kb = ct_wr_data_s1[H1_KB_LSB+:H1_KB_W];
  assign ct_kb_stored = {{(H1_KB_W - NB_W) {1'b0}}, ct_kb_q[ct_code*NB_W+:NB_W]};
  // The block structure part of the code-table rule, with the k_b of word 1. The register file
  // broadcasts a header that fails its whole rule with n_b = 0, which fails here too.
  assign ct_hdr_valid = f_ctab_geom_ok(
      ct_wr_data_s1[H0_ZL_LSB+:4],
      ct_wr_data_s1[H0_MB_LSB+:8],
      ct_wr_data_s1[H0_NB_LSB+:10],
      ct_kb_stored,
      LOG2_Z,
      LOG2_W,
      BR_MAX,
      BC_MAX
  );

  genvar c;
  generate
    for (c = 0; c < NUM_CODES; c = c + 1) begin : g_code
      wire ct_wr_this;
      assign ct_wr_this = ct_wr_valid_s1 && (ct_wr_code_s1 == c);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_loaded_q[c] <= 1'b0;
        end else if (ct_wr_this) begin
          ct_loaded_q[c] <= ct_is_hdr0 && ct_hdr_valid;
        end
      end

      always @(posedge clk) begin
        if (ct_wr_this && ct_is_hdr0) begin
          ct_zl_q[c] <= ct_wr_data_s1[H0_ZL_LSB+:ZL_W];
          ct_mb_q[c] <= ct_wr_data_s1[H0_MB_LSB+:MB_W];
          ct_nb_q[c] <= ct_wr_data_s1[H0_NB_LSB+:NB_W];
        end
      end

      // Header word 1 (k_b, n_col) gates the entry writes and the header check: reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ct_kb_q[c*NB_W+:NB_W]       <= {NB_W{1'b0}};
          ct_ncol_q[c*NCOL_W+:NCOL_W] <= {NCOL_W{1'b0}};
        end else if (ct_wr_this && ct_is_hdr1) begin
          ct_kb_q[c*NB_W+:NB_W]       <= ct_h1_kb[NB_W-1:0];
          ct_ncol_q[c*NCOL_W+:NCOL_W] <= ct_wr_data_s1[H1_NCOL_LSB+:NCOL_W];
        end
      end
    end
  endgenerate

  assign loaded = ct_loaded_q;

  // Header lookup.
  wire              ct_hdr_code_ok;
  wire [CODE_W-1:0] ct_hdr_code;

  assign ct_hdr_code_ok = ({30'd0, hdr_code} < NUM_CODES);
  assign ct_hdr_code    = hdr_code[CODE_W-1:0];
  assign hdr_loaded     = ct_hdr_code_ok && ct_loaded_q[ct_hdr_code];
  assign hdr_z_log2     = ct_zl_q[ct_hdr_code];
  assign hdr_m_b        = ct_mb_q[ct_hdr_code];
  assign hdr_n_b        = ct_nb_q[ct_hdr_code];
  assign hdr_k_b        = ct_kb_q[ct_hdr_code*NB_W+:NB_W];

  // ---------------------------------------------------------------------------------------
  // Column RAM.
  wire [  AW-1:0] ct_ram_raddr;
  wire            ct_ram_re;
  wire [CW_W-1:0] ct_ram_rdata;

  assign ct_ram_raddr = {{(AW - CODE_W) {1'b0}}, rd_code[CODE_W-1:0]} * BC_MAX_AW +
      {{(AW - COL_W) {1'b0}}, rd_col};
  // A read of the address written in the same cycle is not allowed by the RAM; it is dropped.
  assign ct_ram_re = rd_en && !(ct_ram_we && (ct_ram_waddr == ct_ram_raddr));

  bnf_ram_2p #(
      .WIDTH(CW_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ct_ram_we),
      .wr_addr(ct_ram_waddr),
      .wr_data(ct_new_word),
      .rd_en  (ct_ram_re),
      .rd_addr(ct_ram_raddr),
      .rd_data(ct_ram_rdata)
  );

  // Image bits without a meaning in the column-major view, and the upper bits of a code
  // index when NUM_CODES < 4 (such codes are never loaded).
  wire ct_bits_unused;
  assign ct_bits_unused = ^{ct_wr_data_s1[31:26], ct_h1_kb, rd_code};

  genvar t;
  generate
    for (t = 0; t < CIRC_MAX; t = t + 1) begin : g_field
      assign rd_circ_valid[t]            = ct_ram_rdata[t*FLD_W+FLD_W-1];
      assign rd_circ_row[t*ROW_W+:ROW_W] = ct_ram_rdata[t*FLD_W+SH_W+:ROW_W];
      assign rd_circ_shift[t*SH_W+:SH_W] = ct_ram_rdata[t*FLD_W+:SH_W];
    end
  endgenerate

endmodule
