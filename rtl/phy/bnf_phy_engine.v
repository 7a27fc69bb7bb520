// bnf_phy_engine: PHY-clock bus engine of the PHY adapter (specification: "PHY adapter").
//
// Function: executes micro-ops from the micro-op FIFO cycle by cycle on the PHY interface:
//   command and address strobes, data-in words from the write FIFO (or the byte in arg for a
//   sequencer data-in), data-out requests whose returned words land in a PHY-side landing FIFO,
//   waits, SYNC markers (pushed into the landing FIFO once no word is in flight) and CE control.
//   A micro-op for another die first spends one cycle with every CE high and one with the new
//   CE low; consecutive micro-ops of one die follow without a gap.
// Flow control: a data-out request is issued only while landing count + words in flight is
//   below the landing depth, so the landing FIFO can never overflow whatever the PHY latency;
//   a data-in cycle waits for the write FIFO. Either wait pulses en_pause (rate-limited).
// Latency: every PHY output is a flop; a micro-op at the FIFO head drives its first strobe two
//   cycles later (three after a CE change).
// Handshakes: uq_*, wq_* and lq_rd_* are FIFO heads (valid/ready).
`include "bnf_assert.vh"

module bnf_phy_engine #(
    parameter integer DIES_PER_CH = 4,
    parameter integer LAND_DEPTH  = 16
) (
    // PHY clock and its synchronized reset
    input  wire                                                      clk,
    input  wire                                                      rst_n,
    // micro-op FIFO (read side)
    input  wire                                                      uq_valid,
    output wire                                                      uq_ready,
    input  wire [                                               2:0] uq_type,
    input  wire [ ((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] uq_ce,
    input  wire [                                              15:0] uq_arg,
    input  wire                                                      uq_sink,
    // write data FIFO (read side)
    input  wire                                                      wq_valid,
    output wire                                                      wq_ready,
    input  wire [                                              15:0] wq_data,
    // landed words and markers {marker, ce, word} (read side of the landing FIFO)
    output wire                                                      lq_rd_valid,
    input  wire                                                      lq_rd_ready,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)+16:0] lq_rd_data,
    // PHY interface
    output wire                                                      phy_cle,
    output wire                                                      phy_ale,
    output wire                                                      phy_wen,
    output wire                                                      phy_ren,
    output wire [                                              15:0] phy_dout,
    input  wire [                                              15:0] phy_din,
    input  wire                                                      phy_din_valid,
    output wire [                                   DIES_PER_CH-1:0] phy_ce_n,
    // paused data cycle (pulse, at least PAUSE_GAP cycles apart)
    output wire                                                      en_pause,
    // state for the checker
    output wire                                                      en_exec,
    output wire                                                      en_uop_first,
    output wire [                              $clog2(LAND_DEPTH):0] en_inflight
);

  // Shared encodings: this module uses the micro-op types only.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer LW = CE_W + 17;  // landing entry: marker, ce, word
  localparam integer CW = $clog2(LAND_DEPTH) + 1;
  localparam [CW-1:0] LAND_FULL = LAND_DEPTH[CW-1:0];
  localparam [CW-1:0] CNT_ONE = 1;
  localparam [1:0] PAUSE_GAP = 2'd3;

  // Engine states
  localparam [1:0] EN_IDLE = 2'd0;  // fetch the next micro-op
  localparam [1:0] EN_CE_OFF = 2'd1;  // every CE high for one cycle before a die change
  localparam [1:0] EN_CE_SETUP = 2'd2;  // the new CE low for one cycle before its first strobe
  localparam [1:0] EN_EXEC = 2'd3;  // executing the current micro-op

  `BNF_ELAB_CHECK(g_chk_land, LAND_DEPTH >= 4 && (1 << (CW - 1)) == LAND_DEPTH)

  // ---------------------------------------------------------------- registers
  reg  [            1:0] en_state_q;
  reg  [            2:0] en_type_q;
  reg                    en_sink_q;
  reg  [           15:0] en_cnt_q;
  reg  [            7:0] en_byte_q;
  reg                    en_first_q;
  reg                    en_ce_on_q;
  reg  [       CE_W-1:0] en_ce_sel_q;
  reg  [         CW-1:0] en_inflight_q;
  reg                    en_cle_q;
  reg                    en_ale_q;
  reg                    en_wen_q;
  reg                    en_ren_q;
  reg  [           15:0] en_dout_q;
  reg  [DIES_PER_CH-1:0] en_ce_n_q;
  reg  [           15:0] en_din_q;
  reg                    en_din_vld_q;
  reg                    en_pause_q;
  reg  [            1:0] en_pause_gap_q;

  // ---------------------------------------------------------------- decisions
  wire                   en_same_die;
  wire                   en_is_din_slot;
  wire                   en_is_dout;
  wire                   en_is_sync;
  wire                   en_room;
  wire                   en_din_go;
  wire                   en_dout_go;
  wire                   en_mark_vld;
  wire                   en_sync_go;
  wire                   en_last;
  wire                   en_chain;
  wire                   en_fetch;
  wire                   en_load;
  wire                   en_pause_now;
  reg  [            1:0] en_state_nxt;
  reg                    en_ce_on_nxt;
  reg  [       CE_W-1:0] en_ce_sel_nxt;
  wire                   lq_wr_valid;
  wire                   lq_wr_ready;
  wire [         LW-1:0] lq_wr_data;
  wire [         CW-1:0] lq_count;

  assign en_same_die = en_ce_on_q && (uq_ce == en_ce_sel_q);
  assign en_is_din_slot = (en_type_q == UOP_DIN) && !en_sink_q;
  assign en_is_dout = (en_type_q == UOP_DOUT);
  assign en_is_sync = (en_type_q == UOP_SYNC);

  // Landing room: every word in flight has a landing entry reserved.
  assign en_room = ({1'b0, lq_count} + {1'b0, en_inflight_q}) < {1'b0, LAND_FULL};

  assign en_din_go = (en_state_q == EN_EXEC) && en_is_din_slot && (en_cnt_q != 16'd0) && wq_valid;
  assign en_dout_go = (en_state_q == EN_EXEC) && en_is_dout && (en_cnt_q != 16'd0) && en_room;
  // The marker is offered once no word is in flight and taken when the landing FIFO has room.
  assign en_mark_vld = (en_state_q == EN_EXEC) && en_is_sync && (en_inflight_q == {CW{1'b0}});
  assign en_sync_go = en_mark_vld && lq_wr_ready;

  // Last cycle of the current micro-op.
  reg en_last_r;
  always @* begin
    case (en_type_q)
      UOP_WAIT: en_last_r = (en_cnt_q <= 16'd1);
      UOP_DIN:  en_last_r = en_sink_q || (en_cnt_q == 16'd0) || (en_din_go && (en_cnt_q == 16'd1));
      UOP_DOUT: en_last_r = (en_cnt_q == 16'd0) || (en_dout_go && (en_cnt_q == 16'd1));
      UOP_SYNC: en_last_r = en_sync_go;
      default:  en_last_r = 1'b1;
    endcase
  end
  assign en_last = (en_state_q == EN_EXEC) && en_last_r;

  // Chain the next micro-op of the same die in the last cycle of the current one.
  assign en_chain = en_last && uq_valid && (uq_type != UOP_CE_OFF) && en_same_die;
  assign en_fetch = (en_state_q == EN_IDLE) && uq_valid && ((uq_type == UOP_CE_OFF) || en_same_die);
  assign en_load  = en_chain || (en_fetch && (uq_type != UOP_CE_OFF)) ||
                    ((en_state_q == EN_CE_SETUP) && uq_valid);
  assign uq_ready = en_chain || en_fetch || ((en_state_q == EN_CE_SETUP) && uq_valid);

  always @* begin
    en_state_nxt = en_state_q;
    case (en_state_q)
      EN_IDLE: begin
        if (uq_valid && (uq_type != UOP_CE_OFF)) begin
          if (en_same_die) begin
            en_state_nxt = EN_EXEC;
          end else if (en_ce_on_q) begin
            en_state_nxt = EN_CE_OFF;
          end else begin
            en_state_nxt = EN_CE_SETUP;
          end
        end
      end
      EN_CE_OFF:   en_state_nxt = EN_CE_SETUP;
      EN_CE_SETUP: en_state_nxt = uq_valid ? EN_EXEC : EN_CE_SETUP;
      default:     en_state_nxt = en_last ? (en_chain ? EN_EXEC : EN_IDLE) : EN_EXEC;
    endcase
  end

  // ---------------------------------------------------------------- control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_state_q  <= EN_IDLE;
      en_type_q   <= UOP_WAIT;
      en_sink_q   <= 1'b0;
      en_cnt_q    <= 16'd0;
      en_first_q  <= 1'b0;
      en_ce_on_q  <= 1'b0;
      en_ce_sel_q <= {CE_W{1'b0}};
    end else begin
      en_state_q <= en_state_nxt;
      if (en_load) begin
        en_type_q  <= uq_type;
        en_sink_q  <= uq_sink;
        en_cnt_q   <= uq_arg;
        en_first_q <= 1'b1;
      end else begin
        en_first_q <= 1'b0;
        if ((en_state_q == EN_EXEC) && ((en_type_q == UOP_WAIT) || en_din_go || en_dout_go) &&
            (en_cnt_q != 16'd0)) begin
          en_cnt_q <= en_cnt_q - 16'd1;
        end
      end
      en_ce_on_q  <= en_ce_on_nxt;
      en_ce_sel_q <= en_ce_sel_nxt;
    end
  end

  // CE: off on UOP_CE_OFF or before a die change, the new die's CE on in EN_CE_SETUP. The CE
  // output register takes the same next values, so CE changes one cycle before the strobes of
  // the new die's first micro-op (which come from EN_EXEC through the strobe registers).
  always @* begin
    en_ce_on_nxt  = en_ce_on_q;
    en_ce_sel_nxt = en_ce_sel_q;
    if ((en_fetch && (uq_type == UOP_CE_OFF)) ||
        ((en_state_q == EN_IDLE) && uq_valid && !en_same_die)) begin
      en_ce_on_nxt = 1'b0;
    end else if (en_state_q == EN_CE_SETUP) begin
      en_ce_on_nxt  = 1'b1;
      en_ce_sel_nxt = uq_ce;
    end
  end

  always @(posedge clk) begin
    if (en_load) begin
      en_byte_q <= uq_arg[7:0];
    end
  end

  // Words in flight: requested and not yet pushed into the landing FIFO.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_inflight_q <= {CW{1'b0}};
    end else begin
      case ({
        en_dout_go, en_din_vld_q
      })
        2'b10:   en_inflight_q <= en_inflight_q + CNT_ONE;
        2'b01:   en_inflight_q <= en_inflight_q - CNT_ONE;
        default: en_inflight_q <= en_inflight_q;
      endcase
    end
  end

  // ---------------------------------------------------------------- PHY outputs (flops)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_cle_q  <= 1'b0;
      en_ale_q  <= 1'b0;
      en_wen_q  <= 1'b0;
      en_ren_q  <= 1'b0;
      en_ce_n_q <= {DIES_PER_CH{1'b1}};
    end else begin
      en_cle_q  <= (en_state_q == EN_EXEC) && (en_type_q == UOP_CMD);
      en_ale_q  <= (en_state_q == EN_EXEC) && (en_type_q == UOP_ADDR);
      en_wen_q  <= ((en_state_q == EN_EXEC) && (en_type_q == UOP_DIN) && en_sink_q) || en_din_go;
      en_ren_q  <= en_dout_go;
      en_ce_n_q <= ~({{(DIES_PER_CH - 1) {1'b0}}, en_ce_on_nxt} << en_ce_sel_nxt);
    end
  end

  // Data out: the write FIFO word during a data-in, else the command, address or byte.
  always @(posedge clk) begin
    if (en_din_go) begin
      en_dout_q <= wq_data;
    end else if (en_state_q == EN_EXEC) begin
      en_dout_q <= {8'h00, en_byte_q};
    end
  end

  // PHY data in: registered before it lands.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_din_vld_q <= 1'b0;
    end else begin
      en_din_vld_q <= phy_din_valid;
    end
  end

  always @(posedge clk) begin
    if (phy_din_valid) begin
      en_din_q <= phy_din;
    end
  end

  // ---------------------------------------------------------------- landing FIFO
  // A data word and a marker never arrive together: a marker needs no word in flight, and a
  // registered word always has its request still counted in flight.
  assign lq_wr_valid = en_din_vld_q || en_mark_vld;
  assign lq_wr_data  = en_mark_vld ? {1'b1, en_ce_sel_q, 16'h0000} : {1'b0, en_ce_sel_q, en_din_q};

  bnf_fifo_sync #(
      .WIDTH(LW),
      .DEPTH(LAND_DEPTH)
  ) u_land_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(lq_wr_valid),
      .wr_ready(lq_wr_ready),
      .wr_data (lq_wr_data),
      .rd_valid(lq_rd_valid),
      .rd_ready(lq_rd_ready),
      .rd_data (lq_rd_data),
      .count   (lq_count)
  );

  // ---------------------------------------------------------------- pause report
  // A data cycle idles for lack of write data or landing room; one pulse per stretch, spaced.
  assign en_pause_now = (en_state_q == EN_EXEC) && (en_cnt_q != 16'd0) &&
                        ((en_is_din_slot && !wq_valid) || (en_is_dout && !en_room));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_pause_q     <= 1'b0;
      en_pause_gap_q <= 2'd0;
    end else begin
      en_pause_q <= en_pause_now && (en_pause_gap_q == 2'd0);
      if (en_pause_now && (en_pause_gap_q == 2'd0)) begin
        en_pause_gap_q <= PAUSE_GAP;
      end else if (en_pause_gap_q != 2'd0) begin
        en_pause_gap_q <= en_pause_gap_q - 2'd1;
      end
    end
  end

  // ---------------------------------------------------------------- outputs
  assign wq_ready     = en_din_go;
  assign phy_cle      = en_cle_q;
  assign phy_ale      = en_ale_q;
  assign phy_wen      = en_wen_q;
  assign phy_ren      = en_ren_q;
  assign phy_dout     = en_dout_q;
  assign phy_ce_n     = en_ce_n_q;
  assign en_pause     = en_pause_q;
  assign en_exec      = (en_state_q == EN_EXEC);
  assign en_uop_first = en_first_q;
  assign en_inflight  = en_inflight_q;

endmodule
