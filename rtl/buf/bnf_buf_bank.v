// bnf_buf_bank: one bank of the codeword buffer with its per-cycle arbiter.
//
// Function: each cycle grants one of the requesters that name this bank, by class: PHY adapter
//   reads and writes first (round robin), then the codec requesters (round robin), then the DMA
//   (round robin). Requester vectors are laid out [PHY | codec | DMA] for reads and for writes.
//   The winner's access is registered and drives a bnf_ram_1p in the next cycle; the read data
//   comes out one cycle later with the registered owner index and last flag.
// Latency: grant in cycle t, RAM access in t+1, ret_* valid in t+2.
// Hazards: the bank serves one access per cycle, so a read and a write of the same word never
//   meet in one cycle; a write granted in t is in the RAM before a read granted in t+1 reads it.
`include "bnf_assert.vh"
module bnf_buf_bank #(
    parameter integer NRD     = 15,
    parameter integer NWR     = 13,
    parameter integer NRD_PHY = 8,
    parameter integer NWR_PHY = 8,
    parameter integer W       = 128,
    parameter integer ADDR_W  = 13,
    parameter integer DEPTH   = 4608
) (
    // clock and reset
    input  wire                   clk,
    input  wire                   rst_n,
    // read requests that name this bank
    input  wire [        NRD-1:0] rd_req,
    input  wire [ NRD*ADDR_W-1:0] rd_addr,
    input  wire [        NRD-1:0] rd_last,
    output wire [        NRD-1:0] rd_gnt,
    // write requests that name this bank
    input  wire [        NWR-1:0] wr_req,
    input  wire [ NWR*ADDR_W-1:0] wr_addr,
    input  wire [      NWR*W-1:0] wr_data,
    output wire [        NWR-1:0] wr_gnt,
    // read return
    output wire                   ret_valid,
    output wire [$clog2(NRD)-1:0] ret_owner,
    output wire                   ret_last,
    output wire [          W-1:0] ret_data
);
  localparam integer NRD_COD = NRD - NRD_PHY - 1;
  localparam integer NWR_COD = NWR - NWR_PHY - 1;
  localparam integer NPHY = NRD_PHY + NWR_PHY;
  localparam integer NCOD = NRD_COD + NWR_COD;
  localparam integer NDMA = 2;
  localparam integer OW = $clog2(NRD);
  `BNF_ELAB_CHECK(g_chk_phy, NRD_PHY >= 1 && NWR_PHY >= 1)
  `BNF_ELAB_CHECK(g_chk_cod, NRD_COD >= 1 && NWR_COD >= 1)
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 2 && $clog2(DEPTH) == ADDR_W)

  // One-hot to index: bit b is the OR of the grant bits whose index has bit b set.
  function [OW-1:0] f_rd_index(input [NRD-1:0] onehot);
    integer r;
    integer b;
    reg [OW-1:0] idx;
    begin
      idx = {OW{1'b0}};
      for (b = 0; b < OW; b = b + 1) begin
        for (r = 0; r < NRD; r = r + 1) begin
          if (((r >> b) & 1) == 1) begin
            idx[b] = idx[b] | onehot[r];
          end
        end
      end
      f_rd_index = idx;
    end
  endfunction

  // Class request vectors: PHY = {writes, reads} of the channels, codec likewise, DMA =
  // {dh write, ds read}.
  wire [        NPHY-1:0] bk_phy_req;
  wire [        NCOD-1:0] bk_cod_req;
  wire [        NDMA-1:0] bk_dma_req;
  wire [        NPHY-1:0] bk_phy_gnt;
  wire [        NCOD-1:0] bk_cod_gnt;
  wire [        NDMA-1:0] bk_dma_gnt;
  wire [$clog2(NPHY)-1:0] bk_phy_idx;
  wire [$clog2(NCOD)-1:0] bk_cod_idx;
  wire [$clog2(NDMA)-1:0] bk_dma_idx;
  wire                    bk_phy_any;
  wire                    bk_cod_any;
  wire                    bk_dma_any;
  wire                    bk_sel_phy;
  wire                    bk_sel_cod;
  wire                    bk_sel_dma;
  wire [         NRD-1:0] bk_rd_gnt;
  wire [         NWR-1:0] bk_wr_gnt;
  wire                    bk_any;
  wire                    bk_is_wr;
  reg  [      ADDR_W-1:0] bk_addr_sel;
  reg  [           W-1:0] bk_data_sel;
  reg                     bk_last_sel;
  // Access register and read return pipeline
  reg                     bk_en_q;
  reg                     bk_we_q;
  reg  [      ADDR_W-1:0] bk_addr_q;
  reg  [           W-1:0] bk_wdata_q;
  reg  [          OW-1:0] bk_owner_q;
  reg                     bk_last_q;
  reg                     bk_ret_valid_q;
  reg  [          OW-1:0] bk_ret_owner_q;
  reg                     bk_ret_last_q;
  wire                    bk_rd_now;

  assign bk_phy_req = {wr_req[NWR_PHY-1:0], rd_req[NRD_PHY-1:0]};
  assign bk_cod_req = {wr_req[NWR-2:NWR_PHY], rd_req[NRD-2:NRD_PHY]};
  assign bk_dma_req = {wr_req[NWR-1], rd_req[NRD-1]};

  assign bk_phy_any = |bk_phy_req;
  assign bk_cod_any = |bk_cod_req;
  assign bk_dma_any = |bk_dma_req;
  assign bk_sel_phy = bk_phy_any;
  assign bk_sel_cod = !bk_phy_any && bk_cod_any;
  assign bk_sel_dma = !bk_phy_any && !bk_cod_any && bk_dma_any;

  bnf_arb_rr #(
      .N(NPHY)
  ) u_arb_phy (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bk_phy_req),
      .gnt    (bk_phy_gnt),
      .gnt_idx(bk_phy_idx),
      .adv    (bk_sel_phy)
  );

  bnf_arb_rr #(
      .N(NCOD)
  ) u_arb_cod (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bk_cod_req),
      .gnt    (bk_cod_gnt),
      .gnt_idx(bk_cod_idx),
      .adv    (bk_sel_cod)
  );

  bnf_arb_rr #(
      .N(NDMA)
  ) u_arb_dma (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (bk_dma_req),
      .gnt    (bk_dma_gnt),
      .gnt_idx(bk_dma_idx),
      .adv    (bk_sel_dma)
  );

  // Grants back in requester order; only the selected class grants.
  assign bk_rd_gnt = {
    bk_dma_gnt[0] && bk_sel_dma,
    bk_cod_gnt[NRD_COD-1:0] & {NRD_COD{bk_sel_cod}},
    bk_phy_gnt[NRD_PHY-1:0] & {NRD_PHY{bk_sel_phy}}
  };
  assign bk_wr_gnt = {
    bk_dma_gnt[1] && bk_sel_dma,
    bk_cod_gnt[NCOD-1:NRD_COD] & {NWR_COD{bk_sel_cod}},
    bk_phy_gnt[NPHY-1:NRD_PHY] & {NWR_PHY{bk_sel_phy}}
  };
  assign rd_gnt = bk_rd_gnt;
  assign wr_gnt = bk_wr_gnt;
  assign bk_any = bk_phy_any || bk_cod_any || bk_dma_any;
  assign bk_is_wr = |bk_wr_gnt;

  // Access selection: AND-OR multiplexers over the one-hot grants.
  integer r;
  always @* begin
    bk_addr_sel = {ADDR_W{1'b0}};
    bk_last_sel = 1'b0;
    for (r = 0; r < NRD; r = r + 1) begin
      bk_addr_sel = bk_addr_sel | (rd_addr[r*ADDR_W+:ADDR_W] & {ADDR_W{bk_rd_gnt[r]}});
      bk_last_sel = bk_last_sel | (rd_last[r] && bk_rd_gnt[r]);
    end
    for (r = 0; r < NWR; r = r + 1) begin
      bk_addr_sel = bk_addr_sel | (wr_addr[r*ADDR_W+:ADDR_W] & {ADDR_W{bk_wr_gnt[r]}});
    end
  end

  integer q;
  always @* begin
    bk_data_sel = {W{1'b0}};
    for (q = 0; q < NWR; q = q + 1) begin
      bk_data_sel = bk_data_sel | (wr_data[q*W+:W] & {W{bk_wr_gnt[q]}});
    end
  end

  // Access register: control reset, address and data with enables.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_en_q <= 1'b0;
      bk_we_q <= 1'b0;
    end else begin
      bk_en_q <= bk_any;
      bk_we_q <= bk_any && bk_is_wr;
    end
  end

  always @(posedge clk) begin
    if (bk_any) begin
      bk_addr_q  <= bk_addr_sel;
      bk_wdata_q <= bk_data_sel;
      bk_owner_q <= f_rd_index(bk_rd_gnt);
      bk_last_q  <= bk_last_sel;
    end
  end

  bnf_ram_1p #(
      .WIDTH(W),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .en   (bk_en_q),
      .we   (bk_we_q),
      .addr (bk_addr_q),
      .wdata(bk_wdata_q),
      .rdata(ret_data)
  );

  // Read return, aligned with the RAM output.
  assign bk_rd_now = bk_en_q && !bk_we_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bk_ret_valid_q <= 1'b0;
    end else begin
      bk_ret_valid_q <= bk_rd_now;
    end
  end

  always @(posedge clk) begin
    if (bk_rd_now) begin
      bk_ret_owner_q <= bk_owner_q;
      bk_ret_last_q  <= bk_last_q;
    end
  end

  // The arbiters' index outputs are not needed: the one-hot grants select.
  wire bk_unused;
  assign bk_unused = ^{bk_phy_idx, bk_cod_idx, bk_dma_idx};

  assign ret_valid = bk_ret_valid_q;
  assign ret_owner = bk_ret_owner_q;
  assign ret_last  = bk_ret_last_q;

endmodule
