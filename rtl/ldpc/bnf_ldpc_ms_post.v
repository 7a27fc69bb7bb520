// bnf_ldpc_ms_post: posterior banks of the two codeword contexts, with the S1 read stage.
//
// Function: 2 x CPC bnf_ram_2p banks (context x lane), BC_MAX / CPC words of Z_MAX 8-bit
//   posteriors; block column j sits in lane j mod CPC at address j / CPC. Read port: the decode
//   read of stage I1 (i1_*) or the write-back read (wb_*); write port: the decode write of stage
//   W3 (w3_*) or the LLR load (ld_*). A context is in one state at a time, so the two users of a
//   port never address one bank in the same cycle (checker).
// S1: the pair issued at I1 (s1 with i1_go) takes each lane's bank data, or the W3 write data of
//   the lane when i1_fwd marked it for forwarding; the result is registered as p_s2 (no path
//   from a RAM read into the rotator).
// Write-back read: wb_rd_en in cycle t gives wb_data in t + 2 (registered).
// Latency: I1 read in t, p_s2 valid in t + 2.
`include "bnf_assert.vh"

module bnf_ldpc_ms_post #(
    parameter integer Z_MAX  = 128,
    parameter integer BC_MAX = 144,
    parameter integer CPC    = 2
) (
    // clock and reset
    input  wire                                clk,
    input  wire                                rst_n,
    // I1 decode read
    input  wire [                     CPC-1:0] i1_rd_en,
    input  wire                                i1_ctx,
    input  wire [CPC*$clog2(BC_MAX / CPC)-1:0] i1_rd_addr,
    input  wire                                i1_go,
    input  wire [                     CPC-1:0] i1_fwd,
    // S2 posteriors of the issued pair, per lane
    output wire [             CPC*Z_MAX*8-1:0] p_s2,
    // W3 decode write
    input  wire [                     CPC-1:0] w3_wr_en,
    input  wire                                w3_ctx,
    input  wire [CPC*$clog2(BC_MAX / CPC)-1:0] w3_addr,
    input  wire [             CPC*Z_MAX*8-1:0] w3_data,
    // LLR load write
    input  wire                                ld_en,
    input  wire                                ld_ctx,
    input  wire                                ld_lane,
    input  wire [    $clog2(BC_MAX / CPC)-1:0] ld_addr,
    input  wire [                 Z_MAX*8-1:0] ld_data,
    // write-back read
    input  wire                                wb_rd_en,
    input  wire                                wb_ctx,
    input  wire                                wb_lane,
    input  wire [    $clog2(BC_MAX / CPC)-1:0] wb_addr,
    output wire [                 Z_MAX*8-1:0] wb_data
);

  localparam integer BANK_D = BC_MAX / CPC;
  localparam integer BAW = $clog2(BANK_D);
  localparam integer PW = Z_MAX * 8;
  localparam integer NB = 2 * CPC;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_bc, BC_MAX % CPC == 0)

  reg  [   CPC-1:0] po_s1_fwd_q;
  reg               po_s1_ctx_q;
  reg               po_s1_v_q;
  reg  [CPC*PW-1:0] po_p_s2_q;
  reg               po_wb_v_q;
  reg               po_wb_ctx_q;
  reg               po_wb_lane_q;
  reg  [    PW-1:0] po_wb_data_q;
  wire [    PW-1:0] po_rd_data   [0:NB-1];

  // ---------------------------------------------------------------------------------------------
  // Banks: bank b is context b / CPC, lane b % CPC
  // ---------------------------------------------------------------------------------------------
  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_bank
      localparam [31:0] BC32 = b / CPC;
      localparam [31:0] BL32 = b % CPC;
      localparam integer BL = b % CPC;
      wire           po_dec_rd;
      wire           po_wb_rd;
      wire           po_dec_wr;
      wire           po_ld_wr;
      wire [BAW-1:0] po_rd_addr;
      wire [BAW-1:0] po_wr_addr;
      wire [ PW-1:0] po_wr_data;

      assign po_dec_rd  = i1_rd_en[BL] && (i1_ctx == BC32[0]);
      assign po_wb_rd   = wb_rd_en && (wb_ctx == BC32[0]) && (wb_lane == BL32[0]);
      assign po_dec_wr  = w3_wr_en[BL] && (w3_ctx == BC32[0]);
      assign po_ld_wr   = ld_en && (ld_ctx == BC32[0]) && (ld_lane == BL32[0]);
      assign po_rd_addr = po_dec_rd ? i1_rd_addr[BL*BAW+:BAW] : wb_addr;
      assign po_wr_addr = po_dec_wr ? w3_addr[BL*BAW+:BAW] : ld_addr;
      assign po_wr_data = po_dec_wr ? w3_data[BL*PW+:PW] : ld_data;

      bnf_ram_2p #(
          .WIDTH(PW),
          .DEPTH(BANK_D)
      ) u_ram (
          .clk    (clk),
          .wr_en  (po_dec_wr || po_ld_wr),
          .wr_addr(po_wr_addr),
          .wr_data(po_wr_data),
          .rd_en  (po_dec_rd || po_wb_rd),
          .rd_addr(po_rd_addr),
          .rd_data(po_rd_data[b])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // S1: bank data or forwarded W3 data, registered for S2
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      po_s1_v_q <= 1'b0;
    end else begin
      po_s1_v_q <= i1_go;
    end
  end

  always @(posedge clk) begin
    if (i1_go) begin
      po_s1_ctx_q <= i1_ctx;
      po_s1_fwd_q <= i1_fwd;
    end
  end

  genvar l;
  generate
    for (l = 0; l < CPC; l = l + 1) begin : g_s1
      wire [PW-1:0] po_bank_l;
      if (CPC > 1) begin : g_sel2
        localparam [31:0] L32 = l;
        assign po_bank_l = po_rd_data[{po_s1_ctx_q, L32[0]}];
      end else begin : g_sel1
        assign po_bank_l = po_rd_data[po_s1_ctx_q];
      end

      always @(posedge clk) begin
        if (po_s1_v_q) begin
          po_p_s2_q[l*PW+:PW] <= po_s1_fwd_q[l] ? w3_data[l*PW+:PW] : po_bank_l;
        end
      end
    end
  endgenerate

  assign p_s2 = po_p_s2_q;

  // ---------------------------------------------------------------------------------------------
  // Write-back read data, registered
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      po_wb_v_q <= 1'b0;
    end else begin
      po_wb_v_q <= wb_rd_en;
    end
  end

  always @(posedge clk) begin
    if (wb_rd_en) begin
      po_wb_ctx_q  <= wb_ctx;
      po_wb_lane_q <= wb_lane;
    end
  end

  wire [PW-1:0] po_wb_bank;
  generate
    if (CPC > 1) begin : g_wb2
      assign po_wb_bank = po_rd_data[{po_wb_ctx_q, po_wb_lane_q}];
    end else begin : g_wb1
      wire po_unused_lane;
      assign po_unused_lane = po_wb_lane_q;
      assign po_wb_bank = po_rd_data[po_wb_ctx_q];
    end
  endgenerate

  always @(posedge clk) begin
    if (po_wb_v_q) begin
      po_wb_data_q <= po_wb_bank;
    end
  end

  assign wb_data = po_wb_data_q;

endmodule
