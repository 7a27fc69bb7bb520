// bnf_dma_res: result-area writer of the DMA (read-level sweep results) and the merge of its
// writes with the slot-to-host half's onto the DMA's AXI write port.
//
// Function: per job from the sweep controller (rs_*: tag, 32 bytes): looks the tag up in the tag
//   table (tt_req until tt_gnt; qm_tt_daddr and qm_tt_aborted one cycle after the grant), and
//   with a nonzero address and no abort mark writes the 32 bytes as one INCR burst of
//   256 / AXI_DW beats (ID AXID_RLT_RES, full strobes) to it; then reports rs_done (a pulse):
//   OK (also with address 0: no result area), ABORTED (the mark was set, nothing written) or
//   HOST_WR_ERR (SLVERR or DECERR on the response). The address is 32-byte aligned (queue
//   manager validation), so the burst never crosses 4 KiB.
// Merge: the slot-to-host half's bursts pass straight through; a result burst takes the port in
//   a cycle without a slot-to-host AW, then holds slot-to-host AWs off, waits until their W
//   beats have passed, and sends its AW and W (so W follows AW on the port). B goes by ID:
//   AXID_RLT_RES here, every other ID to the slot-to-host half.
// Handshakes: rs valid/ready (ready only while idle); AXI valid/ready; rs_done a pulse.
// Latency: lookup 2 cycles after the job, then AW, W, B as the AXI side allows.
`include "bnf_assert.vh"

module bnf_dma_res #(
    parameter integer NUM_TAGS = 64,
    parameter integer AXI_DW   = 128,
    parameter integer AXI_AW   = 48
) (
    // clock and reset
    input  wire                        clk,
    input  wire                        rst_n,
    // result-area job from the sweep controller, and its end
    input  wire                        rs_valid,
    output wire                        rs_ready,
    input  wire [$clog2(NUM_TAGS)-1:0] rs_tag,
    input  wire [               255:0] rs_data,
    output wire                        rs_done_valid,
    output wire [                 7:0] rs_done_status,
    // tag-table lookup (lowest priority of the DMA's lookup users)
    output wire                        tt_req,
    input  wire                        tt_gnt,
    output wire [$clog2(NUM_TAGS)-1:0] tt_tag,
    input  wire [          AXI_AW-1:0] qm_tt_daddr,
    input  wire                        qm_tt_aborted,
    // slot-to-host half's AXI write requester
    input  wire                        s2h_aw_valid,
    output wire                        s2h_aw_ready,
    input  wire [                 3:0] s2h_aw_id,
    input  wire [          AXI_AW-1:0] s2h_aw_addr,
    input  wire [                 7:0] s2h_aw_len,
    input  wire                        s2h_w_valid,
    output wire                        s2h_w_ready,
    input  wire [          AXI_DW-1:0] s2h_w_data,
    input  wire [        AXI_DW/8-1:0] s2h_w_strb,
    input  wire                        s2h_w_last,
    output wire                        s2h_b_valid,
    input  wire                        s2h_b_ready,
    // the DMA's AXI write requester port
    output wire                        ds_aw_valid,
    input  wire                        ds_aw_ready,
    output wire [                 3:0] ds_aw_id,
    output wire [          AXI_AW-1:0] ds_aw_addr,
    output wire [                 7:0] ds_aw_len,
    output wire                        ds_w_valid,
    input  wire                        ds_w_ready,
    output wire [          AXI_DW-1:0] ds_w_data,
    output wire [        AXI_DW/8-1:0] ds_w_strb,
    output wire                        ds_w_last,
    input  wire                        ds_b_valid,
    output wire                        ds_b_ready,
    input  wire [                 3:0] ds_b_id,
    input  wire [                 1:0] ds_b_resp
);

  `include "bnf_defs.vh"

  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer NB = 256 / AXI_DW;  // beats of the 32-byte burst
  localparam integer NB_W = (NB > 1) ? $clog2(NB) : 1;
  localparam integer NB_M1 = NB - 1;
  localparam [NB_W-1:0] NB_LAST = NB_M1[NB_W-1:0];
  localparam [7:0] RS_LEN = NB_M1[7:0];
  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_LOOK = 3'd1;  // lookup requested
  localparam [2:0] RS_LRES = 3'd2;  // lookup answer in this cycle
  localparam [2:0] RS_AW = 3'd3;  // AW presented
  localparam [2:0] RS_W = 3'd4;  // W beats
  localparam [2:0] RS_B = 3'd5;  // waiting for the response
  localparam [2:0] RS_DONE = 3'd6;  // report

  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  reg  [       2:0] rs_state_q;
  reg  [ TAG_W-1:0] rs_tag_q;
  reg  [     255:0] rs_data_q;
  reg  [AXI_AW-1:0] rs_addr_q;
  reg  [  NB_W-1:0] rs_beat_q;
  reg  [       7:0] rs_status_q;
  wire              rs_aw_valid;
  wire              rs_aw_ready;
  wire              rs_w_valid;
  wire              rs_w_ready;
  wire              rs_w_last;
  wire              rs_b_hit;

  // ---------------------------------------------------------------- job state machine
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_state_q  <= RS_IDLE;
      rs_beat_q   <= {NB_W{1'b0}};
      rs_status_q <= ST_OK;
    end else begin
      case (rs_state_q)
        RS_IDLE: begin
          if (rs_valid) begin
            rs_state_q <= RS_LOOK;
          end
        end
        RS_LOOK: begin
          if (tt_gnt) begin
            rs_state_q <= RS_LRES;
          end
        end
        RS_LRES: begin
          if (qm_tt_aborted) begin
            rs_status_q <= ST_ABORTED;
            rs_state_q  <= RS_DONE;
          end else if (qm_tt_daddr == {AXI_AW{1'b0}}) begin
            rs_status_q <= ST_OK;
            rs_state_q  <= RS_DONE;
          end else begin
            rs_status_q <= ST_OK;
            rs_state_q  <= RS_AW;
          end
        end
        RS_AW: begin
          if (rs_aw_ready) begin
            rs_beat_q  <= {NB_W{1'b0}};
            rs_state_q <= RS_W;
          end
        end
        RS_W: begin
          if (rs_w_ready) begin
            rs_beat_q <= rs_beat_q + {{(NB_W - 1) {1'b0}}, 1'b1};
            if (rs_w_last) begin
              rs_state_q <= RS_B;
            end
          end
        end
        RS_B: begin
          if (rs_b_hit) begin
            if (ds_b_resp != AXI_RESP_OKAY) begin
              rs_status_q <= ST_HOST_WR_ERR;
            end
            rs_state_q <= RS_DONE;
          end
        end
        default: rs_state_q <= RS_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if ((rs_state_q == RS_IDLE) && rs_valid) begin
      rs_tag_q  <= rs_tag;
      rs_data_q <= rs_data;
    end
    if (rs_state_q == RS_LRES) begin
      rs_addr_q <= qm_tt_daddr;
    end
  end

  assign rs_ready       = (rs_state_q == RS_IDLE);
  assign rs_done_valid  = (rs_state_q == RS_DONE);
  assign rs_done_status = rs_status_q;
  assign tt_req         = (rs_state_q == RS_LOOK);
  assign tt_tag         = rs_tag_q;

  assign rs_aw_valid    = (rs_state_q == RS_AW);
  assign rs_w_valid     = (rs_state_q == RS_W);
  assign rs_w_last      = (rs_beat_q == NB_LAST);
  assign rs_b_hit       = (rs_state_q == RS_B) && ds_b_valid && (ds_b_id == AXID_RLT_RES);

  // ---------------------------------------------------------------- AW and W merge
  // The slot-to-host half's bursts pass straight through. A result burst takes the port when no
  // slot-to-host AW is presented (a presented AW is never changed) and keeps it (lock) until its
  // last W beat: from then on no slot-to-host AW is accepted, the result AW is presented once
  // every slot-to-host burst accepted before it has sent its W beats (the AXI master accepts a
  // requester's W beats only after their AW, so the count below never goes negative), and its
  // W beats follow. W thus follows AW order on the port without a FIFO in the W path.
  reg  [2:0] wo_cnt_q;  // slot-to-host bursts accepted on AW whose last W beat has not passed
  reg        res_lock_q;
  wire       aw_sel_res;
  wire       w_sel_res;
  wire       s2h_aw_fire;
  wire       s2h_wl_fire;

  assign aw_sel_res  = res_lock_q || ((rs_state_q == RS_AW) && !s2h_aw_valid);
  assign w_sel_res   = (rs_state_q == RS_W);
  assign s2h_aw_fire = s2h_aw_valid && s2h_aw_ready;
  assign s2h_wl_fire = s2h_w_valid && s2h_w_ready && s2h_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wo_cnt_q   <= 3'd0;
      res_lock_q <= 1'b0;
    end else begin
      if (s2h_aw_fire && !s2h_wl_fire) begin
        wo_cnt_q <= wo_cnt_q + 3'd1;
      end else if (!s2h_aw_fire && s2h_wl_fire) begin
        wo_cnt_q <= wo_cnt_q - 3'd1;
      end
      res_lock_q <= aw_sel_res && ((rs_state_q == RS_AW) ||
                                   ((rs_state_q == RS_W) && !(rs_w_ready && rs_w_last)));
    end
  end

  assign ds_aw_valid  = aw_sel_res ? (rs_aw_valid && (wo_cnt_q == 3'd0)) : s2h_aw_valid;
  assign ds_aw_id     = aw_sel_res ? AXID_RLT_RES : s2h_aw_id;
  assign ds_aw_addr   = aw_sel_res ? rs_addr_q : s2h_aw_addr;
  assign ds_aw_len    = aw_sel_res ? RS_LEN : s2h_aw_len;
  assign rs_aw_ready  = aw_sel_res && (wo_cnt_q == 3'd0) && ds_aw_ready;
  assign s2h_aw_ready = !aw_sel_res && ds_aw_ready;

  assign ds_w_valid   = w_sel_res ? rs_w_valid : s2h_w_valid;
  assign ds_w_data    = w_sel_res ? rs_data_q[rs_beat_q*AXI_DW+:AXI_DW] : s2h_w_data;
  assign ds_w_strb    = w_sel_res ? {(AXI_DW / 8) {1'b1}} : s2h_w_strb;
  assign ds_w_last    = w_sel_res ? rs_w_last : s2h_w_last;
  assign rs_w_ready   = w_sel_res && ds_w_ready;
  assign s2h_w_ready  = !w_sel_res && ds_w_ready;

  // ---------------------------------------------------------------- B by ID
  assign s2h_b_valid  = ds_b_valid && (ds_b_id != AXID_RLT_RES);
  assign ds_b_ready   = (ds_b_id == AXID_RLT_RES) ? (rs_state_q == RS_B) : s2h_b_ready;

endmodule
