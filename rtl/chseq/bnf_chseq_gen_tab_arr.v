// bnf_chseq_gen_tab_arr: micro-program table of the channel sequencer, array segments
// (read command, read data and feature data, cache read, program, erase).
//
// Function: one row per (segment, step) of the segments of this family (specification:
//   "Channel sequencer", "Segments and the micro-program table"): the step's action (ACT_*), its
//   parameter (command byte, address, wait or byte select, data-out count), its condition
//   (COND_*) and whether it is the segment's last step. tb_hit is high when tb_seg belongs to
//   this family; the generator takes the row of the family that hits.
// Handshakes: none (combinational).
// Latency: combinational from the generator's registered segment and step.
// Timing: a case on a 4-bit segment and a 5-bit step, about four gate levels.
`include "bnf_assert.vh"

module bnf_chseq_gen_tab_arr (
    // segment and step (generator registers)
    input  wire [3:0] tb_seg,
    input  wire [4:0] tb_step,
    // table row
    output reg        tb_hit,
    output reg  [3:0] tb_act,
    output reg  [7:0] tb_par,
    output reg  [2:0] tb_cond,
    output reg        tb_last
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  always @* begin
    tb_hit  = 1'b1;
    tb_act  = ACT_NONE;
    tb_par  = 8'h00;
    tb_cond = COND_ALWAYS;
    tb_last = 1'b0;
    case (tb_seg)
      SEG_RDCMD: begin
        case (tb_step)
          5'd0: begin
            tb_act  = ACT_CMD;
            tb_par  = NAND_SET_FEAT;
            tb_cond = COND_OFS;
          end
          5'd1: begin
            tb_act  = ACT_ADDR;
            tb_par  = ASEL_FEAT_OFS;
            tb_cond = COND_OFS;
          end
          5'd2: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_ADL;
            tb_cond = COND_OFS;
          end
          5'd3, 5'd4, 5'd5, 5'd6: begin
            tb_act  = ACT_DIN_BYTE;
            tb_par  = BSEL_OFS;
            tb_cond = COND_OFS;
          end
          5'd7: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_FEAT;
            tb_cond = COND_OFS;
          end
          5'd8: begin
            tb_act = ACT_CMD;
            tb_par = NAND_READ0;
          end
          5'd9: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_COL0;
          end
          5'd10: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_COL1;
          end
          5'd11: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW0;
          end
          5'd12: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW1;
          end
          5'd13: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW2;
          end
          5'd14: begin
            tb_act = ACT_CMD_MP;
            tb_par = NAND_READ1;
          end
          // tWB only in poll mode: with ready/busy the engine's guard covers it, and the bus
          // serves other dies meanwhile.
          5'd15: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_WB;
            tb_cond = COND_PWB;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      // The cache data-out (SEG_RDDATA_C) always changes the column (05h-E0h): data from the
      // cache register would start at column 0; the row cycles belong to 06h-E0h only.
      SEG_RDDATA, SEG_FEATDATA, SEG_RDDATA_C: begin
        case (tb_step)
          5'd0: begin
            tb_act  = ACT_CMD;
            tb_par  = NAND_READ0;
            tb_cond = COND_POLL;
          end
          5'd1: begin
            tb_act  = ACT_CMD;
            tb_par  = (tb_seg == SEG_RDDATA_C) ? NAND_RAND_OUT0 : NAND_RAND_OUT_EN;
            tb_cond = (tb_seg == SEG_RDDATA_C) ? COND_ALWAYS : COND_CC;
          end
          5'd2: begin
            tb_act  = ACT_ADDR;
            tb_par  = ASEL_COL0;
            tb_cond = (tb_seg == SEG_RDDATA_C) ? COND_ALWAYS : COND_CC;
          end
          5'd3: begin
            tb_act  = ACT_ADDR;
            tb_par  = ASEL_COL1;
            tb_cond = (tb_seg == SEG_RDDATA_C) ? COND_ALWAYS : COND_CC;
          end
          5'd4: begin
            tb_act  = (tb_seg == SEG_RDDATA_C) ? ACT_NONE : ACT_ADDR;
            tb_par  = ASEL_ROW0;
            tb_cond = COND_CC;
          end
          5'd5: begin
            tb_act  = (tb_seg == SEG_RDDATA_C) ? ACT_NONE : ACT_ADDR;
            tb_par  = ASEL_ROW1;
            tb_cond = COND_CC;
          end
          5'd6: begin
            tb_act  = (tb_seg == SEG_RDDATA_C) ? ACT_NONE : ACT_ADDR;
            tb_par  = ASEL_ROW2;
            tb_cond = COND_CC;
          end
          5'd7: begin
            tb_act  = ACT_CMD;
            tb_par  = NAND_RAND_OUT1;
            tb_cond = (tb_seg == SEG_RDDATA_C) ? COND_ALWAYS : COND_CC;
          end
          5'd8: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_CCS;
            tb_cond = (tb_seg == SEG_RDDATA_C) ? COND_ALWAYS : COND_CC;
          end
          5'd9: begin
            tb_act  = (tb_seg == SEG_RDDATA_C) ? ACT_NONE : ACT_WAIT;
            tb_par  = TSEL_RR;
            tb_cond = COND_NCC;
          end
          5'd10: begin
            tb_act = (tb_seg == SEG_FEATDATA) ? ACT_DOUT_ST : ACT_DOUT_SLOT;
            tb_par = 8'd4;
          end
          5'd11: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_RHW;
            tb_last = (tb_seg == SEG_FEATDATA);
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      // The random form (00h, address, 31h) belongs to SEG_CACHE only: 3Fh takes no address,
      // whatever the owner's form flag (a multi-plane operation closing a chain left open).
      SEG_CACHE, SEG_CACHE_END: begin
        case (tb_step)
          5'd0: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_CMD : ACT_NONE;
            tb_par  = NAND_READ0;
            tb_cond = COND_CC;
          end
          5'd1: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_ADDR : ACT_NONE;
            tb_par  = ASEL_COL0;
            tb_cond = COND_CC;
          end
          5'd2: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_ADDR : ACT_NONE;
            tb_par  = ASEL_COL1;
            tb_cond = COND_CC;
          end
          5'd3: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_ADDR : ACT_NONE;
            tb_par  = ASEL_ROW0;
            tb_cond = COND_CC;
          end
          5'd4: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_ADDR : ACT_NONE;
            tb_par  = ASEL_ROW1;
            tb_cond = COND_CC;
          end
          5'd5: begin
            tb_act  = (tb_seg == SEG_CACHE) ? ACT_ADDR : ACT_NONE;
            tb_par  = ASEL_ROW2;
            tb_cond = COND_CC;
          end
          5'd6: begin
            tb_act = ACT_CMD;
            tb_par = (tb_seg == SEG_CACHE) ? NAND_CACHE_SEQ : NAND_CACHE_END;
          end
          5'd7: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_WB;
            tb_cond = COND_PWB;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_PROG: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_PROG0;
          end
          5'd1, 5'd2: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ZERO;
          end
          5'd3: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW0;
          end
          5'd4: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW1;
          end
          5'd5: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW2;
          end
          5'd6: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_ADL;
          end
          5'd7: begin
            tb_act = ACT_DIN_SLOT;
          end
          5'd8: begin
            tb_act = ACT_CONFIRM;
          end
          5'd9: begin
            tb_act = ACT_WAIT_CONFIRM;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_ERASE: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_ERASE0;
          end
          5'd1: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW0;
          end
          5'd2: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW1;
          end
          5'd3: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_ROW2;
          end
          5'd4: begin
            tb_act = ACT_CMD_MP;
            tb_par = NAND_ERASE1;
          end
          5'd5: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_WB;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      default: begin
        tb_hit  = 1'b0;
        tb_last = 1'b1;
      end
    endcase
  end

endmodule
