// bnf_chseq: channel sequencer, one per channel (specification: "Channel sequencer").
//
// Function: takes die operations (sd_op_*) into the operation register and runs each in one of
//   the die's two engines (bnf_chseq_ctx; dispatch and die state in bnf_chseq_die), interleaves
//   the engines' bus segments through the bus arbiter (bnf_chseq_bus) into the micro-op
//   generator (bnf_chseq_gen, cs_uop_*), routes the PHY adapter's returns back to their engines
//   in order (bnf_chseq_ret), reserves read slots on two lanes and returns unused ones
//   (bnf_chseq_slot, cs_alloc_*, cs_rc_alloc_*, cs_free_*) and reports dones
//   (bnf_chseq_done, cs_done_*).
// Handshakes: sd_op_ready = op register empty (a flop); cs_done, cs_alloc, cs_rc_alloc and
//   cs_free are output registers held until their ready; cs_uop is a FIFO head. ph_* returns
//   are pulses; sd_rr_wait and sd_rd_wait are levels, registered at the input.
// Latency: sd_op accepted in cycle t is loaded into its engine at t+1 (when the engine is free
//   and ctab_hold does not mark its code); its first micro-op enters the micro-op FIFO at about
//   t+7 when the bus is free.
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
    input  wire [                                             19:0] sd_op_nrow,
    input  wire                                                     sd_op_nrow_vld,
    output wire [                                  DIES_PER_CH-1:0] cs_ctx_busy,
    // a re-read or soft read of the die waits at the head of its scheduler queue
    input  wire [                                  DIES_PER_CH-1:0] sd_rr_wait,
    // a read waits for the die at the head of one of its scheduler read queues: a pending
    // suspend finding it clear when it could be sent is withdrawn (if never sent before)
    input  wire [                                  DIES_PER_CH-1:0] sd_rd_wait,
    // die state to the register file
    output wire [                               16*DIES_PER_CH-1:0] cs_die_state,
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
    output wire                                                     cs_uop_sweep,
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
    // slot reservation on the channel's buffer agent port: first reads on cs_alloc, re-reads
    // and soft reads of live recovery contexts (progress requests) on cs_rc_alloc
    output wire                                                     cs_alloc_valid,
    input  wire                                                     cs_alloc_ready,
    output wire                                                     cs_alloc_pool,
    output wire [                                              3:0] cs_alloc_n,
    input  wire                                                     cs_agnt_valid,
    output wire                                                     cs_rc_alloc_valid,
    input  wire                                                     cs_rc_alloc_ready,
    output wire [                                              3:0] cs_rc_alloc_n,
    input  wire                                                     cs_rc_agnt_valid,
    input  wire [                            $clog2(BUF_SLOTS)-1:0] cs_agnt_slot,
    // code-table broadcast
    input  wire                                                     ctab_wr_valid,
    input  wire [                                              1:0] ctab_wr_code,
    input  wire [                                             12:0] ctab_wr_addr,
    input  wire [                                             31:0] ctab_wr_data,
    // codes with a code-table write in flight: an operation of such a code waits
    input  wire [                                    NUM_CODES-1:0] ctab_hold,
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
    input  wire [                                             11:0] cfg_soft_set,
    // read-level tracking: update on retry success, table access, the sweep list
    input  wire                                                     rl_upd_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] rl_upd_ce,
    input  wire [                                              3:0] rl_upd_grp,
    input  wire [                                              2:0] rl_upd_step,
    input  wire                                                     rl_clr,
    input  wire                                                     rl_wr_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] rl_sel_ce,
    input  wire [                                              3:0] rl_sel_grp,
    input  wire [                                              3:0] rl_wr_ent,
    output wire [                                              3:0] rl_sel_ent,
    input  wire                                                     rl_sw_wr_valid,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] rl_sw_wr_ce,
    input  wire [                                              3:0] rl_sw_wr_grp,
    input  wire [                                              2:0] rl_sw_wr_idx,
    input  wire                                                     cfg_rlt_trk_en,
    input  wire                                                     cfg_rlt_retry_upd,
    input  wire [                                              3:0] cfg_rlt_num,
    input  wire [                                            255:0] cfg_rlt_set,
    // abort broadcast (a sweep stops at its next read boundary)
    input  wire                                                     qm_abort_valid,
    input  wire [                             $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // read-level sweep to the sweep controller: start (or restart) of the channel's collection,
    // the request for the valley result with the sweep's fields; the result (a pulse)
    output wire                                                     cs_sw_start,
    output wire                                                     cs_sw_go,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_sw_ce,
    output wire [                                              3:0] cs_sw_grp,
    output wire [                                              3:0] cs_sw_n,
    output wire                                                     cs_sw_apply,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_sw_tag,
    input  wire                                                     sw_res_valid,
    input  wire [                                              7:0] sw_res_status,
    input  wire [                                             31:0] sw_res_w1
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
  reg [1:0] op_cache_q;
  reg [TAG_W-1:0] op_tag2_q;
  reg [19:0] op_row2_q;
  reg [2:0] op_cw_start2_q;
  reg [3:0] op_cw_cnt2_q;
  reg [8*SLOT_W-1:0] op_slots2_q;
  reg [19:0] op_nrow_q;
  reg op_nrow_vld_q;
  wire op_take;
  wire [NUM_CODES+3:0] op_hold_pad;
  wire op_vld_go;  // the operation register may be dispatched
  wire op_pop;

  // ---------------------------------------------------------------- die state
  wire [D-1:0] die_act;
  wire [D-1:0] die_ofs_known;
  wire [4*D-1:0] die_ofs;
  wire [D-1:0] die_offline;
  wire [D-1:0] die_res_pend;
  wire [TAG_W*D-1:0] die_res_tag;
  wire im_vld;
  wire [3:0] im_kind;
  wire [TAG_W-1:0] im_tag;
  wire [CE_W-1:0] im_ce;
  wire im_ack;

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
  wire [NENG-1:0] e_req_data;
  wire [NENG-1:0] e_st_pend;  // per-plane status reads of a multi-plane operation under way
  wire [NENG-1:0] e_gnt;
  wire [NENG-1:0] e_seg_end;
  wire [4*NENG-1:0] e_seg;
  wire [NENG-1:0] e_ofs;
  wire [NENG-1:0] e_mpf;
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
  wire [NENG-1:0] e_al_wd;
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
  wire [NENG-1:0] e_ch_set;
  wire [20*NENG-1:0] e_ch_row;
  wire [NENG-1:0] e_ch_clr;
  wire [D-1:0] die_ch_open;
  wire [20*D-1:0] die_ch_row;
  wire [NENG-1:0] e_busy;
  wire [4*NENG-1:0] e_kind;
  wire [NENG-1:0] e_holds_pe;
  wire [NENG-1:0] e_suspended;
  wire [NENG-1:0] e_resolving;
  wire [NENG-1:0] e_susp_wd;
  wire [NENG-1:0] e_susp_hold;  // ready to act on a suspend: no data segment is granted
  wire [NUM_CODES*NENG-1:0] e_code_busy;
  wire [NENG-1:0] e_swp;
  wire [NENG-1:0] e_sw_tok_req;
  wire [NENG-1:0] e_sw_hold;
  wire [NENG-1:0] e_sw_start;
  wire [NENG-1:0] e_sw_go;
  wire [4*NENG-1:0] e_sw_n;
  wire [4*NENG-1:0] e_sw_grp;
  wire [NENG-1:0] e_sw_apply;
  reg sw_own_vld_q;  // the channel's sweep token is held
  reg [EW-1:0] sw_own_q;  // by this engine
  wire [NENG-1:0] sw_pick_oh;
  wire [EW-1:0] sw_pick_idx;

  // ---------------------------------------------------------------- bus, generator, routing
  wire ba_gnt_vld;
  wire [EW-1:0] ba_gnt_idx;
  wire sg_busy;
  wire sg_end;
  wire [EW-1:0] sg_end_eng;
  wire rt_push;
  wire rt_sync;
  wire rt_data;
  wire [1:0] rt_cnt_m1;
  wire rt_wr_ready;
  wire rc_push;
  wire rc_wr_ready;
  wire data_sync_ret;
  wire ba_data_busy;  // a data segment is granted and its closing SYNC is outstanding

  // ---------------------------------------------------------------- owner fields (muxed)
  reg [3:0] mx_seg;
  reg mx_ofs;
  reg mx_swp;
  reg mx_mpf;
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

  // ---------------------------------------------------------------- code table, time base
  reg [NUM_CODES*16-1:0] ct_cwb_q;
  wire [3:0] ct_shift;
  wire [15:0] ct_cwb_new;
  reg [9:0] pre_cnt_q;
  reg pre_tick_q;
  // The scheduler's re-read-waiting and read-waiting flags, registered at the unit's input.
  reg [D-1:0] rr_wait_q;
  reg [D-1:0] rd_wait_q;

  // Inputs this module does not need: the high status byte (the PHY returns a byte in the low
  // half), the code header fields other than z_log2 and n_b, the pending-resume bits and the
  // active-engine bits (used inside the dispatch).
  wire unused_ok = &{1'b0, sw_pick_oh, ph_st_data[15:8], ctab_wr_data[31:26], ctab_wr_data[15:4],
                     die_res_pend, die_act};

  // ================================================================ operation intake
  assign sd_op_ready = !op_vld_q;
  assign op_take     = sd_op_valid && !op_vld_q;
  // The engines read their code's header (ct_cwb_q) while the operation runs: an operation of
  // a code whose CTAB_DATA write is in flight is not dispatched until the write has landed, so
  // the register file's busy check at that write covers every operation already dispatched.
  assign op_hold_pad = {4'h0, ctab_hold};
  assign op_vld_go   = op_vld_q && !op_hold_pad[{1'b0, op_code_q}];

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
      op_cache_q     <= sd_op_cache;
      op_tag2_q      <= sd_op_tag2;
      op_row2_q      <= sd_op_row2;
      op_cw_start2_q <= sd_op_cw_start2;
      op_cw_cnt2_q   <= sd_op_cw_cnt2;
      op_slots2_q    <= sd_op_slots2;
      op_nrow_q      <= sd_op_nrow;
      op_nrow_vld_q  <= sd_op_nrow_vld;
    end
  end

  // ================================================================ read-level tracking
  // The tracked offset of a read's die and block group, looked up as the operation register
  // takes it; the engines load the translated offset set.
  wire [3:0] op_oset_eff;

  bnf_chseq_rlt #(
      .DIES_PER_CH(DIES_PER_CH)
  ) u_rlt (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_take          (op_take),
      .sd_op_ce         (sd_op_ce),
      .sd_op_grp        (sd_op_row[19:16]),
      .op_kind_q        (op_kind_q),
      .op_oset_q        (op_oset_q),
      .op_oset_eff      (op_oset_eff),
      .upd_valid        (rl_upd_valid),
      .upd_ce           (rl_upd_ce),
      .upd_grp          (rl_upd_grp),
      .upd_step         (rl_upd_step),
      .rg_clr           (rl_clr),
      .rg_wr_valid      (rl_wr_valid),
      .rg_sel_ce        (rl_sel_ce),
      .rg_sel_grp       (rl_sel_grp),
      .rg_wr_ent        (rl_wr_ent),
      .sel_ent          (rl_sel_ent),
      .sw_wr_valid      (rl_sw_wr_valid),
      .sw_wr_ce         (rl_sw_wr_ce),
      .sw_wr_grp        (rl_sw_wr_grp),
      .sw_wr_idx        (rl_sw_wr_idx),
      .cfg_rlt_trk_en   (cfg_rlt_trk_en),
      .cfg_rlt_retry_upd(cfg_rlt_retry_upd),
      .cfg_rlt_num      (cfg_rlt_num)
  );

  // ================================================================ dispatch and die state
  bnf_chseq_die #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS)
  ) u_die (
      .clk              (clk),
      .rst_n            (rst_n),
      .op_vld           (op_vld_go),
      .op_kind          (op_kind_q),
      .op_ce            (op_ce_q),
      .op_tag           (op_tag_q),
      .op_pop           (op_pop),
      .e_op_ld          (e_op_ld),
      .e_susp_ld        (e_susp_ld),
      .e_resume_go      (e_resume_go),
      .e_gate           (e_gate),
      .e_busy           (e_busy),
      .e_holds_pe       (e_holds_pe),
      .e_suspended      (e_suspended),
      .e_resolving      (e_resolving),
      .e_kind           (e_kind),
      .e_susp_wd        (e_susp_wd),
      .e_upd_ofs        (e_upd_ofs),
      .e_upd_ofs_val    (e_upd_ofs_val),
      .e_upd_unknown    (e_upd_unknown),
      .e_upd_offline_set(e_upd_offline_set),
      .e_upd_offline_clr(e_upd_offline_clr),
      .die_act          (die_act),
      .die_ofs_known    (die_ofs_known),
      .die_ofs          (die_ofs),
      .die_offline      (die_offline),
      .e_ch_set         (e_ch_set),
      .e_ch_row         (e_ch_row),
      .e_ch_clr         (e_ch_clr),
      .die_ch_open      (die_ch_open),
      .die_ch_row       (die_ch_row),
      .die_res_pend     (die_res_pend),
      .die_res_tag      (die_res_tag),
      .cs_ctx_busy      (cs_ctx_busy),
      .cs_die_state     (cs_die_state),
      .im_vld           (im_vld),
      .im_kind          (im_kind),
      .im_tag           (im_tag),
      .im_ce            (im_ce),
      .im_ack           (im_ack)
  );

  // ================================================================ engines
  genvar ge;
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
          .op_oset             (op_oset_eff),
          .op_nreads           (op_nreads_q),
          .op_rctx             (op_rctx_q),
          .op_rctx_vld         (op_rctx_vld_q),
          .op_faddr            (op_faddr_q),
          .op_fdata            (op_fdata_q),
          .op_slots            (op_slots_q),
          .op_mp               (op_mp_q),
          .op_cache            (op_cache_q),
          .op_tag2             (op_tag2_q),
          .op_row2             (op_row2_q),
          .op_cw_start2        (op_cw_start2_q),
          .op_cw_cnt2          (op_cw_cnt2_q),
          .op_slots2           (op_slots2_q),
          .op_nrow             (op_nrow_q),
          .op_nrow_vld         (op_nrow_vld_q),
          .susp_ld             (e_susp_ld[ge]),
          .resume_go           (e_resume_go[ge]),
          .aux_tag             (e_susp_ld[ge] ? op_tag_q : die_res_tag[TAG_W*DIE+:TAG_W]),
          .gate                (e_gate[ge]),
          .die_ofs_known       (die_ofs_known[DIE]),
          .die_ofs             (die_ofs[4*DIE+:4]),
          .die_offline         (die_offline[DIE]),
          .die_reset_other     (e_upd_reset[ge^1]),
          .die_ch_open         (die_ch_open[DIE]),
          .die_ch_row          (die_ch_row[20*DIE+:20]),
          .rr_wait             (rr_wait_q[DIE]),
          .rd_wait             (rd_wait_q[DIE]),
          .upd_ch_set          (e_ch_set[ge]),
          .upd_ch_row          (e_ch_row[20*ge+:20]),
          .upd_ch_clr          (e_ch_clr[ge]),
          .upd_ofs             (e_upd_ofs[ge]),
          .upd_ofs_val         (e_upd_ofs_val[4*ge+:4]),
          .upd_unknown         (e_upd_unknown[ge]),
          .upd_reset           (e_upd_reset[ge]),
          .upd_offline_set     (e_upd_offline_set[ge]),
          .upd_offline_clr     (e_upd_offline_clr[ge]),
          .code_cwb            (ct_cwb_q),
          .cfg_poll_mode       (cfg_poll_mode),
          .cfg_t_wb            (cfg_t_wb),
          .cfg_poll_interval   (cfg_poll_interval),
          .cfg_to_read         (cfg_to_read),
          .cfg_to_prog         (cfg_to_prog),
          .cfg_to_erase        (cfg_to_erase),
          .cfg_to_other        (cfg_to_other),
          .cfg_retry_max       (cfg_retry_max),
          .cfg_stat_susp_bit   (cfg_stat_susp_bit),
          .cfg_soft_set        (cfg_soft_set),
          .cfg_feat_read_offset(cfg_feat_read_offset),
          .cfg_rlt_num         (cfg_rlt_num),
          .qm_abort_valid      (qm_abort_valid),
          .qm_abort_tag        (qm_abort_tag),
          .sw_tok              (sw_own_vld_q && (sw_own_q == ge[EW-1:0])),
          .sw_tok_req          (e_sw_tok_req[ge]),
          .sw_hold             (e_sw_hold[ge]),
          .sw_start            (e_sw_start[ge]),
          .sw_go               (e_sw_go[ge]),
          .sw_n                (e_sw_n[4*ge+:4]),
          .sw_grp              (e_sw_grp[4*ge+:4]),
          .sw_apply            (e_sw_apply[ge]),
          .sw_res_valid        (sw_res_valid && sw_own_vld_q && (sw_own_q == ge[EW-1:0])),
          .sw_res_status       (sw_res_status),
          .sw_res_w1           (sw_res_w1),
          .tick                (pre_tick_q),
          .rb_n                (ph_rb_n[DIE]),
          .cx_req              (e_req[ge]),
          .cx_req_hi           (e_req_hi[ge]),
          .cx_gnt              (e_gnt[ge]),
          .cx_seg_end          (e_seg_end[ge]),
          .data_busy           (ba_data_busy),
          .cx_seg              (e_seg[4*ge+:4]),
          .cx_ofs              (e_ofs[ge]),
          .cx_swp              (e_swp[ge]),
          .cx_mpf              (e_mpf[ge]),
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
          .al_wd               (e_al_wd[ge]),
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
          .cx_kind             (e_kind[4*ge+:4]),
          .cx_holds_pe         (e_holds_pe[ge]),
          .cx_suspended        (e_suspended[ge]),
          .cx_resolving        (e_resolving[ge]),
          .cx_susp_wd          (e_susp_wd[ge]),
          .cx_susp_hold        (e_susp_hold[ge]),
          .cx_code_busy        (e_code_busy[NUM_CODES*ge+:NUM_CODES]),
          .cx_st_pend          (e_st_pend[ge])
      );
      // Data segments are held back by the bus arbiter while another one is outstanding.
      assign e_req_data[ge] = (e_seg[4*ge+:4] == SEG_RDDATA) || (e_seg[4*ge+:4] == SEG_RDDATA_C) ||
                              (e_seg[4*ge+:4] == SEG_PROG);
    end
  endgenerate

  // ================================================================ read-level sweep token
  // One sweep per channel collects its counts in the sweep controller at a time: an engine
  // holding a sweep takes the channel's token before its first read and keeps it until it is
  // idle again. The lowest requesting engine gets a free token (sweeps are rare maintenance
  // commands; an engine waiting for the token waits at most for the sweeps of the channel's
  // other dies, each of which ends).
  bnf_arb_prio #(
      .N(NENG)
  ) u_sw_pick (
      .req    (e_sw_tok_req),
      .gnt    (sw_pick_oh),
      .gnt_idx(sw_pick_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_own_vld_q <= 1'b0;
      sw_own_q     <= {EW{1'b0}};
    end else if (sw_own_vld_q) begin
      if (!e_sw_hold[sw_own_q]) begin
        sw_own_vld_q <= 1'b0;
      end
    end else if (|e_sw_tok_req) begin
      sw_own_vld_q <= 1'b1;
      sw_own_q     <= sw_pick_idx;
    end
  end

  // Only the token's owner starts a collection or asks for a result: the owner's fields.
  assign cs_sw_start = |e_sw_start;
  assign cs_sw_go    = |e_sw_go;
  assign cs_sw_ce    = sw_own_q[EW-1:1];
  assign cs_sw_grp   = e_sw_grp[4*sw_own_q+:4];
  assign cs_sw_n     = e_sw_n[4*sw_own_q+:4];
  assign cs_sw_apply = e_sw_apply[sw_own_q];
  assign cs_sw_tag   = e_dn_tag[TAG_W*sw_own_q+:TAG_W];

  // ================================================================ bus arbitration
  bnf_chseq_bus #(
      .NENG(NENG)
  ) u_bus (
      .clk          (clk),
      .rst_n        (rst_n),
      .e_req        (e_req),
      .e_req_hi     (e_req_hi),
      .e_req_data   (e_req_data),
      .e_gnt        (e_gnt),
      .e_seg_end    (e_seg_end),
      .ba_gnt_vld   (ba_gnt_vld),
      .ba_gnt_idx   (ba_gnt_idx),
      .sg_busy      (sg_busy),
      .sg_end       (sg_end),
      .sg_end_eng   (sg_end_eng),
      .data_sync_ret(data_sync_ret),
      .st_hold      (|e_st_pend),
      .susp_hold    (|e_susp_hold),
      .ba_data_busy (ba_data_busy)
  );

  // Owner fields for the generator, selected by the registered grant.
  always @* begin
    mx_seg       = e_seg[4*ba_gnt_idx+:4];
    mx_ofs       = e_ofs[ba_gnt_idx];
    mx_swp       = e_swp[ba_gnt_idx];
    mx_mpf       = e_mpf[ba_gnt_idx];
    mx_ofs_idx   = e_ofs_idx[4*ba_gnt_idx+:4];
    mx_row       = e_row[20*ba_gnt_idx+:20];
    mx_col       = e_col[16*ba_gnt_idx+:16];
    mx_cw_first  = e_cw_first[3*ba_gnt_idx+:3];
    mx_cw_n      = e_cw_n[4*ba_gnt_idx+:4];
    mx_slot_base = e_slot_base[3*ba_gnt_idx+:3];
    mx_slots     = e_slots[8*SLOT_W*ba_gnt_idx+:8*SLOT_W];
    mx_tag       = e_tag[TAG_W*ba_gnt_idx+:TAG_W];
    mx_code      = e_code[2*ba_gnt_idx+:2];
    mx_rctx      = e_rctx[SLOT_W*ba_gnt_idx+:SLOT_W];
    mx_rctx_vld  = e_rctx_vld[ba_gnt_idx];
    mx_nwords    = e_nwords[16*ba_gnt_idx+:16];
    mx_faddr     = e_faddr[8*ba_gnt_idx+:8];
    mx_fdata     = e_fdata[32*ba_gnt_idx+:32];
    mx_ce        = ba_gnt_idx[EW-1:1];
    mx_crc_cnt   = e_crc_cnt[4*sg_end_eng+:4];
    mx_crc_bad   = e_crc_bad[sg_end_eng];
  end

  // ================================================================ micro-op generator
  bnf_chseq_gen #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS),
      .NENG       (NENG)
  ) u_gen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sg_start            (ba_gnt_vld),
      .sg_eng              (ba_gnt_idx),
      .sg_seg              (mx_seg),
      .sg_ce               (mx_ce),
      .sg_ofs              (mx_ofs),
      .sg_swp              (mx_swp),
      .sg_mpf              (mx_mpf),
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
      .cfg_t_ccs           (cfg_t_ccs),
      .cfg_t_rhw           (cfg_t_rhw),
      .cfg_t_rr            (cfg_t_rr),
      .cfg_t_feat          (cfg_t_feat),
      .cfg_t_rst           (cfg_t_rst),
      .cfg_t_susp          (cfg_t_susp),
      .cfg_opc_suspend     (cfg_opc_suspend),
      .cfg_opc_resume      (cfg_opc_resume),
      .cfg_feat_read_offset(cfg_feat_read_offset),
      .cfg_retry_set       (cfg_retry_set),
      .cfg_rlt_set         (cfg_rlt_set),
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
      .cs_uop_rctx_vld     (cs_uop_rctx_vld),
      .cs_uop_sweep        (cs_uop_sweep)
  );

  // ================================================================ return routing
  bnf_chseq_ret #(
      .NENG(NENG)
  ) u_ret (
      .clk          (clk),
      .rst_n        (rst_n),
      .rt_push      (rt_push),
      .rt_sync      (rt_sync),
      .rt_data      (rt_data),
      .rt_cnt_m1    (rt_cnt_m1),
      .rt_eng       (sg_end_eng),
      .rt_ready     (rt_wr_ready),
      .rc_push      (rc_push),
      .rc_ready     (rc_wr_ready),
      .ph_st_valid  (ph_st_valid),
      .ph_sync_valid(ph_sync_valid),
      .ph_sync_ce   (ph_sync_ce),
      .ph_crc_valid (ph_crc_valid),
      .e_ev_sync    (e_ev_sync),
      .e_ev_st      (e_ev_st),
      .e_ev_st_last (e_ev_st_last),
      .e_ev_crc     (e_ev_crc),
      .data_sync_ret(data_sync_ret)
  );

  // ================================================================ done port
  bnf_chseq_done #(
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS)
  ) u_done (
      .clk              (clk),
      .rst_n            (rst_n),
      .e_dn_req         (e_dn_req),
      .e_dn_kind        (e_dn_kind),
      .e_dn_tag         (e_dn_tag),
      .e_dn_tag2        (e_dn_tag2),
      .e_dn_mp          (e_dn_mp),
      .e_dn_status      (e_dn_status),
      .e_dn_data        (e_dn_data),
      .e_dn_offline     (e_dn_offline),
      .e_dn_susp_done   (e_dn_susp_done),
      .e_dn_ack         (e_dn_ack),
      .im_vld           (im_vld),
      .im_kind          (im_kind),
      .im_tag           (im_tag),
      .im_ce            (im_ce),
      .im_ack           (im_ack),
      .cs_done_valid    (cs_done_valid),
      .cs_done_ready    (cs_done_ready),
      .cs_done_ce       (cs_done_ce),
      .cs_done_kind     (cs_done_kind),
      .cs_done_tag      (cs_done_tag),
      .cs_done_tag2     (cs_done_tag2),
      .cs_done_mp       (cs_done_mp),
      .cs_done_status   (cs_done_status),
      .cs_done_data     (cs_done_data),
      .cs_done_offline  (cs_done_offline),
      .cs_done_susp_done(cs_done_susp_done)
  );

  // ================================================================ slot reservation, release
  bnf_chseq_slot #(
      .NENG     (NENG),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_slot (
      .clk              (clk),
      .rst_n            (rst_n),
      .e_al_req         (e_al_req),
      .e_al_n           (e_al_n),
      .e_al_wd          (e_al_wd),
      .e_al_prog        (e_rctx_vld),
      .e_al_acc         (e_al_acc),
      .e_agnt           (e_agnt),
      .e_fr_req         (e_fr_req),
      .e_fr_slot        (e_fr_slot),
      .e_fr_ack         (e_fr_ack),
      .cs_alloc_valid   (cs_alloc_valid),
      .cs_alloc_ready   (cs_alloc_ready),
      .cs_alloc_pool    (cs_alloc_pool),
      .cs_alloc_n       (cs_alloc_n),
      .cs_agnt_valid    (cs_agnt_valid),
      .cs_rc_alloc_valid(cs_rc_alloc_valid),
      .cs_rc_alloc_ready(cs_rc_alloc_ready),
      .cs_rc_alloc_n    (cs_rc_alloc_n),
      .cs_rc_agnt_valid (cs_rc_agnt_valid),
      .cs_free_valid    (cs_free_valid),
      .cs_free_ready    (cs_free_ready),
      .cs_free_slot     (cs_free_slot)
  );

  // ================================================================ code table, time base
  // CW_BYTES = n_b << (z_log2 - 3) of each code, captured from header word 0.
  assign ct_shift   = (ctab_wr_data[3:0] > 4'd3) ? ctab_wr_data[3:0] - 4'd3 : 4'd0;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_wait_q <= {D{1'b0}};
    end else begin
      rr_wait_q <= sd_rr_wait;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_wait_q <= {D{1'b0}};
    end else begin
      rd_wait_q <= sd_rd_wait;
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
