// bnf_qm_ttab: tag table storage of the queue manager.
//
// Function: per tag, the fields written at allocation (tw_*): the completion fields (command
//   id, ring, slot, ring head after it, row, die) in one two-port RAM read by the completion
//   writer (cr_*), the host addresses in a second two-port RAM read by the DMA lookup (ds_tt_tag
//   every cycle, qm_tt_* one cycle later), and cw_start and the die index in flops for the
//   piece tracker and the lookup.
// Hazard: the DMA only looks up live tags and a write only goes to a tag just allocated, but
//   the lookup address is driven every cycle, so a lookup of the tag being written does not
//   read the RAM (same-address read and write are not allowed) and returns the written
//   addresses instead.
// Latency: lookup and completion reads return one cycle after the request.
`include "bnf_assert.vh"

module bnf_qm_ttab #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_AW      = 48
) (
    // clock and reset
    input  wire                                           clk,
    input  wire                                           rst_n,
    // write at allocation
    input  wire                                           tw_valid,
    input  wire [                   $clog2(NUM_TAGS)-1:0] tw_tag,
    input  wire [                                   15:0] tw_cid,
    input  wire [                                    1:0] tw_ring,
    input  wire [                                   15:0] tw_slot,
    input  wire [                                   15:0] tw_head,
    input  wire [                                   19:0] tw_row,
    input  wire [                                    7:0] tw_die,
    input  wire [                                    2:0] tw_cw_start,
    input  wire [                             AXI_AW-1:0] tw_daddr,
    input  wire [                             AXI_AW-1:0] tw_maddr,
    // DMA lookup
    input  wire [                   $clog2(NUM_TAGS)-1:0] ds_tt_tag,
    output wire [                             AXI_AW-1:0] qm_tt_daddr,
    output wire [                             AXI_AW-1:0] qm_tt_maddr,
    output reg  [                                    2:0] qm_tt_cw_start,
    output reg                                            qm_tt_aborted,
    input  wire [                           NUM_TAGS-1:0] ab_aborted,
    // completion writer read
    input  wire                                           cr_en,
    input  wire [                   $clog2(NUM_TAGS)-1:0] cr_tag,
    output wire [                                   15:0] cr_cid,
    output wire [                                    1:0] cr_ring,
    output wire [                                   15:0] cr_slot,
    output wire [                                   15:0] cr_head,
    output wire [                                   19:0] cr_row,
    output wire [                                    7:0] cr_die,
    // per-tag flops for the piece tracker
    output wire [                         NUM_TAGS*3-1:0] tt_cws_vec,
    output wire [NUM_TAGS*$clog2(NUM_CH*DIES_PER_CH)-1:0] tt_die_vec
);

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer INFO_W = 16 + 2 + 16 + 16 + 20 + 8;
  localparam integer ADDR_W = 2 * AXI_AW;

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_CH * DIES_PER_CH >= 2)

  // ---------------------------------------------------------------------------------------------
  // Completion fields
  // ---------------------------------------------------------------------------------------------
  wire [INFO_W-1:0] tt_info_rd;

  bnf_ram_2p #(
      .WIDTH(INFO_W),
      .DEPTH(NUM_TAGS)
  ) u_info (
      .clk    (clk),
      .wr_en  (tw_valid),
      .wr_addr(tw_tag),
      .wr_data({tw_cid, tw_ring, tw_slot, tw_head, tw_row, tw_die}),
      .rd_en  (cr_en),
      .rd_addr(cr_tag),
      .rd_data(tt_info_rd)
  );

  assign {cr_cid, cr_ring, cr_slot, cr_head, cr_row, cr_die} = tt_info_rd;

  // ---------------------------------------------------------------------------------------------
  // Host addresses for the DMA lookup
  // ---------------------------------------------------------------------------------------------
  wire              tt_lk_hit;
  wire              tt_lk_rd;
  wire [ADDR_W-1:0] tt_addr_rd;
  reg               tt_lk_fwd_q;
  reg  [ADDR_W-1:0] tt_lk_fwd_data_q;

  assign tt_lk_hit = tw_valid && (tw_tag == ds_tt_tag);
  assign tt_lk_rd  = !tt_lk_hit;

  bnf_ram_2p #(
      .WIDTH(ADDR_W),
      .DEPTH(NUM_TAGS)
  ) u_addr (
      .clk    (clk),
      .wr_en  (tw_valid),
      .wr_addr(tw_tag),
      .wr_data({tw_daddr, tw_maddr}),
      .rd_en  (tt_lk_rd),
      .rd_addr(ds_tt_tag),
      .rd_data(tt_addr_rd)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_lk_fwd_q <= 1'b0;
    end else begin
      tt_lk_fwd_q <= tt_lk_hit;
    end
  end

  always @(posedge clk) begin
    if (tt_lk_hit) begin
      tt_lk_fwd_data_q <= {tw_daddr, tw_maddr};
    end
  end

  assign {qm_tt_daddr, qm_tt_maddr} = tt_lk_fwd_q ? tt_lk_fwd_data_q : tt_addr_rd;

  // ---------------------------------------------------------------------------------------------
  // Per-tag flops: cw_start and die
  // ---------------------------------------------------------------------------------------------
  reg [NUM_TAGS*3-1:0] tt_cws_q;
  reg [NUM_TAGS*DIE_W-1:0] tt_die_q;

  always @(posedge clk) begin
    if (tw_valid) begin
      tt_cws_q[tw_tag*3+:3]         <= tw_cw_start;
      tt_die_q[tw_tag*DIE_W+:DIE_W] <= tw_die[DIE_W-1:0];
    end
  end

  // Lookup pipeline registers, loaded every cycle (the lookup runs every cycle).
  always @(posedge clk) begin
    qm_tt_cw_start <= tt_cws_q[ds_tt_tag*3+:3];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qm_tt_aborted <= 1'b0;
    end else begin
      qm_tt_aborted <= ab_aborted[ds_tt_tag];
    end
  end

  assign tt_cws_vec = tt_cws_q;
  assign tt_die_vec = tt_die_q;

endmodule
