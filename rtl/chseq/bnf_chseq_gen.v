// bnf_chseq_gen: micro-op generator of the channel sequencer.
//
// Function: runs one segment at a time for the engine that owns the bus. sg_start copies the
//   owner's segment fields; then each cycle the micro-program table (bnf_chseq_gen_tab_arr,
//   bnf_chseq_gen_tab_ctl: a case on the registered segment and step) gives the step's action,
//   which is turned into one micro-op and written into the micro-op FIFO (cs_uop_*). Repeated
//   data steps emit one micro-op per codeword. Steps whose condition is false (offset part,
//   poll-mode 00h) are skipped. sg_end pulses with the owner's index after the last micro-op.
// Stalls: a full micro-op FIFO, a full route FIFO for a micro-op that returns something (SYNC,
//   DOUT to the sequencer, DIN of a codeword), and the program confirm step until the owner has
//   every CRC verdict (sg_crc_cnt == codeword count).
// Latency: sg_start to the first micro-op in the FIFO: one cycle; cs_uop_valid one cycle later.
// Handshakes: cs_uop valid/ready from the FIFO head; route pushes are writes into FIFOs whose
//   wr_ready is checked in the same cycle.
`include "bnf_assert.vh"

module bnf_chseq_gen #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer BUF_SLOTS   = 128,
    parameter integer NENG        = 8
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // segment start (owner fields, valid with sg_start)
    input  wire                                                     sg_start,
    input  wire [                                 $clog2(NENG)-1:0] sg_eng,
    input  wire [                                              3:0] sg_seg,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sg_ce,
    input  wire                                                     sg_ofs,
    input  wire                                                     sg_swp,
    input  wire                                                     sg_mpf,
    input  wire [                                              3:0] sg_ofs_idx,
    input  wire [                                             19:0] sg_row,
    input  wire [                                             15:0] sg_col,
    input  wire [                                              2:0] sg_cw_first,
    input  wire [                                              3:0] sg_cw_n,
    input  wire [                                              2:0] sg_slot_base,
    input  wire [                          8*$clog2(BUF_SLOTS)-1:0] sg_slots,
    input  wire [                             $clog2(NUM_TAGS)-1:0] sg_tag,
    input  wire [                                              1:0] sg_code,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] sg_rctx,
    input  wire                                                     sg_rctx_vld,
    input  wire [                                             15:0] sg_nwords,
    input  wire [                                              7:0] sg_faddr,
    input  wire [                                             31:0] sg_fdata,
    // generator state
    output wire                                                     sg_busy,
    output wire                                                     sg_end,
    output wire [                                 $clog2(NENG)-1:0] sg_end_eng,
    // owner's CRC verdicts (for the program confirm)
    input  wire [                                              3:0] sg_crc_cnt,
    input  wire                                                     sg_crc_bad,
    // route FIFOs (read returns, CRC verdicts)
    output wire                                                     rt_push,
    output wire                                                     rt_sync,
    output wire                                                     rt_data,
    output wire [                                              1:0] rt_cnt_m1,
    input  wire                                                     rt_ready,
    output wire                                                     rc_push,
    input  wire                                                     rc_ready,
    // configuration
    input  wire                                                     cfg_poll_mode,
    input  wire [                                              7:0] cfg_t_wb,
    input  wire [                                              7:0] cfg_t_whr,
    input  wire [                                              7:0] cfg_t_adl,
    input  wire [                                              7:0] cfg_t_ccs,
    input  wire [                                              7:0] cfg_t_rhw,
    input  wire [                                              7:0] cfg_t_rr,
    input  wire [                                             15:0] cfg_t_feat,
    input  wire [                                             15:0] cfg_t_rst,
    input  wire [                                             15:0] cfg_t_susp,
    input  wire [                                              7:0] cfg_opc_suspend,
    input  wire [                                              7:0] cfg_opc_resume,
    input  wire [                                              7:0] cfg_feat_read_offset,
    input  wire [                                            255:0] cfg_retry_set,
    input  wire [                                            255:0] cfg_rlt_set,
    // micro-ops to the PHY adapter
    output wire                                                     cs_uop_valid,
    input  wire                                                     cs_uop_ready,
    output wire [                                              2:0] cs_uop_type,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_uop_ce,
    output wire [                                             15:0] cs_uop_arg,
    output wire                                                     cs_uop_sink,
    output wire [                            $clog2(BUF_SLOTS)-1:0] cs_uop_slot,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_uop_tag,
    output wire [                                              2:0] cs_uop_cw,
    output wire [                                             19:0] cs_uop_row,
    output wire [                                              1:0] cs_uop_code,
    output wire [                            $clog2(BUF_SLOTS)-1:0] cs_uop_rctx,
    output wire                                                     cs_uop_rctx_vld,
    output wire                                                     cs_uop_sweep
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer EW = $clog2(NENG);
  // micro-op FIFO word: type, ce, arg, sink, slot, tag, cw, row, code, rctx, rctx_vld, sweep
  localparam integer UW = 3 + CE_W + 16 + 1 + SLOT_W + TAG_W + 3 + 20 + 2 + SLOT_W + 1 + 1;
  localparam integer UOP_DEPTH = 4;

  `BNF_ELAB_CHECK(g_chk_neng, NENG == 2 * DIES_PER_CH)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 2)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2)

  // First-plane form of a confirm byte of a multi-plane operation.
  function [7:0] f_mp_byte(input [7:0] b);
    begin
      case (b)
        NAND_READ1:  f_mp_byte = NAND_MP_READ;
        NAND_ERASE1: f_mp_byte = NAND_MP_ERASE;
        default:     f_mp_byte = b;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------- segment registers
  reg                        sg_busy_q;
  reg  [                3:0] sg_seg_q;
  reg  [                4:0] sg_step_q;
  reg  [                2:0] sg_cwi_q;
  reg  [             EW-1:0] sg_eng_q;
  // datapath copies of the owner's fields
  reg  [           CE_W-1:0] sg_ce_q;
  reg                        sg_ofs_q;
  reg                        sg_swp_q;  // a sweep's segment: sweep-list bytes, sweep data-out
  reg                        sg_mpf_q;  // multi-plane form of the segment
  reg  [                3:0] sg_ofs_idx_q;
  reg  [               19:0] sg_row_q;
  reg  [               15:0] sg_col_q;
  reg  [                2:0] sg_cw_first_q;
  reg  [                3:0] sg_cw_n_q;
  reg  [                2:0] sg_slot_base_q;
  reg  [       8*SLOT_W-1:0] sg_slots_q;
  reg  [          TAG_W-1:0] sg_tag_q;
  reg  [                1:0] sg_code_q;
  reg  [         SLOT_W-1:0] sg_rctx_q;
  reg                        sg_rctx_vld_q;
  reg  [               15:0] sg_nwords_q;
  reg  [                7:0] sg_faddr_q;
  reg  [               31:0] sg_fdata_q;
  reg                        sg_poll_q;

  // ---------------------------------------------------------------- table outputs
  reg  [                3:0] sg_act;
  reg  [                7:0] sg_par;
  reg  [                2:0] sg_cond;
  reg                        sg_last;

  wire                       ta_hit;
  wire [                3:0] ta_act;
  wire [                7:0] ta_par;
  wire [                2:0] ta_cond;
  wire                       ta_last;
  wire                       tc_hit;
  wire [                3:0] tc_act;
  wire [                7:0] tc_par;
  wire [                2:0] tc_cond;
  wire                       tc_last;

  // ---------------------------------------------------------------- step decode
  wire                       sg_cond_ok;
  wire                       sg_cwi_last;
  wire                       sg_repeat;
  wire                       sg_need_rt;
  wire                       sg_need_rc;
  wire                       sg_confirm_wait;
  wire                       sg_can_emit;
  wire                       sg_emit;
  wire                       sg_skip;
  wire                       sg_advance;
  wire                       sg_step_done;
  wire                       sg_seg_done;
  reg  [                2:0] sg_u_type;
  reg  [               15:0] sg_u_arg;
  reg                        sg_u_sink;
  wire [                2:0] sg_slot_idx;
  wire [         SLOT_W-1:0] sg_u_slot;
  wire [                2:0] sg_u_cw;
  wire [               31:0] sg_ofs_bytes;
  wire                       fifo_wr_ready;
  wire [             UW-1:0] fifo_wr_data;
  wire [             UW-1:0] fifo_rd_data;
  wire [$clog2(UOP_DEPTH):0] fifo_count;

  // ---------------------------------------------------------------- micro-program table
  // One row per (segment, step): action, parameter (command byte, address or timer select,
  // byte index), condition, last step of the segment; one table per segment family.
  bnf_chseq_gen_tab_arr u_tab_arr (
      .tb_seg (sg_seg_q),
      .tb_step(sg_step_q),
      .tb_hit (ta_hit),
      .tb_act (ta_act),
      .tb_par (ta_par),
      .tb_cond(ta_cond),
      .tb_last(ta_last)
  );

  bnf_chseq_gen_tab_ctl u_tab_ctl (
      .tb_seg (sg_seg_q),
      .tb_step(sg_step_q),
      .tb_hit (tc_hit),
      .tb_act (tc_act),
      .tb_par (tc_par),
      .tb_cond(tc_cond),
      .tb_last(tc_last)
  );

  always @* begin
    if (ta_hit) begin
      sg_act  = ta_act;
      sg_par  = ta_par;
      sg_cond = ta_cond;
      sg_last = ta_last;
    end else begin
      sg_act  = tc_act;
      sg_par  = tc_par;
      sg_cond = tc_cond;
      sg_last = tc_last;
    end
  end

  // ---------------------------------------------------------------- step conditions
  // The suspend command and its wait belong to SEG_SUSPEND only; SEG_STATUS shares the rest.
  // The column change of a multi-plane data-out replaces the poll-mode 00h and tRR.
  assign sg_cond_ok = (sg_cond == COND_ALWAYS) ||
                      ((sg_cond == COND_OFS) && sg_ofs_q) ||
                      ((sg_cond == COND_POLL) && sg_poll_q && !sg_mpf_q) ||
                      ((sg_cond == COND_SUSP) && (sg_seg_q == SEG_SUSPEND)) ||
                      ((sg_cond == COND_CC) && sg_mpf_q) ||
                      ((sg_cond == COND_NCC) && !sg_mpf_q) ||
                      ((sg_cond == COND_PWB) && sg_poll_q);

  assign sg_repeat = (sg_act == ACT_DOUT_SLOT) || (sg_act == ACT_DIN_SLOT);
  assign sg_cwi_last = ({1'b0, sg_cwi_q} + 4'd1 >= sg_cw_n_q);
  assign sg_need_rt = (sg_act == ACT_SYNC) || (sg_act == ACT_DOUT_ST);
  assign sg_need_rc = (sg_act == ACT_DIN_SLOT);

  // The confirm waits for every verdict of the page (the adapter gives each one before the
  // codeword's last word enters its write FIFO, so the bus is still busy with that codeword).
  assign sg_confirm_wait = (sg_act == ACT_CONFIRM) && (sg_crc_cnt != sg_cw_n_q);

  assign sg_can_emit = fifo_wr_ready && (!sg_need_rt || rt_ready) && (!sg_need_rc || rc_ready) &&
                       !sg_confirm_wait;

  assign sg_skip = sg_busy_q && !sg_cond_ok;
  assign sg_emit = sg_busy_q && sg_cond_ok && (sg_act != ACT_NONE) && sg_can_emit;
  assign sg_advance = sg_skip || sg_emit || (sg_busy_q && (sg_act == ACT_NONE));
  assign sg_step_done = sg_advance && (!sg_repeat || sg_cwi_last || sg_skip);
  assign sg_seg_done = sg_step_done && sg_last;

  // ---------------------------------------------------------------- micro-op payload
  assign sg_slot_idx = sg_slot_base_q + sg_cwi_q;
  assign sg_u_slot = sg_slots_q[sg_slot_idx*SLOT_W+:SLOT_W];
  assign sg_u_cw = sg_cw_first_q + sg_cwi_q;
  // Offset set bytes: the default set is the power-on value, zero in all four bytes; sets 0 .. 7
  // are the retry sets, 8 .. 14 the sweep-list entries 0 .. 6 (read-level tracking). A sweep's
  // read k sends sweep-list entry k (index 8 + k), entry 7 included.
  assign sg_ofs_bytes = sg_swp_q ? cfg_rlt_set[sg_ofs_idx_q[2:0]*32+:32] :
                        (sg_ofs_idx_q == OSET_DEFAULT) ? 32'h0 :
                        (sg_ofs_idx_q[3] ? cfg_rlt_set[sg_ofs_idx_q[2:0]*32+:32] :
                                           cfg_retry_set[sg_ofs_idx_q[2:0]*32+:32]);

  // The four data-in bytes of a feature write are steps 3 .. 6: byte index = step - 3.
  always @* begin
    sg_u_type = UOP_WAIT;
    sg_u_arg  = 16'h0000;
    sg_u_sink = 1'b0;
    case (sg_act)
      ACT_CMD: begin
        sg_u_type = UOP_CMD;
        sg_u_arg  = {8'h00, sg_par};
      end
      ACT_CMD_MP: begin
        sg_u_type = UOP_CMD;
        sg_u_arg  = {8'h00, sg_mpf_q ? f_mp_byte(sg_par) : sg_par};
      end
      ACT_CMD_CFG: begin
        sg_u_type = UOP_CMD;
        sg_u_arg  = {8'h00, (sg_par == CSEL_OPC_SUSP) ? cfg_opc_suspend : cfg_opc_resume};
      end
      ACT_CONFIRM: begin
        sg_u_type = UOP_CMD;
        sg_u_arg  = {8'h00, sg_crc_bad ? NAND_RESET : (sg_mpf_q ? NAND_MP_PROG : NAND_PROG1)};
      end
      ACT_ADDR: begin
        sg_u_type = UOP_ADDR;
        case (sg_par)
          ASEL_COL0:     sg_u_arg = {8'h00, sg_col_q[7:0]};
          ASEL_COL1:     sg_u_arg = {8'h00, sg_col_q[15:8]};
          ASEL_ROW0:     sg_u_arg = {8'h00, sg_row_q[7:0]};
          ASEL_ROW1:     sg_u_arg = {8'h00, sg_row_q[15:8]};
          ASEL_ROW2:     sg_u_arg = {12'h000, sg_row_q[19:16]};
          ASEL_FADDR:    sg_u_arg = {8'h00, sg_faddr_q};
          ASEL_FEAT_OFS: sg_u_arg = {8'h00, cfg_feat_read_offset};
          default:       sg_u_arg = 16'h0000;
        endcase
      end
      ACT_WAIT: begin
        sg_u_type = UOP_WAIT;
        case (sg_par)
          TSEL_WB:   sg_u_arg = {8'h00, cfg_t_wb};
          TSEL_WHR:  sg_u_arg = {8'h00, cfg_t_whr};
          TSEL_ADL:  sg_u_arg = {8'h00, cfg_t_adl};
          TSEL_RHW:  sg_u_arg = {8'h00, cfg_t_rhw};
          TSEL_RR:   sg_u_arg = {8'h00, cfg_t_rr};
          TSEL_FEAT: sg_u_arg = cfg_t_feat;
          TSEL_RST:  sg_u_arg = cfg_t_rst;
          TSEL_CCS:  sg_u_arg = {8'h00, cfg_t_ccs};
          default:   sg_u_arg = cfg_t_susp;
        endcase
      end
      ACT_WAIT_CONFIRM: begin
        sg_u_type = UOP_WAIT;
        sg_u_arg  = sg_crc_bad ? cfg_t_rst : {8'h00, cfg_t_wb};
      end
      ACT_DIN_BYTE: begin
        sg_u_type = UOP_DIN;
        sg_u_sink = 1'b1;
        case (sg_step_q[1:0])
          2'd3: sg_u_arg = {8'h00, (sg_par == BSEL_OFS) ? sg_ofs_bytes[7:0] : sg_fdata_q[7:0]};
          2'd0: sg_u_arg = {8'h00, (sg_par == BSEL_OFS) ? sg_ofs_bytes[15:8] : sg_fdata_q[15:8]};
          2'd1: sg_u_arg = {8'h00, (sg_par == BSEL_OFS) ? sg_ofs_bytes[23:16] : sg_fdata_q[23:16]};
          default:
          sg_u_arg = {8'h00, (sg_par == BSEL_OFS) ? sg_ofs_bytes[31:24] : sg_fdata_q[31:24]};
        endcase
      end
      ACT_DIN_SLOT: begin
        sg_u_type = UOP_DIN;
        sg_u_arg  = sg_nwords_q;
      end
      ACT_DOUT_SLOT: begin
        sg_u_type = UOP_DOUT;
        sg_u_arg  = sg_nwords_q;
      end
      ACT_DOUT_ST: begin
        sg_u_type = UOP_DOUT;
        sg_u_sink = 1'b1;
        sg_u_arg  = {8'h00, sg_par};
      end
      ACT_SYNC: begin
        sg_u_type = UOP_SYNC;
      end
      default: begin
        sg_u_type = UOP_WAIT;
      end
    endcase
  end

  // ---------------------------------------------------------------- segment state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_busy_q <= 1'b0;
      sg_seg_q  <= SEG_RESET;
      sg_step_q <= 5'd0;
      sg_cwi_q  <= 3'd0;
      sg_eng_q  <= {EW{1'b0}};
    end else if (sg_start && !sg_busy_q) begin
      sg_busy_q <= 1'b1;
      sg_seg_q  <= sg_seg;
      sg_step_q <= 5'd0;
      sg_cwi_q  <= 3'd0;
      sg_eng_q  <= sg_eng;
    end else if (sg_seg_done) begin
      sg_busy_q <= 1'b0;
      sg_step_q <= 5'd0;
      sg_cwi_q  <= 3'd0;
    end else if (sg_step_done) begin
      sg_step_q <= sg_step_q + 5'd1;
      sg_cwi_q  <= 3'd0;
    end else if (sg_advance) begin
      sg_cwi_q <= sg_cwi_q + 3'd1;
    end
  end

  // Owner fields: datapath registers, loaded at the segment start.
  always @(posedge clk) begin
    if (sg_start && !sg_busy_q) begin
      sg_ce_q        <= sg_ce;
      sg_ofs_q       <= sg_ofs;
      sg_swp_q       <= sg_swp;
      sg_mpf_q       <= sg_mpf;
      sg_ofs_idx_q   <= sg_ofs_idx;
      sg_row_q       <= sg_row;
      sg_col_q       <= sg_col;
      sg_cw_first_q  <= sg_cw_first;
      sg_cw_n_q      <= sg_cw_n;
      sg_slot_base_q <= sg_slot_base;
      sg_slots_q     <= sg_slots;
      sg_tag_q       <= sg_tag;
      sg_code_q      <= sg_code;
      sg_rctx_q      <= sg_rctx;
      sg_rctx_vld_q  <= sg_rctx_vld;
      sg_nwords_q    <= sg_nwords;
      sg_faddr_q     <= sg_faddr;
      sg_fdata_q     <= sg_fdata;
      sg_poll_q      <= cfg_poll_mode;
    end
  end

  // The FIFO occupancy is not needed (wr_ready gives the room).
  wire unused_ok = &{1'b0, fifo_count, tc_hit};

  // ---------------------------------------------------------------- outputs
  assign sg_busy = sg_busy_q;
  assign sg_end = sg_seg_done;
  assign sg_end_eng = sg_eng_q;

  assign rt_push = sg_emit && sg_need_rt;
  assign rt_sync = (sg_act == ACT_SYNC);
  // The closing SYNC of a data segment: its return frees the bus for the next data segment.
  assign rt_data = (sg_seg_q == SEG_RDDATA) || (sg_seg_q == SEG_RDDATA_C) || (sg_seg_q == SEG_PROG);
  assign rt_cnt_m1 = sg_par[1:0] - 2'd1;
  assign rc_push = sg_emit && sg_need_rc;

  assign fifo_wr_data = {
    sg_u_type,
    sg_ce_q,
    sg_u_arg,
    sg_u_sink,
    sg_u_slot,
    sg_tag_q,
    sg_u_cw,
    sg_row_q,
    sg_code_q,
    sg_rctx_q,
    sg_rctx_vld_q,
    sg_swp_q
  };

  bnf_fifo_sync #(
      .WIDTH(UW),
      .DEPTH(UOP_DEPTH)
  ) u_uop_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(sg_emit),
      .wr_ready(fifo_wr_ready),
      .wr_data (fifo_wr_data),
      .rd_valid(cs_uop_valid),
      .rd_ready(cs_uop_ready),
      .rd_data (fifo_rd_data),
      .count   (fifo_count)
  );

  assign {cs_uop_type,
          cs_uop_ce,
          cs_uop_arg,
          cs_uop_sink,
          cs_uop_slot,
          cs_uop_tag,
          cs_uop_cw,
          cs_uop_row,
          cs_uop_code,
          cs_uop_rctx,
          cs_uop_rctx_vld,
          cs_uop_sweep} = fifo_rd_data;

endmodule
