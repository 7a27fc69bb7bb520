// bnf_rlt_sweep: sweep controller of the read-level tracking (specification: "Read-level
// tracking", section "Sweep command").
//
// Function: one collection register per channel takes the ones counts of the channel's sweep
//   reads in order (cw_valid, count k at position k; cs_sw_start restarts it at 0). On the
//   channel's cs_sw_go (its n reads have ended) the collection, with n, the tie rule of this
//   moment, the die, block group, apply flag and tag, waits for a round-robin arbiter that feeds
//   the one bnf_rlt_valley. One valley result at a time then goes through: the 32-byte result
//   area to the DMA's result writer (rs_*, which looks up the address, skips an address of 0 or
//   an aborted tag and reports), then, unless the writer found the tag aborted, the apply {1,
//   idx} to the die's and block group's table entry (sw_wr_*, when apply is set and the valley
//   found one), then the result to the channel (sw_res_*: status and completion word 1).
// Latency: go to valley input 1 to NUM_CH cycles (arbiter, input register), valley 5 cycles,
//   the result-area write as the AXI side allows, apply and result 2 cycles after its end.
// Handshakes: cs_sw_start, cs_sw_go, cw_valid are pulses, always taken (a channel has one sweep
//   collecting at a time, and it waits for its result before another can start); rs valid/ready
//   with rs_done a pulse; sw_wr_valid and sw_res_valid are one-hot pulses.
// Timing: the arbiter's 8:1 select of the collections goes into the input register; the result
//   area and word 1 are built from registers of the output stage.
`include "bnf_assert.vh"

module bnf_rlt_sweep #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer CNT_W       = 15
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // configuration: tie rule, taken at each sweep's go
    input  wire                                                            cfg_rlt_tie_hi,
    // per channel: collection start, go with the sweep's fields (from the channel sequencer)
    input  wire [                                              NUM_CH-1:0] cs_sw_start,
    input  wire [                                              NUM_CH-1:0] cs_sw_go,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_sw_ce,
    input  wire [                                            NUM_CH*4-1:0] cs_sw_grp,
    input  wire [                                            NUM_CH*4-1:0] cs_sw_n,
    input  wire [                                              NUM_CH-1:0] cs_sw_apply,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] cs_sw_tag,
    // per channel: a sweep read's codeword report with its ones count (from the PHY adapter)
    input  wire [                                              NUM_CH-1:0] cw_valid,
    input  wire [                                        NUM_CH*CNT_W-1:0] cw_ones,
    // result to the channel sequencer (one-hot valid, shared fields)
    output wire [                                              NUM_CH-1:0] sw_res_valid,
    output wire [                                                     7:0] sw_res_status,
    output wire [                                                    31:0] sw_res_w1,
    // apply to the channel's tracked-offset table (one-hot valid, shared fields)
    output wire [                                              NUM_CH-1:0] sw_wr_valid,
    output wire [       ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sw_wr_ce,
    output wire [                                                     3:0] sw_wr_grp,
    output wire [                                                     2:0] sw_wr_idx,
    // result area through the DMA's result writer
    output wire                                                            rs_valid,
    input  wire                                                            rs_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] rs_tag,
    output wire [                                                   255:0] rs_data,
    input  wire                                                            rs_done_valid,
    input  wire [                                                     7:0] rs_done_status
);

  `include "bnf_defs.vh"

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer CH_W = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  // per-channel fields held from go to the result: ce, group, n, apply, tie rule, tag
  localparam integer MT_W = CE_W + 4 + 4 + 1 + 1 + TAG_W;
  localparam [2:0] PS_IDLE = 3'd0;  // waiting for a valley result
  localparam [2:0] PS_RS = 3'd1;  // result area offered to the DMA
  localparam [2:0] PS_WAIT = 3'd2;  // waiting for the DMA's report
  localparam [2:0] PS_APPLY = 3'd3;  // table write and result

  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 2 && (1 << CH_W) == NUM_CH)
  `BNF_ELAB_CHECK(g_chk_cnt, CNT_W >= 5 && CNT_W <= 15)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  // ---------------------------------------------------------------- collections
  reg  [NUM_CH*8*CNT_W-1:0] cl_cnt_q;
  reg  [      NUM_CH*4-1:0] cl_k_q;
  reg  [        NUM_CH-1:0] cl_go_q;
  reg  [   NUM_CH*MT_W-1:0] cl_mt_q;
  wire [        NUM_CH-1:0] ar_gnt;
  wire [          CH_W-1:0] ar_idx;
  wire                      ar_take;

  genvar gc;
  genvar gk;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_cl
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cl_k_q[gc*4+:4] <= 4'd0;
          cl_go_q[gc]     <= 1'b0;
        end else begin
          if (cs_sw_start[gc]) begin
            cl_k_q[gc*4+:4] <= 4'd0;
          end else if (cw_valid[gc] && (cl_k_q[gc*4+:4] != 4'd8)) begin
            cl_k_q[gc*4+:4] <= cl_k_q[gc*4+:4] + 4'd1;
          end
          if (cs_sw_go[gc]) begin
            cl_go_q[gc] <= 1'b1;
          end else if (ar_take && ar_gnt[gc]) begin
            cl_go_q[gc] <= 1'b0;
          end
        end
      end

      for (gk = 0; gk < 8; gk = gk + 1) begin : g_k
        always @(posedge clk) begin
          if (cw_valid[gc] && !cs_sw_start[gc] && (cl_k_q[gc*4+:4] == gk)) begin
            cl_cnt_q[(gc*8+gk)*CNT_W+:CNT_W] <= cw_ones[gc*CNT_W+:CNT_W];
          end
        end
      end

      always @(posedge clk) begin
        if (cs_sw_go[gc]) begin
          cl_mt_q[gc*MT_W+:MT_W] <= {
            cs_sw_ce[gc*CE_W+:CE_W],
            cs_sw_grp[gc*4+:4],
            cs_sw_n[gc*4+:4],
            cs_sw_apply[gc],
            cfg_rlt_tie_hi,
            cs_sw_tag[gc*TAG_W+:TAG_W]
          };
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------- arbiter, valley input
  reg                vi_vld_q;
  reg  [8*CNT_W-1:0] vi_cnt_q;
  reg  [        3:0] vi_num_q;
  reg                vi_tie_q;
  reg  [   CH_W-1:0] vi_ch_q;
  wire               vl_in_ready;
  wire [   MT_W-1:0] ar_mt;

  assign ar_take = (|cl_go_q) && (!vi_vld_q || vl_in_ready);
  assign ar_mt   = cl_mt_q[ar_idx*MT_W+:MT_W];

  bnf_arb_rr #(
      .N(NUM_CH)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cl_go_q),
      .gnt    (ar_gnt),
      .gnt_idx(ar_idx),
      .adv    (ar_take)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vi_vld_q <= 1'b0;
    end else if (ar_take) begin
      vi_vld_q <= 1'b1;
    end else if (vl_in_ready) begin
      vi_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      vi_cnt_q <= cl_cnt_q[ar_idx*8*CNT_W+:8*CNT_W];
      vi_num_q <= ar_mt[TAG_W+2+:4];
      vi_tie_q <= ar_mt[TAG_W];
      vi_ch_q  <= ar_idx;
    end
  end

  // ---------------------------------------------------------------- valley search
  wire               vl_out_valid;
  wire               vl_out_ready;
  wire               vl_out_none;
  wire [        2:0] vl_out_idx;
  wire [  CNT_W-1:0] vl_out_diff;
  wire [8*CNT_W-1:0] vl_out_cnt;
  wire [        3:0] vl_out_num;
  wire [   CH_W-1:0] vl_out_tag;

  bnf_rlt_valley #(
      .CNT_W(CNT_W),
      .TAG_W(CH_W)
  ) u_valley (
      .clk         (clk),
      .rst_n       (rst_n),
      .vl_in_valid (vi_vld_q),
      .vl_in_ready (vl_in_ready),
      .vl_in_cnt   (vi_cnt_q),
      .vl_in_num   (vi_num_q),
      .vl_in_tie_hi(vi_tie_q),
      .vl_in_tag   (vi_ch_q),
      .vl_out_valid(vl_out_valid),
      .vl_out_ready(vl_out_ready),
      .vl_out_none (vl_out_none),
      .vl_out_idx  (vl_out_idx),
      .vl_out_diff (vl_out_diff),
      .vl_out_cnt  (vl_out_cnt),
      .vl_out_num  (vl_out_num),
      .vl_out_tag  (vl_out_tag)
  );

  // ---------------------------------------------------------------- output stage
  reg  [      2:0] ps_state_q;
  reg  [ CH_W-1:0] ps_ch_q;
  reg              ps_none_q;
  reg  [      2:0] ps_idx_q;
  reg  [     15:0] ps_diff_q;
  reg  [    127:0] ps_cnt_q;  // c_0 .. c_7 as 16-bit values, zero at k >= n
  reg  [      3:0] ps_num_q;
  reg              ps_apply_q;  // apply set and a valley found
  reg  [ CE_W-1:0] ps_ce_q;
  reg  [      3:0] ps_grp_q;
  reg  [TAG_W-1:0] ps_tag_q;
  reg  [      7:0] ps_status_q;
  wire [ MT_W-1:0] ps_mt;
  wire             ps_take;
  wire             ps_ok;  // the result area went out or was not asked for: apply

  assign vl_out_ready = (ps_state_q == PS_IDLE);
  assign ps_take      = vl_out_valid && vl_out_ready;
  assign ps_mt        = cl_mt_q[vl_out_tag*MT_W+:MT_W];
  assign ps_ok        = (ps_status_q != ST_ABORTED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ps_state_q  <= PS_IDLE;
      ps_status_q <= ST_OK;
    end else begin
      case (ps_state_q)
        PS_IDLE: begin
          if (ps_take) begin
            ps_state_q <= PS_RS;
          end
        end
        PS_RS: begin
          if (rs_ready) begin
            ps_state_q <= PS_WAIT;
          end
        end
        PS_WAIT: begin
          if (rs_done_valid) begin
            ps_status_q <= rs_done_status;
            ps_state_q  <= PS_APPLY;
          end
        end
        default: ps_state_q <= PS_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin : p_capture
    integer k;
    if (ps_take) begin
      ps_ch_q    <= vl_out_tag;
      ps_none_q  <= vl_out_none;
      ps_idx_q   <= vl_out_idx;
      ps_diff_q  <= {{(16 - CNT_W) {1'b0}}, vl_out_diff};
      ps_num_q   <= vl_out_num;
      ps_apply_q <= ps_mt[TAG_W+1] && !vl_out_none;
      ps_ce_q    <= ps_mt[MT_W-1-:CE_W];
      ps_grp_q   <= ps_mt[TAG_W+6+:4];
      ps_tag_q   <= ps_mt[TAG_W-1:0];
      for (k = 0; k < 8; k = k + 1) begin
        ps_cnt_q[k*16+:16] <= ({1'b0, k[2:0]} < vl_out_num) ?
            {{(16 - CNT_W) {1'b0}}, vl_out_cnt[k*CNT_W+:CNT_W]} : 16'd0;
      end
    end
  end

  // Result area (32 bytes, little-endian): c_0 .. c_7, index, {applied, none}, n, 0, the
  // smallest difference, zero. The applied bit says what the sweep applies when its result
  // area is written (an aborted tag gets no result area and no apply).
  assign rs_valid = (ps_state_q == PS_RS);
  assign rs_tag = ps_tag_q;
  assign rs_data = {
    80'd0, ps_diff_q, 8'd0, 4'd0, ps_num_q, 6'd0, ps_apply_q, ps_none_q, 5'd0, ps_idx_q, ps_cnt_q
  };

  genvar gr;
  generate
    for (gr = 0; gr < NUM_CH; gr = gr + 1) begin : g_res
      assign sw_res_valid[gr] = (ps_state_q == PS_APPLY) && (ps_ch_q == gr[CH_W-1:0]);
      assign sw_wr_valid[gr]  = (ps_state_q == PS_APPLY) && (ps_ch_q == gr[CH_W-1:0]) &&
                                ps_apply_q && ps_ok;
    end
  endgenerate

  assign sw_res_status = ps_status_q;
  assign sw_res_w1 = {ps_diff_q, 4'd0, ps_num_q, 3'd0, ps_apply_q && ps_ok, ps_none_q, ps_idx_q};
  assign sw_wr_ce = ps_ce_q;
  assign sw_wr_grp = ps_grp_q;
  assign sw_wr_idx = ps_idx_q;

endmodule
