// bnf_qm_abort: abort by command id over the tag table.
//
// Function: the command id of every tag is held in flops (written at allocation). An abort
//   request (rg_abort_valid with cfg_abort_cid) compares it with every tag in parallel; the
//   lowest open tag with that id that is not already aborted is marked aborted and broadcast on
//   qm_abort_valid / qm_abort_tag. sts_abort_found tells whether the last request found a tag;
//   sts_abort_busy is high while a request is in the pipeline. A command that has already
//   reported all its pieces (or not yet been allocated) is not found. Member reads of the
//   rebuild engine (xr_member_vec) are never found by command id; the engine aborts them by tag
//   (xa_*), which enters at S2 in a cycle without a command-id request there, and is marked
//   and broadcast as any abort (sts_abort_found is not changed by it).
// Pipeline: S1 registers the NUM_TAGS 16-bit equality compares; S2 registers the lowest open,
//   unmarked match (priority encoder); S3 marks it, unless the piece tracker completes that tag
//   in the same cycle, and registers the broadcast. A new request may enter every cycle.
// Latency: qm_abort_valid three cycles after rg_abort_valid.
`include "bnf_assert.vh"

module bnf_qm_abort #(
    parameter integer NUM_TAGS = 64
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // abort request from the register file
    input  wire                        rg_abort_valid,
    input  wire [                15:0] cfg_abort_cid,
    output wire                        sts_abort_busy,
    output reg                         sts_abort_found,
    // command id written at allocation (also clears the tag's abort mark)
    input  wire                        tw_valid,
    input  wire [$clog2(NUM_TAGS)-1:0] tw_tag,
    input  wire [                15:0] tw_cid,
    // member reads of the rebuild engine and their abort by tag
    input  wire [        NUM_TAGS-1:0] xr_member_vec,
    input  wire                        xa_valid,
    output wire                        xa_ready,
    input  wire [$clog2(NUM_TAGS)-1:0] xa_tag,
    // open tags and the tag completing this cycle
    input  wire [        NUM_TAGS-1:0] pc_open,
    input  wire                        pc_done_valid,
    input  wire [$clog2(NUM_TAGS)-1:0] pc_done_tag,
    // abort marks and broadcast
    output wire [        NUM_TAGS-1:0] ab_aborted,
    output reg                         qm_abort_valid,
    output reg  [$clog2(NUM_TAGS)-1:0] qm_abort_tag
);

  localparam integer TAG_W = $clog2(NUM_TAGS);

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (1 << TAG_W) == NUM_TAGS)

  reg  [NUM_TAGS*16-1:0] ab_cid_q;
  reg  [   NUM_TAGS-1:0] ab_mark_q;
  reg                    ab_s1_vld_q;
  reg  [   NUM_TAGS-1:0] ab_s1_eq_q;
  reg  [   NUM_TAGS-1:0] ab_s1_eq_nxt;
  reg                    ab_s2_vld_q;
  reg                    ab_s2_hit_q;
  reg  [      TAG_W-1:0] ab_s2_tag_q;
  wire [   NUM_TAGS-1:0] ab_cand;
  wire [   NUM_TAGS-1:0] ab_cand_gnt;
  wire [      TAG_W-1:0] ab_cand_idx;
  wire                   ab_s3_mark;


  // Command ids: datapath flops written at allocation.
  always @(posedge clk) begin
    if (tw_valid) begin
      ab_cid_q[tw_tag*16+:16] <= tw_cid;
    end
  end

  // S1: parallel compare.
  always @* begin : p_loop1
    integer t;
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      ab_s1_eq_nxt[t] = (ab_cid_q[t*16+:16] == cfg_abort_cid);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_s1_vld_q <= 1'b0;
      ab_s1_eq_q  <= {NUM_TAGS{1'b0}};
    end else begin
      ab_s1_vld_q <= rg_abort_valid;
      if (rg_abort_valid) begin
        ab_s1_eq_q <= ab_s1_eq_nxt;
      end
    end
  end

  // S2: lowest open, unmarked match.
  assign ab_cand  = ab_s1_eq_q & pc_open & ~ab_mark_q & ~xr_member_vec;
  assign xa_ready = !ab_s1_vld_q;

  bnf_arb_prio #(
      .N(NUM_TAGS)
  ) u_pick (
      .req    (ab_cand),
      .gnt    (ab_cand_gnt),
      .gnt_idx(ab_cand_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_s2_vld_q <= 1'b0;
      ab_s2_hit_q <= 1'b0;
      ab_s2_tag_q <= {TAG_W{1'b0}};
    end else begin
      ab_s2_vld_q <= ab_s1_vld_q;
      ab_s2_hit_q <= (ab_s1_vld_q && (ab_cand_gnt != {NUM_TAGS{1'b0}})) ||
          (!ab_s1_vld_q && xa_valid && !ab_mark_q[xa_tag]);
      if (ab_s1_vld_q) begin
        ab_s2_tag_q <= ab_cand_idx;
      end else if (xa_valid) begin
        ab_s2_tag_q <= xa_tag;
      end
    end
  end

  // S3: the tag must still be open: it may have completed since S2.
  assign ab_s3_mark = ab_s2_hit_q && pc_open[ab_s2_tag_q] &&
      !(pc_done_valid && pc_done_tag == ab_s2_tag_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ab_mark_q       <= {NUM_TAGS{1'b0}};
      qm_abort_valid  <= 1'b0;
      qm_abort_tag    <= {TAG_W{1'b0}};
      sts_abort_found <= 1'b0;
    end else begin
      // A new allocation clears the tag's mark; a mark and an allocation of one tag never meet
      // (only open tags are marked).
      if (tw_valid) begin
        ab_mark_q[tw_tag] <= 1'b0;
      end
      if (ab_s3_mark) begin
        ab_mark_q[ab_s2_tag_q] <= 1'b1;
      end
      qm_abort_valid <= ab_s3_mark;
      if (ab_s3_mark) begin
        qm_abort_tag <= ab_s2_tag_q;
      end
      if (ab_s2_vld_q) begin
        sts_abort_found <= ab_s3_mark;
      end
    end
  end

  assign ab_aborted     = ab_mark_q;
  assign sts_abort_busy = rg_abort_valid || ab_s1_vld_q || ab_s2_vld_q;

endmodule
