// bnf_chseq_gen_tab_ctl: micro-program table of the channel sequencer, control segments
// (reset, read ID, status, suspend, poll, features, resume).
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

module bnf_chseq_gen_tab_ctl (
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
      SEG_RESET: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_RESET;
          end
          5'd1: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_RST;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_READID: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_READ_ID;
          end
          5'd1: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_FADDR;
          end
          5'd2: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_WHR;
          end
          5'd3: begin
            tb_act = ACT_DOUT_ST;
            tb_par = 8'd4;
          end
          default: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_RHW;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_STATUS, SEG_SUSPEND: begin
        case (tb_step)
          5'd0: begin
            tb_act  = ACT_CMD_CFG;
            tb_par  = CSEL_OPC_SUSP;
            tb_cond = COND_SUSP;
          end
          5'd1: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_SUSP;
            tb_cond = COND_SUSP;
          end
          5'd2: begin
            tb_act = ACT_CMD;
            tb_par = NAND_STATUS;
          end
          5'd3: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_WHR;
          end
          5'd4: begin
            tb_act = ACT_DOUT_ST;
            tb_par = 8'd1;
          end
          default: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_RHW;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_POLL: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_STATUS_ENH;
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
            tb_act = ACT_WAIT;
            tb_par = TSEL_WHR;
          end
          5'd5: begin
            tb_act = ACT_DOUT_ST;
            tb_par = 8'd1;
          end
          default: begin
            tb_act  = ACT_WAIT;
            tb_par  = TSEL_RHW;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_GETFEAT: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_GET_FEAT;
          end
          5'd1: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_FADDR;
          end
          5'd2: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_WB;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_SETFEAT: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD;
            tb_par = NAND_SET_FEAT;
          end
          5'd1: begin
            tb_act = ACT_ADDR;
            tb_par = ASEL_FADDR;
          end
          5'd2: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_ADL;
          end
          5'd3, 5'd4, 5'd5, 5'd6: begin
            tb_act = ACT_DIN_BYTE;
            tb_par = BSEL_FDATA;
          end
          5'd7: begin
            tb_act = ACT_WAIT;
            tb_par = TSEL_WB;
          end
          default: begin
            tb_act  = ACT_SYNC;
            tb_last = 1'b1;
          end
        endcase
      end
      SEG_RESUME: begin
        case (tb_step)
          5'd0: begin
            tb_act = ACT_CMD_CFG;
            tb_par = CSEL_OPC_RES;
          end
          5'd1: begin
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
        tb_act  = ACT_NONE;
        tb_last = 1'b1;
      end
    endcase
  end

endmodule
