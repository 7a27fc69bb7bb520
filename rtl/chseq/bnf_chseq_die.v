// bnf_chseq_die: operation dispatch and die state of the channel sequencer.
//
// Function: decodes the operation register (held in bnf_chseq) into an engine load, a suspend
//   load or a pending resume, keeps per die the active-engine bit (flipped by a suspend load, a
//   resume start and the withdrawal of a suspend by its engine), the read offset set, the
//   offline flag, the resume-pending bit and the cache-read chain (open flag, read-ahead row),
//   starts a pending resume once the die's active engine is idle, holds the immediate done (a
//   suspend with nothing to suspend, a resume with nothing suspended) and drives cs_ctx_busy
//   and cs_die_state (specification: "Channel sequencer", "Engines and die state", "Suspend
//   and resume", "Die state output", "Cache reads").
// Handshakes: op_pop pulses in the cycle the operation register is consumed; im_vld and the
//   im_* fields are held until im_ack; e_op_ld, e_susp_ld and e_resume_go are one-hot pulses;
//   e_susp_wd pulses from the die's marked engine while its other engine is idle.
// Latency: combinational from the operation register to op_pop and the engine loads; the die
//   state, cs_ctx_busy and cs_die_state are registers.
// Timing: the decode is a 2:1 select of engine flags by the die's active bit and a compare of the
//   die index; the resume start is an AND of three registered flags per die.
`include "bnf_assert.vh"

module bnf_chseq_die #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // operation register
    input  wire                                                     op_vld,
    input  wire [                                              3:0] op_kind,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] op_ce,
    input  wire [                             $clog2(NUM_TAGS)-1:0] op_tag,
    output wire                                                     op_pop,
    // engine loads and flags (engine 2d + b belongs to die d)
    output wire [                                2*DIES_PER_CH-1:0] e_op_ld,
    output wire [                                2*DIES_PER_CH-1:0] e_susp_ld,
    output wire [                                2*DIES_PER_CH-1:0] e_resume_go,
    output wire [                                2*DIES_PER_CH-1:0] e_gate,
    input  wire [                                2*DIES_PER_CH-1:0] e_busy,
    input  wire [                                2*DIES_PER_CH-1:0] e_holds_pe,
    input  wire [                                2*DIES_PER_CH-1:0] e_suspended,
    input  wire [                                2*DIES_PER_CH-1:0] e_resolving,
    input  wire [                              4*2*DIES_PER_CH-1:0] e_kind,
    // the engine withdrew its suspend (no read waits for the die any more): it is active again
    input  wire [                                2*DIES_PER_CH-1:0] e_susp_wd,
    // die state updates from the engines
    input  wire [                                2*DIES_PER_CH-1:0] e_upd_ofs,
    input  wire [                              4*2*DIES_PER_CH-1:0] e_upd_ofs_val,
    input  wire [                                2*DIES_PER_CH-1:0] e_upd_unknown,
    input  wire [                                2*DIES_PER_CH-1:0] e_upd_offline_set,
    input  wire [                                2*DIES_PER_CH-1:0] e_upd_offline_clr,
    input  wire [                                2*DIES_PER_CH-1:0] e_ch_set,
    input  wire [                             20*2*DIES_PER_CH-1:0] e_ch_row,
    input  wire [                                2*DIES_PER_CH-1:0] e_ch_clr,
    // die state
    output wire [                                  DIES_PER_CH-1:0] die_act,
    output wire [                                  DIES_PER_CH-1:0] die_ofs_known,
    output wire [                                4*DIES_PER_CH-1:0] die_ofs,
    output wire [                                  DIES_PER_CH-1:0] die_offline,
    output wire [                                  DIES_PER_CH-1:0] die_ch_open,
    output wire [                               20*DIES_PER_CH-1:0] die_ch_row,
    output wire [                                  DIES_PER_CH-1:0] die_res_pend,
    output wire [                 $clog2(NUM_TAGS)*DIES_PER_CH-1:0] die_res_tag,
    output wire [                                  DIES_PER_CH-1:0] cs_ctx_busy,
    output wire [                               16*DIES_PER_CH-1:0] cs_die_state,
    // immediate done (to the done port)
    output wire                                                     im_vld,
    output wire [                                              3:0] im_kind,
    output wire [                             $clog2(NUM_TAGS)-1:0] im_tag,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] im_ce,
    input  wire                                                     im_ack
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer D = DIES_PER_CH;
  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer NENG = 2 * DIES_PER_CH;
  localparam integer EW = $clog2(NENG);

  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 2 && (1 << CE_W) == DIES_PER_CH)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2 && (1 << TAG_W) == NUM_TAGS)

  // ---------------------------------------------------------------- die state registers
  reg  [      D-1:0] die_act_q;  // active engine of die d: 2d + die_act_q[d]
  reg  [      D-1:0] die_ofs_known_q;
  reg  [    4*D-1:0] die_ofs_q;
  reg  [      D-1:0] die_offline_q;
  reg  [      D-1:0] die_res_pend_q;  // a resume op waits for the die's reads to end
  reg  [      D-1:0] die_ch_open_q;  // a cache-read chain is open: the array reads ahead
  reg  [   20*D-1:0] die_ch_row_q;  // the row the array reads ahead
  reg  [TAG_W*D-1:0] die_res_tag_q;
  reg  [      D-1:0] ctx_busy_q;
  reg  [   16*D-1:0] die_state_q;

  // ---------------------------------------------------------------- immediate done register
  reg                imm_vld_q;
  reg  [        3:0] imm_kind_q;
  reg  [  TAG_W-1:0] imm_tag_q;
  reg  [   CE_W-1:0] imm_ce_q;

  // ---------------------------------------------------------------- dispatch decode
  wire [     EW-1:0] ds_act;  // the target die's active engine
  wire [     EW-1:0] ds_oth;  // its other engine
  wire               ds_is_susp;
  wire               ds_is_res;
  wire               ds_load;
  wire               ds_susp;
  wire               ds_res_pend;
  wire               ds_imm;
  wire [      D-1:0] rs_go;  // die whose suspended engine resumes now
  wire [      D-1:0] rs_imm;  // die whose pending resume completes with nothing suspended
  wire [      D-1:0] rs_imm_gnt;
  wire [   CE_W-1:0] rs_imm_idx;
  wire               rs_imm_any;
  wire [      D-1:0] rd_act_busy;
  wire [      D-1:0] rd_oth_busy;
  wire [      D-1:0] rd_oth_susp;

  // The one-hot grant is not needed (the index is used).
  wire               unused_ok = &{1'b0, rs_imm_gnt};

  // ================================================================ dispatch
  // A normal operation goes to the die's active engine once it is idle. A suspend goes to the
  // engine holding a program or erase (the other engine becomes active); with none (an engine
  // returning the slots of an ended program holds none), it completes at once with susp_done.
  // A resume waits in the die's resume-pending bit.
  assign ds_act = {op_ce, die_act_q[op_ce]};
  assign ds_oth = {op_ce, !die_act_q[op_ce]};
  assign ds_is_susp = (op_kind == OPK_SUSPEND);
  assign ds_is_res = (op_kind == OPK_RESUME);

  assign ds_load = op_vld && !ds_is_susp && !ds_is_res && !e_busy[ds_act];
  assign ds_susp = op_vld && ds_is_susp && e_holds_pe[ds_act] && !e_busy[ds_oth];
  assign ds_res_pend = op_vld && ds_is_res && !die_res_pend_q[op_ce] &&
                       (e_suspended[ds_oth] || e_resolving[ds_oth]);
  assign ds_imm = op_vld && !imm_vld_q &&
                  ((ds_is_susp && !e_holds_pe[ds_act] && !e_resolving[ds_act]) ||
                   (ds_is_res && !e_suspended[ds_oth] && !e_resolving[ds_oth]));
  assign op_pop = ds_load || ds_susp || ds_res_pend || ds_imm;

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_ctl
      assign e_op_ld[ge]     = ds_load && (ds_act == ge);
      assign e_susp_ld[ge]   = ds_susp && (ds_act == ge);
      assign e_resume_go[ge] = rs_go[ge/2] && (die_act_q[ge/2] != ((ge % 2) == 1));
      // The new active engine waits until the other one has resolved its suspend.
      assign e_gate[ge]      = e_resolving[ge^1];
    end
  endgenerate

  // Pending resumes: the suspended engine resumes once the die's active engine is idle; if
  // the operation finished before it was suspended, the resume completes at once.
  genvar gd;
  generate
    for (gd = 0; gd < D; gd = gd + 1) begin : g_die_res
      assign rd_act_busy[gd] = e_busy[2*gd+(die_act_q[gd]?1 : 0)];
      assign rd_oth_busy[gd] = e_busy[2*gd+(die_act_q[gd]?0 : 1)];
      assign rd_oth_susp[gd] = e_suspended[2*gd+(die_act_q[gd]?0 : 1)];
      assign rs_go[gd]       = die_res_pend_q[gd] && rd_oth_susp[gd] && !rd_act_busy[gd];
      assign rs_imm[gd]      = die_res_pend_q[gd] && !rd_oth_busy[gd];
    end
  endgenerate

  bnf_arb_prio #(
      .N(D)
  ) u_rs_imm_prio (
      .req    (rs_imm),
      .gnt    (rs_imm_gnt),
      .gnt_idx(rs_imm_idx)
  );

  assign rs_imm_any = |rs_imm && !imm_vld_q && !ds_imm;

  // ================================================================ die state
  generate
    for (gd = 0; gd < D; gd = gd + 1) begin : g_die_state
      wire dsu_flip;
      wire dsu_unknown;
      wire dsu_res_set;
      wire dsu_res_clr;
      // A withdrawn suspend makes the marked engine active again at once: the scheduler sends
      // the die nothing from the suspend to its done, so the other engine is still idle then.
      assign dsu_flip    = (ds_susp && (op_ce == gd)) || rs_go[gd] || e_susp_wd[2*gd] ||
                           e_susp_wd[2*gd+1];
      assign dsu_unknown = e_upd_unknown[2*gd] || e_upd_unknown[2*gd+1];
      assign dsu_res_set = ds_res_pend && (op_ce == gd);
      assign dsu_res_clr = rs_go[gd] || (rs_imm_any && (rs_imm_idx == gd));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_act_q[gd] <= 1'b0;
        end else if (dsu_flip) begin
          die_act_q[gd] <= !die_act_q[gd];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_ofs_known_q[gd] <= 1'b1;
          die_ofs_q[4*gd+:4]  <= OSET_DEFAULT;
        end else if (dsu_unknown) begin
          die_ofs_known_q[gd] <= 1'b0;
        end else if (e_upd_ofs[2*gd]) begin
          die_ofs_known_q[gd] <= 1'b1;
          die_ofs_q[4*gd+:4]  <= e_upd_ofs_val[8*gd+:4];
        end else if (e_upd_ofs[2*gd+1]) begin
          die_ofs_known_q[gd] <= 1'b1;
          die_ofs_q[4*gd+:4]  <= e_upd_ofs_val[8*gd+4+:4];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_offline_q[gd] <= 1'b0;
        end else if (e_upd_offline_set[2*gd] || e_upd_offline_set[2*gd+1]) begin
          die_offline_q[gd] <= 1'b1;
        end else if (e_upd_offline_clr[2*gd] || e_upd_offline_clr[2*gd+1]) begin
          die_offline_q[gd] <= 1'b0;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_res_pend_q[gd] <= 1'b0;
        end else if (dsu_res_set) begin
          die_res_pend_q[gd] <= 1'b1;
        end else if (dsu_res_clr) begin
          die_res_pend_q[gd] <= 1'b0;
        end
      end

      // Cache-read chain: opened (or moved on) by the engine whose 31h started the read-ahead,
      // closed by 3Fh (the chain's last read, or the close of a chain left open before an
      // operation outside it) or a die reset.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_ch_open_q[gd] <= 1'b0;
        end else if (e_ch_clr[2*gd] || e_ch_clr[2*gd+1]) begin
          die_ch_open_q[gd] <= 1'b0;
        end else if (e_ch_set[2*gd] || e_ch_set[2*gd+1]) begin
          die_ch_open_q[gd] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (e_ch_set[2*gd]) begin
          die_ch_row_q[20*gd+:20] <= e_ch_row[40*gd+:20];
        end else if (e_ch_set[2*gd+1]) begin
          die_ch_row_q[20*gd+:20] <= e_ch_row[40*gd+20+:20];
        end
      end

      always @(posedge clk) begin
        if (dsu_res_set) begin
          die_res_tag_q[TAG_W*gd+:TAG_W] <= op_tag;
        end
      end

      // Context busy: the active engine, a pending resume, an unresolved suspend, or an
      // operation for the die other than a suspend in the op register. A resume counts from
      // the op register on, so the flag rises in the second cycle after its acceptance like
      // every other operation's (its resume-pending bit is set only at the end of that
      // cycle); a suspend never makes the context busy (the reads it serves need it free).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_busy_q[gd] <= 1'b0;
        end else begin
          ctx_busy_q[gd] <= rd_act_busy[gd] || die_res_pend_q[gd] ||
                            (rd_oth_busy[gd] && !rd_oth_susp[gd]) ||
                            (op_vld && (op_ce == gd) && !ds_is_susp);
        end
      end
    end
  endgenerate

  // ================================================================ die state output
  // Per die: active engine busy and its kind, other engine busy (suspended, resolving its
  // suspend, or finishing after it) and its kind, offline, resume pending.
  generate
    for (gd = 0; gd < D; gd = gd + 1) begin : g_die_out
      wire [3:0] dso_act_kind;
      wire [3:0] dso_oth_kind;
      assign dso_act_kind = e_kind[4*(2*gd+(die_act_q[gd]?1 : 0))+:4];
      assign dso_oth_kind = e_kind[4*(2*gd+(die_act_q[gd]?0 : 1))+:4];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_state_q[16*gd+:16] <= 16'h0000;
        end else begin
          die_state_q[16*gd+:16] <= {
            4'h0,
            die_res_pend_q[gd],
            die_offline_q[gd],
            rd_oth_busy[gd] ? dso_oth_kind : 4'h0,
            rd_oth_busy[gd],
            rd_act_busy[gd] ? dso_act_kind : 4'h0,
            rd_act_busy[gd]
          };
        end
      end
    end
  endgenerate

  // ================================================================ immediate done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imm_vld_q  <= 1'b0;
      imm_kind_q <= OPK_SUSPEND;
      imm_ce_q   <= {CE_W{1'b0}};
    end else if (ds_imm) begin
      imm_vld_q  <= 1'b1;
      imm_kind_q <= op_kind;
      imm_ce_q   <= op_ce;
    end else if (rs_imm_any) begin
      imm_vld_q  <= 1'b1;
      imm_kind_q <= OPK_RESUME;
      imm_ce_q   <= rs_imm_idx;
    end else if (im_ack) begin
      imm_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ds_imm) begin
      imm_tag_q <= op_tag;
    end else if (rs_imm_any) begin
      imm_tag_q <= die_res_tag_q[TAG_W*rs_imm_idx+:TAG_W];
    end
  end

  // ================================================================ outputs
  assign die_act       = die_act_q;
  assign die_ofs_known = die_ofs_known_q;
  assign die_ofs       = die_ofs_q;
  assign die_offline   = die_offline_q;
  assign die_ch_open   = die_ch_open_q;
  assign die_ch_row    = die_ch_row_q;
  assign die_res_pend  = die_res_pend_q;
  assign die_res_tag   = die_res_tag_q;
  assign cs_ctx_busy   = ctx_busy_q;
  assign cs_die_state  = die_state_q;
  assign im_vld        = imm_vld_q;
  assign im_kind       = imm_kind_q;
  assign im_tag        = imm_tag_q;
  assign im_ce         = imm_ce_q;

endmodule
