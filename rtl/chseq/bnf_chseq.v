// bnf_chseq: channel sequencer, one per channel (specification: "Channel sequencer").
//
// Function: takes die operations (sd_op_*), runs each in one of the die's two engines
//   (bnf_chseq_ctx), interleaves the engines' bus segments through a two-class round-robin
//   arbiter into the micro-op generator (bnf_chseq_gen, cs_uop_*), routes the PHY adapter's
//   returns (status bytes, SYNC markers, CRC verdicts) back to their engines in order, reserves
//   read slots (cs_alloc_*), returns unused ones (cs_free_*) and reports dones (cs_done_*).
// Handshakes: sd_op_ready = op register empty (a flop); cs_done, cs_alloc and cs_free are output
//   registers held until their ready; cs_uop is a FIFO head. ph_* returns are pulses.
// Latency: sd_op accepted in cycle t is loaded into its engine at t+1 (when the engine is free);
//   its first micro-op enters the micro-op FIFO at about t+7 when the bus is free.
// Timing: the bus grant is registered before the owner's fields are copied; done, alloc and
//   free selections each go through one round-robin arbiter into a register.
`include "bnf_assert.vh"

module bnf_chseq #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer BUF_SLOTS   = 128,
    parameter integer NUM_CODES   = 4
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // die operation from the scheduler
    input  wire                                                     sd_op_valid,
    output wire                                                     sd_op_ready,
    input  wire [                                              3:0] sd_op_kind,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sd_op_ce,
    input  wire [                             $clog2(NUM_TAGS)-1:0] sd_op_tag,
    input  wire [                                             19:0] sd_op_row,
    input  wire [                                              2:0] sd_op_cw_start,
    input  wire [                                              3:0] sd_op_cw_cnt,
    input  wire [                                              1:0] sd_op_code,
    input  wire [                                              3:0] sd_op_oset,
    input  wire [                                              1:0] sd_op_nreads,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] sd_op_rctx,
    input  wire                                                     sd_op_rctx_vld,
    input  wire [                                              7:0] sd_op_faddr,
    input  wire [                                             31:0] sd_op_fdata,
    input  wire [                          8*$clog2(BUF_SLOTS)-1:0] sd_op_slots,
    input  wire [                                              1:0] sd_op_cache,
    input  wire                                                     sd_op_mp,
    input  wire [                             $clog2(NUM_TAGS)-1:0] sd_op_tag2,
    input  wire [                                             19:0] sd_op_row2,
    input  wire [                                              2:0] sd_op_cw_start2,
    input  wire [                                              3:0] sd_op_cw_cnt2,
    input  wire [                          8*$clog2(BUF_SLOTS)-1:0] sd_op_slots2,
    output wire [                                  DIES_PER_CH-1:0] cs_ctx_busy,
    // done to the scheduler
    output wire                                                     cs_done_valid,
    input  wire                                                     cs_done_ready,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_done_ce,
    output wire [                                              3:0] cs_done_kind,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_done_tag,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_done_tag2,
    output wire                                                     cs_done_mp,
    output wire [                                              7:0] cs_done_status,
    output wire [                                             31:0] cs_done_data,
    output wire                                                     cs_done_offline,
    output wire                                                     cs_done_susp_done,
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
    // return of reserved slots that will not be filled (through the PHY adapter)
    output wire                                                     cs_free_valid,
    input  wire                                                     cs_free_ready,
    output wire [                            $clog2(BUF_SLOTS)-1:0] cs_free_slot,
    // PHY adapter returns
    input  wire                                                     ph_st_valid,
    input  wire [                                             15:0] ph_st_data,
    input  wire                                                     ph_sync_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_sync_ce,
    input  wire                                                     ph_crc_valid,
    input  wire                                                     ph_crc_ok,
    input  wire [                                  DIES_PER_CH-1:0] ph_rb_n,
    // slot reservation on the channel's buffer agent port
    output wire                                                     cs_alloc_valid,
    input  wire                                                     cs_alloc_ready,
    output wire                                                     cs_alloc_pool,
    output wire [                                              3:0] cs_alloc_n,
    output wire                                                     cs_alloc_prog,
    input  wire                                                     cs_agnt_valid,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] cs_agnt_slot,
    // code-table broadcast
    input  wire                                                     ctab_wr_valid,
    input  wire [                                              1:0] ctab_wr_code,
    input  wire [                                             12:0] ctab_wr_addr,
    input  wire [                                             31:0] ctab_wr_data,
    output wire [                                    NUM_CODES-1:0] cs_code_busy,
    // configuration: this channel's timing and control
    input  wire [                                              7:0] cfg_t_wb,
    input  wire [                                              7:0] cfg_t_whr,
    input  wire [                                              7:0] cfg_t_adl,
    input  wire [                                              7:0] cfg_t_ccs,
    input  wire [                                              7:0] cfg_t_rhw,
    input  wire [                                              7:0] cfg_t_rr,
    input  wire [                                             15:0] cfg_t_feat,
    input  wire [                                             15:0] cfg_t_rst,
    input  wire [                                             15:0] cfg_t_susp,
    input  wire                                                     cfg_poll_mode,
    input  wire [                                             15:0] cfg_poll_interval,
    // configuration: global flash settings
    input  wire [                                             15:0] cfg_to_read,
    input  wire [                                             15:0] cfg_to_prog,
    input  wire [                                             15:0] cfg_to_erase,
    input  wire [                                             15:0] cfg_to_other,
    input  wire [                                              3:0] cfg_retry_max,
    input  wire [                                              7:0] cfg_opc_suspend,
    input  wire [                                              7:0] cfg_opc_resume,
    input  wire [                                              7:0] cfg_feat_read_offset,
    input  wire [                                              2:0] cfg_stat_susp_bit,
    input  wire [                                            255:0] cfg_retry_set,
    input  wire [                                             11:0] cfg_soft_set
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_chseq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer D = DIES_PER_CH;
  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer NENG = 2 * DIES_PER_CH;
  localparam integer EW = $clog2(NENG);
  localparam integer NDN = NENG + 1;  // done requesters: the engines and the immediate done
  localparam integer DNW = $clog2(NDN);
  localparam integer RT_W = 2 + EW + 2;  // read-return route entry: sync, data, engine, count - 1
  localparam integer RT_DEPTH = 8;
  localparam integer RC_DEPTH = 8;
  localparam [9:0] PRESCALE_LAST = 10'd1023;

  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 2 && DIES_PER_CH <= 8 && (1 << CE_W) == DIES_PER_CH)
  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 2 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4 && (1 << SLOT_W) == BUF_SLOTS)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)

  // ---------------------------------------------------------------- operation register
  reg op_vld_q;
  reg [3:0] op_kind_q;
  reg [CE_W-1:0] op_ce_q;
  reg [TAG_W-1:0] op_tag_q;
  reg [19:0] op_row_q;
  reg [2:0] op_cw_start_q;
  reg [3:0] op_cw_cnt_q;
  reg [1:0] op_code_q;
  reg [3:0] op_oset_q;
  reg [1:0] op_nreads_q;
  reg [SLOT_W-1:0] op_rctx_q;
  reg op_rctx_vld_q;
  reg [7:0] op_faddr_q;
  reg [31:0] op_fdata_q;
  reg [8*SLOT_W-1:0] op_slots_q;
  reg op_mp_q;
  reg [TAG_W-1:0] op_tag2_q;
  reg [19:0] op_row2_q;
  reg [2:0] op_cw_start2_q;
  reg [3:0] op_cw_cnt2_q;
  reg [8*SLOT_W-1:0] op_slots2_q;
  wire op_take;
  wire op_pop;

  // ---------------------------------------------------------------- die state
  reg [D-1:0] die_act_q;  // active engine of die d: 2d + die_act_q[d]
  reg [D-1:0] die_ofs_known_q;
  reg [4*D-1:0] die_ofs_q;
  reg [D-1:0] die_offline_q;
  reg [D-1:0] die_res_pend_q;  // a resume op waits for the die's reads to end
  reg [TAG_W*D-1:0] die_res_tag_q;
  reg [D-1:0] ctx_busy_q;

  // ---------------------------------------------------------------- immediate done register
  reg imm_vld_q;
  reg [3:0] imm_kind_q;
  reg [TAG_W-1:0] imm_tag_q;
  reg [CE_W-1:0] imm_ce_q;

  // ---------------------------------------------------------------- per-engine signals
  wire [NENG-1:0] e_op_ld;
  wire [NENG-1:0] e_susp_ld;
  wire [NENG-1:0] e_resume_go;
  wire [NENG-1:0] e_gate;
  wire [NENG-1:0] e_upd_ofs;
  wire [4*NENG-1:0] e_upd_ofs_val;
  wire [NENG-1:0] e_upd_unknown;
  wire [NENG-1:0] e_upd_reset;
  wire [NENG-1:0] e_upd_offline_set;
  wire [NENG-1:0] e_upd_offline_clr;
  wire [NENG-1:0] e_req;
  wire [NENG-1:0] e_req_hi;
  wire [NENG-1:0] e_gnt;
  wire [NENG-1:0] e_seg_end;
  wire [4*NENG-1:0] e_seg;
  wire [NENG-1:0] e_ofs;
  wire [4*NENG-1:0] e_ofs_idx;
  wire [20*NENG-1:0] e_row;
  wire [16*NENG-1:0] e_col;
  wire [3*NENG-1:0] e_cw_first;
  wire [4*NENG-1:0] e_cw_n;
  wire [3*NENG-1:0] e_slot_base;
  wire [8*SLOT_W*NENG-1:0] e_slots;
  wire [TAG_W*NENG-1:0] e_tag;
  wire [2*NENG-1:0] e_code;
  wire [SLOT_W*NENG-1:0] e_rctx;
  wire [NENG-1:0] e_rctx_vld;
  wire [16*NENG-1:0] e_nwords;
  wire [8*NENG-1:0] e_faddr;
  wire [32*NENG-1:0] e_fdata;
  wire [NENG-1:0] e_ev_sync;
  wire [NENG-1:0] e_ev_st;
  wire [NENG-1:0] e_ev_st_last;
  wire [NENG-1:0] e_ev_crc;
  wire [4*NENG-1:0] e_crc_cnt;
  wire [NENG-1:0] e_crc_bad;
  wire [NENG-1:0] e_al_req;
  wire [4*NENG-1:0] e_al_n;
  wire [NENG-1:0] e_al_acc;
  wire [NENG-1:0] e_agnt;
  wire [NENG-1:0] e_fr_req;
  wire [SLOT_W*NENG-1:0] e_fr_slot;
  wire [NENG-1:0] e_fr_ack;
  wire [NENG-1:0] e_dn_req;
  wire [4*NENG-1:0] e_dn_kind;
  wire [TAG_W*NENG-1:0] e_dn_tag;
  wire [TAG_W*NENG-1:0] e_dn_tag2;
  wire [NENG-1:0] e_dn_mp;
  wire [8*NENG-1:0] e_dn_status;
  wire [32*NENG-1:0] e_dn_data;
  wire [NENG-1:0] e_dn_offline;
  wire [NENG-1:0] e_dn_susp_done;
  wire [NENG-1:0] e_dn_ack;
  wire [NENG-1:0] e_busy;
  wire [NENG-1:0] e_holds_pe;
  wire [NENG-1:0] e_suspended;
  wire [NENG-1:0] e_resolving;
  wire [NUM_CODES*NENG-1:0] e_code_busy;

  // ---------------------------------------------------------------- dispatch decode
  wire [EW-1:0] ds_act;  // the target die's active engine
  wire [EW-1:0] ds_oth;  // its other engine
  wire ds_is_susp;
  wire ds_is_res;
  wire ds_load;
  wire ds_susp;
  wire ds_res_pend;
  wire ds_imm;
  wire [D-1:0] rs_go;  // die whose suspended engine resumes now
  wire [D-1:0] rs_imm;  // die whose pending resume completes with nothing suspended
  wire [D-1:0] rs_imm_gnt;
  wire [CE_W-1:0] rs_imm_idx;
  wire rs_imm_any;
  wire [CE_W-1:0] rs_imm_ce;

  // ---------------------------------------------------------------- bus arbitration
  wire [NENG-1:0] ba_req_hi;
  wire [NENG-1:0] ba_req_lo;
  wire [NENG-1:0] ba_gnt_hi;
  wire [NENG-1:0] ba_gnt_lo;
  wire [EW-1:0] ba_idx_hi;
  wire [EW-1:0] ba_idx_lo;
  wire ba_any_hi;
  wire ba_any;
  wire ba_free;
  reg ba_gnt_vld_q;
  reg ba_data_busy_q;  // a data segment is granted and its SYNC is outstanding
  wire [NENG-1:0] e_req_data;
  reg [EW-1:0] ba_gnt_idx_q;
  wire sg_busy;
  wire sg_end;
  wire [EW-1:0] sg_end_eng;

  // ---------------------------------------------------------------- owner fields (muxed)
  reg [3:0] mx_seg;
  reg mx_ofs;
  reg [3:0] mx_ofs_idx;
  reg [19:0] mx_row;
  reg [15:0] mx_col;
  reg [2:0] mx_cw_first;
  reg [3:0] mx_cw_n;
  reg [2:0] mx_slot_base;
  reg [8*SLOT_W-1:0] mx_slots;
  reg [TAG_W-1:0] mx_tag;
  reg [1:0] mx_code;
  reg [SLOT_W-1:0] mx_rctx;
  reg mx_rctx_vld;
  reg [15:0] mx_nwords;
  reg [7:0] mx_faddr;
  reg [31:0] mx_fdata;
  reg [CE_W-1:0] mx_ce;
  reg [3:0] mx_crc_cnt;
  reg mx_crc_bad;

  // ---------------------------------------------------------------- return routing
  wire rt_push;
  wire rt_sync;
  wire rt_data;
  wire rt_head_data;
  wire [1:0] rt_cnt_m1;
  wire rt_wr_ready;
  wire rt_rd_valid;
  wire [RT_W-1:0] rt_rd_data;
  wire rt_pop;
  wire [$clog2(RT_DEPTH):0] rt_count;
  wire rt_head_sync;
  wire [EW-1:0] rt_head_eng;
  wire [1:0] rt_head_cnt;
  reg [1:0] rt_st_cnt_q;
  wire rt_st_last;
  wire rc_push;
  wire rc_wr_ready;
  wire rc_rd_valid;
  wire [EW-1:0] rc_rd_data;
  wire [$clog2(RC_DEPTH):0] rc_count;

  // ---------------------------------------------------------------- done, alloc, free ports
  wire [NDN-1:0] dn_req_all;
  wire [NDN-1:0] dn_gnt;
  wire [DNW-1:0] dn_gnt_idx;
  wire dn_load;
  reg dn_vld_q;
  reg [CE_W-1:0] dn_ce_q;
  reg [3:0] dn_kind_q;
  reg [TAG_W-1:0] dn_tag_q;
  reg [TAG_W-1:0] dn_tag2_q;
  reg dn_mp_q;
  reg [7:0] dn_status_q;
  reg [31:0] dn_data_q;
  reg dn_offline_q;
  reg dn_susp_done_q;
  wire [NENG-1:0] al_gnt;
  wire [EW-1:0] al_gnt_idx;
  wire al_load;
  reg al_vld_q;
  reg [EW-1:0] al_eng_q;
  reg [3:0] al_n_q;
  reg al_prog_q;
  reg [3:0] al_left_q;
  wire [NENG-1:0] fr_gnt;
  wire [EW-1:0] fr_gnt_idx;
  wire fr_load;
  reg fr_vld_q;
  reg [EW-1:0] fr_eng_q;
  reg [SLOT_W-1:0] fr_slot_q;

  // ---------------------------------------------------------------- code table, time base
  reg [NUM_CODES*16-1:0] ct_cwb_q;
  wire [3:0] ct_shift;
  wire [15:0] ct_cwb_new;
  reg [9:0] pre_cnt_q;
  reg pre_tick_q;

  // Inputs and cell outputs this module does not need: the cache field (cache reads run as
  // plain reads), the high status byte (the PHY returns a byte in the low half), the code
  // header fields other than z_log2 and n_b, tCCS (no column-change segment yet), ph_sync_ce
  // (checked against the route FIFO by the checker), one-hot grants (the indices are used) and
  // FIFO counts and valids (the route FIFOs are never read empty, which the checker asserts).
  wire unused_ok = &{1'b0, sd_op_cache, ph_st_data[15:8], ctab_wr_data[31:26], ctab_wr_data[15:4],
                     cfg_t_ccs, ph_sync_ce, rs_imm_gnt, ba_gnt_hi, ba_gnt_lo, rt_rd_valid, rt_count,
                     rt_head_sync, rc_rd_valid, rc_count, dn_gnt_idx, al_gnt, fr_gnt};

  // ================================================================ operation intake
  assign sd_op_ready = !op_vld_q;
  assign op_take     = sd_op_valid && !op_vld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_vld_q  <= 1'b0;
      op_kind_q <= OPK_RESET;
      op_ce_q   <= {CE_W{1'b0}};
    end else if (op_take) begin
      op_vld_q  <= 1'b1;
      op_kind_q <= sd_op_kind;
      op_ce_q   <= sd_op_ce;
    end else if (op_pop) begin
      op_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_take) begin
      op_tag_q       <= sd_op_tag;
      op_row_q       <= sd_op_row;
      op_cw_start_q  <= sd_op_cw_start;
      op_cw_cnt_q    <= sd_op_cw_cnt;
      op_code_q      <= sd_op_code;
      op_oset_q      <= sd_op_oset;
      op_nreads_q    <= sd_op_nreads;
      op_rctx_q      <= sd_op_rctx;
      op_rctx_vld_q  <= sd_op_rctx_vld;
      op_faddr_q     <= sd_op_faddr;
      op_fdata_q     <= sd_op_fdata;
      op_slots_q     <= sd_op_slots;
      op_mp_q        <= sd_op_mp;
      op_tag2_q      <= sd_op_tag2;
      op_row2_q      <= sd_op_row2;
      op_cw_start2_q <= sd_op_cw_start2;
      op_cw_cnt2_q   <= sd_op_cw_cnt2;
      op_slots2_q    <= sd_op_slots2;
    end
  end

  // ================================================================ dispatch
  // A normal operation goes to the die's active engine once it is idle. A suspend goes to the
  // engine holding a program or erase (the other engine becomes active); with none, it
  // completes at once with susp_done. A resume waits in the die's resume-pending bit.
  assign ds_act = {op_ce_q, die_act_q[op_ce_q]};
  assign ds_oth = {op_ce_q, !die_act_q[op_ce_q]};
  assign ds_is_susp = (op_kind_q == OPK_SUSPEND);
  assign ds_is_res = (op_kind_q == OPK_RESUME);

  assign ds_load = op_vld_q && !ds_is_susp && !ds_is_res && !e_busy[ds_act];
  assign ds_susp = op_vld_q && ds_is_susp && e_holds_pe[ds_act] && !e_busy[ds_oth];
  assign ds_res_pend = op_vld_q && ds_is_res && !die_res_pend_q[op_ce_q] &&
                       (e_suspended[ds_oth] || e_resolving[ds_oth]);
  assign ds_imm = op_vld_q && !imm_vld_q &&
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
      wire rd_act_busy;
      wire rd_oth_busy;
      wire rd_oth_susp;
      assign rd_act_busy = e_busy[2*gd+(die_act_q[gd]?1 : 0)];
      assign rd_oth_busy = e_busy[2*gd+(die_act_q[gd]?0 : 1)];
      assign rd_oth_susp = e_suspended[2*gd+(die_act_q[gd]?0 : 1)];
      assign rs_go[gd]   = die_res_pend_q[gd] && rd_oth_susp && !rd_act_busy;
      assign rs_imm[gd]  = die_res_pend_q[gd] && !rd_oth_busy;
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
  assign rs_imm_ce  = rs_imm_idx;

  // ================================================================ die state
  generate
    for (gd = 0; gd < D; gd = gd + 1) begin : g_die_state
      wire dsu_flip;
      wire dsu_unknown;
      wire dsu_res_set;
      wire dsu_res_clr;
      assign dsu_flip    = (ds_susp && (op_ce_q == gd)) || rs_go[gd];
      assign dsu_unknown = e_upd_unknown[2*gd] || e_upd_unknown[2*gd+1];
      assign dsu_res_set = ds_res_pend && (op_ce_q == gd);
      assign dsu_res_clr = rs_go[gd] || (rs_imm_any && (rs_imm_idx == gd));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          die_act_q[gd]       <= 1'b0;
          die_ofs_known_q[gd] <= 1'b1;
          die_ofs_q[4*gd+:4]  <= OSET_DEFAULT;
          die_offline_q[gd]   <= 1'b0;
          die_res_pend_q[gd]  <= 1'b0;
        end else begin
          if (dsu_flip) begin
            die_act_q[gd] <= !die_act_q[gd];
          end
          if (dsu_unknown) begin
            die_ofs_known_q[gd] <= 1'b0;
          end else if (e_upd_ofs[2*gd]) begin
            die_ofs_known_q[gd] <= 1'b1;
            die_ofs_q[4*gd+:4]  <= e_upd_ofs_val[8*gd+:4];
          end else if (e_upd_ofs[2*gd+1]) begin
            die_ofs_known_q[gd] <= 1'b1;
            die_ofs_q[4*gd+:4]  <= e_upd_ofs_val[8*gd+4+:4];
          end
          if (e_upd_offline_set[2*gd] || e_upd_offline_set[2*gd+1]) begin
            die_offline_q[gd] <= 1'b1;
          end else if (e_upd_offline_clr[2*gd] || e_upd_offline_clr[2*gd+1]) begin
            die_offline_q[gd] <= 1'b0;
          end
          if (dsu_res_set) begin
            die_res_pend_q[gd] <= 1'b1;
          end else if (dsu_res_clr) begin
            die_res_pend_q[gd] <= 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (dsu_res_set) begin
          die_res_tag_q[TAG_W*gd+:TAG_W] <= op_tag_q;
        end
      end

      // Context busy: the active engine, a pending resume, an unresolved suspend, or an
      // operation for the die waiting in the op register.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_busy_q[gd] <= 1'b0;
        end else begin
          ctx_busy_q[gd] <= g_die_res[gd].rd_act_busy || die_res_pend_q[gd] ||
                            (g_die_res[gd].rd_oth_busy && !g_die_res[gd].rd_oth_susp) ||
                            (op_vld_q && (op_ce_q == gd) && !ds_is_susp && !ds_is_res);
        end
      end
    end
  endgenerate
  assign cs_ctx_busy = ctx_busy_q;

  // ================================================================ immediate done
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      imm_vld_q  <= 1'b0;
      imm_kind_q <= OPK_SUSPEND;
      imm_ce_q   <= {CE_W{1'b0}};
    end else if (ds_imm) begin
      imm_vld_q  <= 1'b1;
      imm_kind_q <= op_kind_q;
      imm_ce_q   <= op_ce_q;
    end else if (rs_imm_any) begin
      imm_vld_q  <= 1'b1;
      imm_kind_q <= OPK_RESUME;
      imm_ce_q   <= rs_imm_ce;
    end else if (dn_load && dn_gnt[NENG]) begin
      imm_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ds_imm) begin
      imm_tag_q <= op_tag_q;
    end else if (rs_imm_any) begin
      imm_tag_q <= die_res_tag_q[TAG_W*rs_imm_idx+:TAG_W];
    end
  end

  // ================================================================ engines
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng
      localparam integer DIE = ge / 2;
      bnf_chseq_ctx #(
          .NUM_TAGS (NUM_TAGS),
          .BUF_SLOTS(BUF_SLOTS),
          .NUM_CODES(NUM_CODES)
      ) u_ctx (
          .clk                 (clk),
          .rst_n               (rst_n),
          .op_ld               (e_op_ld[ge]),
          .op_kind             (op_kind_q),
          .op_tag              (op_tag_q),
          .op_row              (op_row_q),
          .op_cw_start         (op_cw_start_q),
          .op_cw_cnt           (op_cw_cnt_q),
          .op_code             (op_code_q),
          .op_oset             (op_oset_q),
          .op_nreads           (op_nreads_q),
          .op_rctx             (op_rctx_q),
          .op_rctx_vld         (op_rctx_vld_q),
          .op_faddr            (op_faddr_q),
          .op_fdata            (op_fdata_q),
          .op_slots            (op_slots_q),
          .op_mp               (op_mp_q),
          .op_tag2             (op_tag2_q),
          .op_row2             (op_row2_q),
          .op_cw_start2        (op_cw_start2_q),
          .op_cw_cnt2          (op_cw_cnt2_q),
          .op_slots2           (op_slots2_q),
          .susp_ld             (e_susp_ld[ge]),
          .resume_go           (e_resume_go[ge]),
          .aux_tag             (e_susp_ld[ge] ? op_tag_q : die_res_tag_q[TAG_W*DIE+:TAG_W]),
          .gate                (e_gate[ge]),
          .die_ofs_known       (die_ofs_known_q[DIE]),
          .die_ofs             (die_ofs_q[4*DIE+:4]),
          .die_offline         (die_offline_q[DIE]),
          .die_reset_other     (e_upd_reset[ge^1]),
          .upd_ofs             (e_upd_ofs[ge]),
          .upd_ofs_val         (e_upd_ofs_val[4*ge+:4]),
          .upd_unknown         (e_upd_unknown[ge]),
          .upd_reset           (e_upd_reset[ge]),
          .upd_offline_set     (e_upd_offline_set[ge]),
          .upd_offline_clr     (e_upd_offline_clr[ge]),
          .code_cwb            (ct_cwb_q),
          .cfg_poll_mode       (cfg_poll_mode),
          .cfg_poll_interval   (cfg_poll_interval),
          .cfg_to_read         (cfg_to_read),
          .cfg_to_prog         (cfg_to_prog),
          .cfg_to_erase        (cfg_to_erase),
          .cfg_to_other        (cfg_to_other),
          .cfg_retry_max       (cfg_retry_max),
          .cfg_stat_susp_bit   (cfg_stat_susp_bit),
          .cfg_soft_set        (cfg_soft_set),
          .cfg_feat_read_offset(cfg_feat_read_offset),
          .tick                (pre_tick_q),
          .rb_n                (ph_rb_n[DIE]),
          .cx_req              (e_req[ge]),
          .cx_req_hi           (e_req_hi[ge]),
          .cx_gnt              (e_gnt[ge]),
          .cx_seg_end          (e_seg_end[ge]),
          .cx_seg              (e_seg[4*ge+:4]),
          .cx_ofs              (e_ofs[ge]),
          .cx_ofs_idx          (e_ofs_idx[4*ge+:4]),
          .cx_row              (e_row[20*ge+:20]),
          .cx_col              (e_col[16*ge+:16]),
          .cx_cw_first         (e_cw_first[3*ge+:3]),
          .cx_cw_n             (e_cw_n[4*ge+:4]),
          .cx_slot_base        (e_slot_base[3*ge+:3]),
          .cx_slots            (e_slots[8*SLOT_W*ge+:8*SLOT_W]),
          .cx_tag              (e_tag[TAG_W*ge+:TAG_W]),
          .cx_code             (e_code[2*ge+:2]),
          .cx_rctx             (e_rctx[SLOT_W*ge+:SLOT_W]),
          .cx_rctx_vld         (e_rctx_vld[ge]),
          .cx_nwords           (e_nwords[16*ge+:16]),
          .cx_faddr            (e_faddr[8*ge+:8]),
          .cx_fdata            (e_fdata[32*ge+:32]),
          .ev_sync             (e_ev_sync[ge]),
          .ev_st               (e_ev_st[ge]),
          .ev_st_data          (ph_st_data[7:0]),
          .ev_st_last          (e_ev_st_last[ge]),
          .ev_crc              (e_ev_crc[ge]),
          .ev_crc_ok           (ph_crc_ok),
          .cx_crc_cnt          (e_crc_cnt[4*ge+:4]),
          .cx_crc_bad          (e_crc_bad[ge]),
          .al_req              (e_al_req[ge]),
          .al_n                (e_al_n[4*ge+:4]),
          .al_acc              (e_al_acc[ge]),
          .agnt_vld            (e_agnt[ge]),
          .agnt_slot           (cs_agnt_slot),
          .fr_req              (e_fr_req[ge]),
          .fr_slot             (e_fr_slot[SLOT_W*ge+:SLOT_W]),
          .fr_ack              (e_fr_ack[ge]),
          .dn_req              (e_dn_req[ge]),
          .dn_kind             (e_dn_kind[4*ge+:4]),
          .dn_tag              (e_dn_tag[TAG_W*ge+:TAG_W]),
          .dn_tag2             (e_dn_tag2[TAG_W*ge+:TAG_W]),
          .dn_mp               (e_dn_mp[ge]),
          .dn_status           (e_dn_status[8*ge+:8]),
          .dn_data             (e_dn_data[32*ge+:32]),
          .dn_offline          (e_dn_offline[ge]),
          .dn_susp_done        (e_dn_susp_done[ge]),
          .dn_ack              (e_dn_ack[ge]),
          .cx_busy             (e_busy[ge]),
          .cx_holds_pe         (e_holds_pe[ge]),
          .cx_suspended        (e_suspended[ge]),
          .cx_resolving        (e_resolving[ge]),
          .cx_code_busy        (e_code_busy[NUM_CODES*ge+:NUM_CODES])
      );
    end
  endgenerate

  // ================================================================ bus arbitration
  // High class (read command phases, suspend, resume) first; round robin within each class.
  // One data segment (codeword data-in or data-out) at a time: the next is granted only after
  // the previous one's closing SYNC has come back, so a read command phase that becomes ready
  // meanwhile is never queued behind more than the data transfer already on the bus (the
  // micro-op FIFOs would otherwise hold several transfers and delay it by each of them).
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_data
      assign e_req_data[ge] = (e_seg[4*ge+:4] == SEG_RDDATA) || (e_seg[4*ge+:4] == SEG_PROG);
    end
  endgenerate

  assign ba_req_hi = e_req & e_req_hi;
  assign ba_req_lo = e_req & ~e_req_hi & ~(ba_data_busy_q ? e_req_data : {NENG{1'b0}});
  assign ba_any_hi = |ba_req_hi;
  assign ba_any    = ba_any_hi || (|ba_req_lo);
  assign ba_free   = !sg_busy && !ba_gnt_vld_q;

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ba_req_hi),
      .gnt    (ba_gnt_hi),
      .gnt_idx(ba_idx_hi),
      .adv    (ba_free && ba_any_hi)
  );

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ba_req_lo),
      .gnt    (ba_gnt_lo),
      .gnt_idx(ba_idx_lo),
      .adv    (ba_free && !ba_any_hi)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ba_gnt_vld_q <= 1'b0;
      ba_gnt_idx_q <= {EW{1'b0}};
    end else if (ba_free && ba_any) begin
      ba_gnt_vld_q <= 1'b1;
      ba_gnt_idx_q <= ba_any_hi ? ba_idx_hi : ba_idx_lo;
    end else begin
      ba_gnt_vld_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ba_data_busy_q <= 1'b0;
    end else if (ba_gnt_vld_q && e_req_data[ba_gnt_idx_q]) begin
      ba_data_busy_q <= 1'b1;
    end else if (ph_sync_valid && rt_head_data) begin
      ba_data_busy_q <= 1'b0;
    end
  end

  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_bus
      assign e_gnt[ge]     = ba_gnt_vld_q && (ba_gnt_idx_q == ge);
      assign e_seg_end[ge] = sg_end && (sg_end_eng == ge);
    end
  endgenerate

  // Owner fields for the generator, selected by the registered grant.
  always @* begin
    mx_seg       = e_seg[4*ba_gnt_idx_q+:4];
    mx_ofs       = e_ofs[ba_gnt_idx_q];
    mx_ofs_idx   = e_ofs_idx[4*ba_gnt_idx_q+:4];
    mx_row       = e_row[20*ba_gnt_idx_q+:20];
    mx_col       = e_col[16*ba_gnt_idx_q+:16];
    mx_cw_first  = e_cw_first[3*ba_gnt_idx_q+:3];
    mx_cw_n      = e_cw_n[4*ba_gnt_idx_q+:4];
    mx_slot_base = e_slot_base[3*ba_gnt_idx_q+:3];
    mx_slots     = e_slots[8*SLOT_W*ba_gnt_idx_q+:8*SLOT_W];
    mx_tag       = e_tag[TAG_W*ba_gnt_idx_q+:TAG_W];
    mx_code      = e_code[2*ba_gnt_idx_q+:2];
    mx_rctx      = e_rctx[SLOT_W*ba_gnt_idx_q+:SLOT_W];
    mx_rctx_vld  = e_rctx_vld[ba_gnt_idx_q];
    mx_nwords    = e_nwords[16*ba_gnt_idx_q+:16];
    mx_faddr     = e_faddr[8*ba_gnt_idx_q+:8];
    mx_fdata     = e_fdata[32*ba_gnt_idx_q+:32];
    mx_ce        = ba_gnt_idx_q[EW-1:1];
    mx_crc_cnt   = e_crc_cnt[4*sg_end_eng+:4];
    mx_crc_bad   = e_crc_bad[sg_end_eng];
  end

  bnf_chseq_gen #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS),
      .NENG       (NENG)
  ) u_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sg_start            (ba_gnt_vld_q),
      .sg_eng              (ba_gnt_idx_q),
      .sg_seg              (mx_seg),
      .sg_ce               (mx_ce),
      .sg_ofs              (mx_ofs),
      .sg_ofs_idx          (mx_ofs_idx),
      .sg_row              (mx_row),
      .sg_col              (mx_col),
      .sg_cw_first         (mx_cw_first),
      .sg_cw_n             (mx_cw_n),
      .sg_slot_base        (mx_slot_base),
      .sg_slots            (mx_slots),
      .sg_tag              (mx_tag),
      .sg_code             (mx_code),
      .sg_rctx             (mx_rctx),
      .sg_rctx_vld         (mx_rctx_vld),
      .sg_nwords           (mx_nwords),
      .sg_faddr            (mx_faddr),
      .sg_fdata            (mx_fdata),
      .sg_busy             (sg_busy),
      .sg_end              (sg_end),
      .sg_end_eng          (sg_end_eng),
      .sg_crc_cnt          (mx_crc_cnt),
      .sg_crc_bad          (mx_crc_bad),
      .rt_push             (rt_push),
      .rt_sync             (rt_sync),
      .rt_data             (rt_data),
      .rt_cnt_m1           (rt_cnt_m1),
      .rt_ready            (rt_wr_ready),
      .rc_push             (rc_push),
      .rc_ready            (rc_wr_ready),
      .cfg_poll_mode       (cfg_poll_mode),
      .cfg_t_wb            (cfg_t_wb),
      .cfg_t_whr           (cfg_t_whr),
      .cfg_t_adl           (cfg_t_adl),
      .cfg_t_rhw           (cfg_t_rhw),
      .cfg_t_rr            (cfg_t_rr),
      .cfg_t_feat          (cfg_t_feat),
      .cfg_t_rst           (cfg_t_rst),
      .cfg_t_susp          (cfg_t_susp),
      .cfg_opc_suspend     (cfg_opc_suspend),
      .cfg_opc_resume      (cfg_opc_resume),
      .cfg_feat_read_offset(cfg_feat_read_offset),
      .cfg_retry_set       (cfg_retry_set),
      .cs_uop_valid        (cs_uop_valid),
      .cs_uop_ready        (cs_uop_ready),
      .cs_uop_type         (cs_uop_type),
      .cs_uop_ce           (cs_uop_ce),
      .cs_uop_arg          (cs_uop_arg),
      .cs_uop_sink         (cs_uop_sink),
      .cs_uop_slot         (cs_uop_slot),
      .cs_uop_tag          (cs_uop_tag),
      .cs_uop_cw           (cs_uop_cw),
      .cs_uop_row          (cs_uop_row),
      .cs_uop_code         (cs_uop_code),
      .cs_uop_rctx         (cs_uop_rctx),
      .cs_uop_rctx_vld     (cs_uop_rctx_vld)
  );

  // ================================================================ return routing
  // Status bytes and SYNC markers come back in micro-op order: each one belongs to the head
  // entry of the read-return route FIFO; CRC verdicts likewise to the CRC route FIFO's head.
  bnf_fifo_sync #(
      .WIDTH(RT_W),
      .DEPTH(RT_DEPTH)
  ) u_rt_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rt_push),
      .wr_ready(rt_wr_ready),
      .wr_data ({rt_sync, rt_data, sg_end_eng, rt_cnt_m1}),
      .rd_valid(rt_rd_valid),
      .rd_ready(rt_pop),
      .rd_data (rt_rd_data),
      .count   (rt_count)
  );

  assign {rt_head_sync, rt_head_data, rt_head_eng, rt_head_cnt} = rt_rd_data;
  assign rt_st_last = (rt_st_cnt_q == rt_head_cnt);
  assign rt_pop = ph_sync_valid || (ph_st_valid && rt_st_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_st_cnt_q <= 2'd0;
    end else if (ph_st_valid) begin
      rt_st_cnt_q <= rt_st_last ? 2'd0 : rt_st_cnt_q + 2'd1;
    end
  end

  bnf_fifo_sync #(
      .WIDTH(EW),
      .DEPTH(RC_DEPTH)
  ) u_rc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rc_push),
      .wr_ready(rc_wr_ready),
      .wr_data (sg_end_eng),
      .rd_valid(rc_rd_valid),
      .rd_ready(ph_crc_valid),
      .rd_data (rc_rd_data),
      .count   (rc_count)
  );

  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_ret
      assign e_ev_sync[ge]    = ph_sync_valid && (rt_head_eng == ge);
      assign e_ev_st[ge]      = ph_st_valid && (rt_head_eng == ge);
      assign e_ev_st_last[ge] = rt_st_last;
      assign e_ev_crc[ge]     = ph_crc_valid && (rc_rd_data == ge);
    end
  endgenerate

  // ================================================================ done port
  assign dn_req_all = {imm_vld_q, e_dn_req};
  assign dn_load    = (!dn_vld_q || cs_done_ready) && (|dn_req_all);

  bnf_arb_rr #(
      .N(NDN)
  ) u_arb_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (dn_req_all),
      .gnt    (dn_gnt),
      .gnt_idx(dn_gnt_idx),
      .adv    (dn_load)
  );

  assign e_dn_ack = dn_load ? dn_gnt[NENG-1:0] : {NENG{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_vld_q <= 1'b0;
    end else if (dn_load) begin
      dn_vld_q <= 1'b1;
    end else if (cs_done_ready) begin
      dn_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dn_load) begin
      if (dn_gnt[NENG]) begin
        dn_ce_q        <= imm_ce_q;
        dn_kind_q      <= imm_kind_q;
        dn_tag_q       <= imm_tag_q;
        dn_tag2_q      <= imm_tag_q;
        dn_mp_q        <= 1'b0;
        dn_status_q    <= ST_OK;
        dn_data_q      <= 32'h0;
        dn_offline_q   <= 1'b0;
        dn_susp_done_q <= (imm_kind_q == OPK_SUSPEND);
      end else begin
        dn_ce_q        <= dn_gnt_idx[EW-1:1];
        dn_kind_q      <= e_dn_kind[4*dn_gnt_idx[EW-1:0]+:4];
        dn_tag_q       <= e_dn_tag[TAG_W*dn_gnt_idx[EW-1:0]+:TAG_W];
        dn_tag2_q      <= e_dn_tag2[TAG_W*dn_gnt_idx[EW-1:0]+:TAG_W];
        dn_mp_q        <= e_dn_mp[dn_gnt_idx[EW-1:0]];
        dn_status_q    <= e_dn_status[8*dn_gnt_idx[EW-1:0]+:8];
        dn_data_q      <= e_dn_data[32*dn_gnt_idx[EW-1:0]+:32];
        dn_offline_q   <= e_dn_offline[dn_gnt_idx[EW-1:0]];
        dn_susp_done_q <= e_dn_susp_done[dn_gnt_idx[EW-1:0]];
      end
    end
  end

  assign cs_done_valid     = dn_vld_q;
  assign cs_done_ce        = dn_ce_q;
  assign cs_done_kind      = dn_kind_q;
  assign cs_done_tag       = dn_tag_q;
  assign cs_done_tag2      = dn_tag2_q;
  assign cs_done_mp        = dn_mp_q;
  assign cs_done_status    = dn_status_q;
  assign cs_done_data      = dn_data_q;
  assign cs_done_offline   = dn_offline_q;
  assign cs_done_susp_done = dn_susp_done_q;

  // ================================================================ slot reservation
  // One request at a time: the next is presented only after the previous grant's slots have
  // all arrived, so cs_agnt always belongs to al_eng_q.
  assign al_load           = !al_vld_q && (al_left_q == 4'd0) && (|e_al_req);

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_alloc (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (e_al_req),
      .gnt    (al_gnt),
      .gnt_idx(al_gnt_idx),
      .adv    (al_load)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_vld_q  <= 1'b0;
      al_eng_q  <= {EW{1'b0}};
      al_n_q    <= 4'd0;
      al_prog_q <= 1'b0;
      al_left_q <= 4'd0;
    end else begin
      if (al_load) begin
        al_vld_q <= 1'b1;
        al_eng_q <= al_gnt_idx;
        al_n_q <= e_al_n[4*al_gnt_idx+:4];
        al_prog_q <= e_rctx_vld[al_gnt_idx];
      end else if (al_vld_q && cs_alloc_ready) begin
        al_vld_q <= 1'b0;
      end
      if (al_vld_q && cs_alloc_ready) begin
        al_left_q <= al_n_q;
      end else if (cs_agnt_valid && (al_left_q != 4'd0)) begin
        al_left_q <= al_left_q - 4'd1;
      end
    end
  end

  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_alloc
      assign e_al_acc[ge] = al_vld_q && cs_alloc_ready && (al_eng_q == ge);
      assign e_agnt[ge]   = cs_agnt_valid && (al_eng_q == ge);
    end
  endgenerate

  assign cs_alloc_valid = al_vld_q;
  assign cs_alloc_pool  = 1'b0;
  assign cs_alloc_n     = al_n_q;
  // a re-read of a live recovery context: the buffer's progress reserve serves it
  assign cs_alloc_prog  = al_prog_q;

  // ================================================================ slot release
  assign fr_load        = !fr_vld_q && (|e_fr_req);

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_free (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (e_fr_req),
      .gnt    (fr_gnt),
      .gnt_idx(fr_gnt_idx),
      .adv    (fr_load)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_vld_q <= 1'b0;
      fr_eng_q <= {EW{1'b0}};
    end else if (fr_load) begin
      fr_vld_q <= 1'b1;
      fr_eng_q <= fr_gnt_idx;
    end else if (cs_free_ready) begin
      fr_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fr_load) begin
      fr_slot_q <= e_fr_slot[SLOT_W*fr_gnt_idx+:SLOT_W];
    end
  end

  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_free
      assign e_fr_ack[ge] = fr_vld_q && cs_free_ready && (fr_eng_q == ge);
    end
  endgenerate

  assign cs_free_valid = fr_vld_q;
  assign cs_free_slot = fr_slot_q;

  // ================================================================ code table, time base
  // CW_BYTES = n_b << (z_log2 - 3) of each code, captured from header word 0.
  assign ct_shift = (ctab_wr_data[3:0] > 4'd3) ? ctab_wr_data[3:0] - 4'd3 : 4'd0;
  assign ct_cwb_new = {6'h00, ctab_wr_data[25:16]} << ct_shift;

  genvar gk;
  generate
    for (gk = 0; gk < NUM_CODES; gk = gk + 1) begin : g_code_cwb
      always @(posedge clk) begin
        if (ctab_wr_valid && (ctab_wr_addr == 13'd0) && (ctab_wr_code == gk)) begin
          ct_cwb_q[16*gk+:16] <= ct_cwb_new;
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_cnt_q  <= 10'd0;
      pre_tick_q <= 1'b0;
    end else begin
      pre_cnt_q  <= pre_cnt_q + 10'd1;
      pre_tick_q <= (pre_cnt_q == PRESCALE_LAST);
    end
  end

  // ================================================================ code busy
  genvar gcb;
  generate
    for (gcb = 0; gcb < NUM_CODES; gcb = gcb + 1) begin : g_code_busy
      wire [NENG-1:0] cb_bits;
      for (ge = 0; ge < NENG; ge = ge + 1) begin : g_bit
        assign cb_bits[ge] = e_code_busy[NUM_CODES*ge+gcb];
      end
      assign cs_code_busy[gcb] = |cb_bits;
    end
  endgenerate

endmodule
