// bnf_sched: die scheduler (the Die scheduler page of the specification).
//
// Function: keeps every command and re-read in an entry on the queue of its die and class,
//   chains same-block commands in submission order, waits for program staging, and hands die
//   operations to the channel sequencers; reports each command's end to the queue manager.
// Pipeline: insertion takes two cycles (block compare, then update) and accepts every other
//   cycle at most; arbitration is bnf_sched_pick (three registered stages); its decision is
//   acted on in the next cycle (queue pop, die busy, op register load or drain report).
// Handshakes: qm_cmd, rc_rd, cs_done, sd_op (one register per channel), sd_done and sd_rd_drop
//   (FIFO outputs), sd_free (from a register: the staged slots of a program that leaves without
//   an operation, one per cycle); dh_stg and qm_abort are always accepted.
// Not implemented yet: multi-plane pairing, cache-read chaining, suspend and resume (the
//   sd_op fields exist and are driven inactive).
`include "bnf_assert.vh"

module bnf_sched #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_PLANES  = 2,
    parameter integer NUM_TAGS    = 64,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // configuration
    input  wire                                                            cfg_enable,
    input  wire                                                            cfg_mp_en,
    input  wire                                                            cfg_cache_en,
    input  wire                                                            cfg_susp_en,
    input  wire [                                                    15:0] cfg_age_limit,
    input  wire [                                                     7:0] cfg_susp_reads,
    input  wire [                                                    15:0] cfg_susp_time,
    // commands from the queue manager
    input  wire                                                            qm_cmd_valid,
    output wire                                                            qm_cmd_ready,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_cmd_tag,
    input  wire [                                                     1:0] qm_cmd_ring,
    input  wire [                                                     3:0] qm_cmd_kind,
    input  wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] qm_cmd_die,
    input  wire [                                                    19:0] qm_cmd_row,
    input  wire [                                                     2:0] qm_cmd_cw_start,
    input  wire [                                                     3:0] qm_cmd_cw_cnt,
    input  wire [                                                     1:0] qm_cmd_code,
    input  wire [                                                     7:0] qm_cmd_faddr,
    input  wire [                                                    31:0] qm_cmd_fdata,
    input  wire                                                            qm_cmd_nopair,
    input  wire                                                            qm_cmd_nocache,
    // array operation done to the queue manager
    output wire                                                            sd_done_valid,
    input  wire                                                            sd_done_ready,
    output wire [                                    $clog2(NUM_TAGS)-1:0] sd_done_tag,
    output wire [                                                     7:0] sd_done_status,
    output wire [                                                    31:0] sd_done_data,
    // staged program codewords from the DMA
    input  wire                                                            dh_stg_valid,
    output wire                                                            dh_stg_ready,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    input  wire [                                                     2:0] dh_stg_cw,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    input  wire                                                            dh_stg_err,
    // slots of a program that leaves without an operation, to the buffer pool
    output wire                                                            sd_free_valid,
    input  wire                                                            sd_free_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sd_free_slot,
    // re-reads from the recovery controller
    input  wire                                                            rc_rd_valid,
    output wire                                                            rc_rd_ready,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] rc_rd_tag,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] rc_rd_ctx,
    input  wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] rc_rd_die,
    input  wire [                                                    19:0] rc_rd_row,
    input  wire [                                                     2:0] rc_rd_cw,
    input  wire [                                                     1:0] rc_rd_code,
    input  wire [                                                     3:0] rc_rd_oset,
    input  wire                                                            rc_rd_soft,
    output wire                                                            sd_rd_drop_valid,
    input  wire                                                            sd_rd_drop_ready,
    output wire [                                   $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    // abort broadcast
    input  wire                                                            qm_abort_valid,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // die operations to the channel sequencers (channel c in [c*W +: W])
    output wire [                                              NUM_CH-1:0] sd_op_valid,
    input  wire [                                              NUM_CH-1:0] sd_op_ready,
    output reg  [                                            NUM_CH*4-1:0] sd_op_kind,
    output reg  [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sd_op_ce,
    output reg  [                             NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag,
    output reg  [                                           NUM_CH*20-1:0] sd_op_row,
    output reg  [                                            NUM_CH*3-1:0] sd_op_cw_start,
    output reg  [                                            NUM_CH*4-1:0] sd_op_cw_cnt,
    output reg  [                                            NUM_CH*2-1:0] sd_op_code,
    output reg  [                                            NUM_CH*4-1:0] sd_op_oset,
    output reg  [                                            NUM_CH*2-1:0] sd_op_nreads,
    output reg  [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] sd_op_rctx,
    output reg  [                                              NUM_CH-1:0] sd_op_rctx_vld,
    output reg  [                                            NUM_CH*8-1:0] sd_op_faddr,
    output reg  [                                           NUM_CH*32-1:0] sd_op_fdata,
    output reg  [                          NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots,
    output wire [                                            NUM_CH*2-1:0] sd_op_cache,
    output wire [                                              NUM_CH-1:0] sd_op_mp,
    output wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag2,
    output wire [                                           NUM_CH*20-1:0] sd_op_row2,
    output wire [                                            NUM_CH*3-1:0] sd_op_cw_start2,
    output wire [                                            NUM_CH*4-1:0] sd_op_cw_cnt2,
    output wire [                          NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots2,
    input  wire [                                  NUM_CH*DIES_PER_CH-1:0] cs_ctx_busy,
    // dones from the channel sequencers
    input  wire [                                              NUM_CH-1:0] cs_done_valid,
    output wire [                                              NUM_CH-1:0] cs_done_ready,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_done_ce,
    input  wire [                                            NUM_CH*4-1:0] cs_done_kind,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] cs_done_tag,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] cs_done_tag2,
    input  wire [                                              NUM_CH-1:0] cs_done_mp,
    input  wire [                                            NUM_CH*8-1:0] cs_done_status,
    input  wire [                                           NUM_CH*32-1:0] cs_done_data,
    input  wire [                                              NUM_CH-1:0] cs_done_offline,
    input  wire [                                              NUM_CH-1:0] cs_done_susp_done
);

  // Shared encodings: the scheduler uses a few of the rings, operation kinds and statuses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  `include "bnf_sched_defs.vh"

  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer CTX_W = SLOT_W;
  localparam integer DIE_W = $clog2(NDIE);
  localparam integer CHW = (NUM_CH > 1) ? $clog2(NUM_CH) : 1;
  localparam integer CEW = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer NRR = (NUM_TAGS / 4 > 2) ? NUM_TAGS / 4 : 2;  // re-read entries
  localparam integer NE = NUM_TAGS + NRR;
  localparam integer EW = $clog2(NE);
  localparam integer RRW = $clog2(NRR);
  localparam [EW-1:0] NT_E = NUM_TAGS[EW-1:0];  // first re-read entry
  localparam integer NQ = NDIE * 4;
  localparam integer QW = $clog2(NQ);
  localparam integer DONE_W = TAG_W + 8 + 32;

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (NUM_TAGS & (NUM_TAGS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_planes, NUM_PLANES >= 1)

  // ============================================================================================
  // Entry state (flops). Entries below NUM_TAGS are tags; the others are re-reads.
  // ============================================================================================
  reg [NE-1:0] e_valid_q;
  reg [NE-1:0] e_predw_q;  // waits for its predecessor's array operation
  reg [NE-1:0] e_latest_q;  // youngest outstanding command to its block
  reg [NE-1:0] e_succ_v_q;  // has a successor waiting on it
  reg [NE-1:0] e_abort_q;
  reg [NE-1:0] e_aged_q;
  reg [DIE_W-1:0] e_die_q[0:NE-1];
  reg [3:0] e_kind_q[0:NE-1];
  reg [19:0] e_row_q[0:NE-1];
  reg [2:0] e_cws_q[0:NE-1];
  reg [3:0] e_cwc_q[0:NE-1];
  reg [1:0] e_code_q[0:NE-1];
  reg [15:0] e_ts_q[0:NE-1];
  reg [EW-1:0] e_succ_q[0:NE-1];
  reg [EW-1:0] e_next_q[0:NE-1];
  // Tag entries only
  reg [7:0] t_faddr_q[0:NUM_TAGS-1];
  reg [31:0] t_fdata_q[0:NUM_TAGS-1];
  reg [8*SLOT_W-1:0] t_slots_q[0:NUM_TAGS-1];
  reg [3:0] t_stg_cnt_q[0:NUM_TAGS-1];
  reg [7:0] t_stg_mask_q[0:NUM_TAGS-1];  // codewords staged (by index within the page)
  reg [NUM_TAGS-1:0] t_stg_err_q;
  reg [NUM_TAGS-1:0] t_bg_q;  // command of the background ring (class of its re-reads)
  // Re-read entries only
  reg [TAG_W-1:0] r_tag_q[0:NRR-1];
  reg [CTX_W-1:0] r_ctx_q[0:NRR-1];
  reg [3:0] r_oset_q[0:NRR-1];
  reg [NRR-1:0] r_soft_q;
  reg [NRR-1:0] r_free_q;  // free re-read entries

  // Queues and dies
  reg [NQ-1:0] q_ne_q;
  reg [NQ*EW-1:0] q_head_q;
  reg [NQ*EW-1:0] q_tail_q;
  reg [NDIE-1:0] d_busy_q;
  reg [NDIE-1:0] d_offline_q;
  reg [EW-1:0] d_entry_q[0:NDIE-1];

  // Age time base: one tick every 64 cycles
  reg [5:0] ts_pre_q;
  reg [15:0] ts_now_q;

  integer i;
  integer j;

  // ============================================================================================
  // Insertion: accept (commands before re-reads), compare, update
  // ============================================================================================
  reg ins_v_q;  // compare stage holds an insertion
  reg ins_upd_q;  // update stage holds an insertion
  reg [EW-1:0] ins_e_q;
  reg ins_rr_q;
  reg [DIE_W-1:0] ins_die_q;
  reg [1:0] ins_cls_q;
  reg [3:0] ins_kind_q;
  reg [19:0] ins_row_q;
  reg [2:0] ins_cws_q;
  reg [3:0] ins_cwc_q;
  reg [1:0] ins_code_q;
  reg ins_blk_q;  // takes part in the same-block order
  reg [NE-1:0] ins_match_q;

  wire [NRR-1:0] rr_pick_oh;
  wire rr_any_free = |r_free_q;
  wire [EW-1:0] rr_pick_e;
  wire [RRW-1:0] rr_pick_i;
  wire ins_idle = !ins_v_q && !ins_upd_q;
  wire acc_cmd = qm_cmd_valid && ins_idle;
  wire acc_rr = rc_rd_valid && !qm_cmd_valid && ins_idle && rr_any_free;
  wire               cmd_is_blk = (qm_cmd_kind == OPK_READ) || (qm_cmd_kind == OPK_PROGRAM) ||
                                  (qm_cmd_kind == OPK_ERASE);
  reg [1:0] cmd_cls;

  assign qm_cmd_ready = ins_idle;
  assign rc_rd_ready  = !qm_cmd_valid && ins_idle && rr_any_free;
  assign dh_stg_ready = 1'b1;

  // Lowest free re-read entry
  bnf_arb_prio #(
      .N(NRR)
  ) u_rr_pick (
      .req    (r_free_q),
      .gnt    (rr_pick_oh),
      .gnt_idx(rr_pick_i)
  );

  assign rr_pick_e = NT_E + {{(EW - RRW) {1'b0}}, rr_pick_i};

  always @(*) begin
    case (qm_cmd_kind)
      OPK_READ:    cmd_cls = (qm_cmd_ring == RING_HOST_RD) ? CLS_HRD : CLS_BRD;
      OPK_PROGRAM: cmd_cls = CLS_WR;
      default:     cmd_cls = CLS_ER;
    endcase
  end

  // Compare stage: the youngest outstanding command to the same block of the same die.
  reg [NE-1:0] ins_match_d;
  always @(*) begin
    for (i = 0; i < NE; i = i + 1) begin
      ins_match_d[i] = ins_blk_q && e_valid_q[i] && e_latest_q[i] &&
                       (e_die_q[i] == ins_die_q) && (e_row_q[i][19:8] == ins_row_q[19:8]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_v_q   <= 1'b0;
      ins_upd_q <= 1'b0;
    end else begin
      ins_v_q   <= acc_cmd || acc_rr;
      ins_upd_q <= ins_v_q;
    end
  end

  always @(posedge clk) begin
    if (acc_cmd) begin
      ins_e_q    <= {{(EW - TAG_W) {1'b0}}, qm_cmd_tag};
      ins_rr_q   <= 1'b0;
      ins_die_q  <= qm_cmd_die;
      ins_cls_q  <= cmd_cls;
      ins_kind_q <= qm_cmd_kind;
      ins_row_q  <= qm_cmd_row;
      ins_cws_q  <= qm_cmd_cw_start;
      ins_cwc_q  <= qm_cmd_cw_cnt;
      ins_code_q <= qm_cmd_code;
      ins_blk_q  <= cmd_is_blk;
    end else if (acc_rr) begin
      ins_e_q    <= rr_pick_e;
      ins_rr_q   <= 1'b1;
      ins_die_q  <= rc_rd_die;
      ins_cls_q  <= t_bg_q[rc_rd_tag] ? CLS_BRD : CLS_HRD;
      ins_kind_q <= OPK_READ;
      ins_row_q  <= rc_rd_row;
      ins_cws_q  <= rc_rd_cw;
      ins_cwc_q  <= 4'd1;
      ins_code_q <= rc_rd_code;
      ins_blk_q  <= 1'b0;
    end
    if (ins_v_q) begin
      ins_match_q <= ins_match_d;
    end
  end

  // ============================================================================================
  // Arbitration
  // ============================================================================================
  wire [    NE-1:0] f_elig;
  wire [    NE-1:0] f_drain;
  // An entry may leave without an operation only once its predecessor-wait bit is clear, so that
  // a same-block chain unwinds in submission order and no predecessor keeps a successor link to
  // an entry that has left.
  wire [    NE-1:0] f_free;
  wire [    NE-1:0] f_reset;  // a die reset: issued on an offline die, where the rest leave
  wire [NUM_CH-1:0] op_free;
  wire              rep_room;
  wire              fr_busy;
  wire              ex_valid;
  wire [   CHW-1:0] ex_ch;
  wire [   CEW-1:0] ex_ce;
  wire [       1:0] ex_cls;
  wire              ex_drain;
  wire [    EW-1:0] ex_entry;
  reg  [NUM_CH-1:0] op_v_q;

  genvar g;
  generate
    for (g = 0; g < NE; g = g + 1) begin : g_flags
      if (g < NUM_TAGS) begin : g_tag
        assign f_elig[g] = e_valid_q[g] && !e_predw_q[g] &&
                           (e_kind_q[g] != OPK_PROGRAM || t_stg_cnt_q[g] == e_cwc_q[g]);
        assign f_drain[g] = e_valid_q[g] && (e_abort_q[g] || t_stg_err_q[g]);
        // A program leaves only once its staging has settled (all codewords staged, or the
        // DMA's error report, after which the DMA has freed its slots), so that its slots are
        // freed exactly once: by the scheduler in the first case, by the DMA in the second.
        assign f_free[g] = e_valid_q[g] && !e_predw_q[g] &&
                           (e_kind_q[g] != OPK_PROGRAM || t_stg_err_q[g] ||
                            t_stg_cnt_q[g] == e_cwc_q[g]);
        assign f_reset[g] = (e_kind_q[g] == OPK_RESET);
      end else begin : g_rr
        assign f_elig[g]  = e_valid_q[g] && !e_predw_q[g];
        assign f_drain[g] = e_valid_q[g] && e_abort_q[g];
        assign f_free[g]  = e_valid_q[g] && !e_predw_q[g];
        assign f_reset[g] = 1'b0;
      end
    end
  endgenerate

  assign op_free = ~op_v_q;

  bnf_sched_pick #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NE         (NE),
      .NQ_PER_DIE (4)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .q_ne       (q_ne_q),
      .q_head     (q_head_q),
      .f_elig     (f_elig),
      .f_drain    (f_drain),
      .f_free     (f_free),
      .f_reset    (f_reset),
      .f_aged     (e_aged_q),
      .d_busy     (d_busy_q),
      .d_offline  (d_offline_q),
      .cs_ctx_busy(cs_ctx_busy),
      .op_free    (op_free),
      .rep_room   (rep_room),
      .cfg_enable (cfg_enable),
      .ex_valid   (ex_valid),
      .ex_ch      (ex_ch),
      .ex_ce      (ex_ce),
      .ex_cls     (ex_cls),
      .ex_drain   (ex_drain),
      .ex_entry   (ex_entry)
  );

  wire [ DIE_W-1:0] ex_die = {ex_ch, ex_ce};
  wire [    QW-1:0] ex_q = {ex_die, ex_cls};
  wire              ex_issue = ex_valid && !ex_drain;
  wire              ex_leave = ex_valid && ex_drain;
  wire              ex_is_rr = (ex_entry >= NT_E);
  wire [    EW-1:0] ex_rr_full = ex_entry - NT_E;
  wire [   RRW-1:0] ex_rr_idx = ex_rr_full[RRW-1:0];

  // ============================================================================================
  // Dones from the sequencers: one channel per cycle, round robin
  // ============================================================================================
  wire [NUM_CH-1:0] dn_gnt;
  wire [   CHW-1:0] dn_ch;
  wire              done_fifo_ready;
  wire [       2:0] done_fifo_count;
  wire              drop_fifo_ready;
  wire [       2:0] drop_fifo_count;
  wire              dn_room = done_fifo_ready && drop_fifo_ready && !ex_leave;
  wire              dn_acc = (|cs_done_valid) && dn_room;
  wire [   CEW-1:0] dn_ce = cs_done_ce[dn_ch*CEW+:CEW];
  wire [ DIE_W-1:0] dn_die = {dn_ch, dn_ce};
  wire [    EW-1:0] dn_entry = d_entry_q[dn_die];
  wire              dn_is_rr = (dn_entry >= NT_E);
  wire [    EW-1:0] dn_rr_full = dn_entry - NT_E;
  wire [   RRW-1:0] dn_rr_idx = dn_rr_full[RRW-1:0];
  wire [       7:0] dn_status = cs_done_status[dn_ch*8+:8];

  bnf_arb_rr #(
      .N(NUM_CH)
  ) u_dn_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cs_done_valid & {NUM_CH{dn_room}}),
      .gnt    (dn_gnt),
      .gnt_idx(dn_ch),
      .adv    (dn_acc)
  );

  assign cs_done_ready = dn_gnt & {NUM_CH{dn_room}};
  // A leave is decided only while the slot-free register is empty and no leave is in the
  // decision register (that one may still load it).
  assign rep_room = (done_fifo_count < 3'd3) && (drop_fifo_count < 3'd3) && !fr_busy && !ex_leave;

  // Reports: a done of a tag entry, a leaving tag entry (drain), a dropped re-read.
  reg [7:0] lv_status;
  always @(*) begin
    // The completion precedence of the Interfaces page: ABORTED, DIE_OFFLINE, HOST_RD_ERR.
    // An entry that leaves neither aborted nor with a staging error left because its die was
    // offline at the decision, even if a die reset has brought the die back since.
    if (!ex_is_rr && e_abort_q[ex_entry]) lv_status = ST_ABORTED;
    else if (d_offline_q[ex_die]) lv_status = ST_DIE_OFFLINE;
    else if (!ex_is_rr && t_stg_err_q[ex_entry[TAG_W-1:0]]) lv_status = ST_HOST_RD_ERR;
    else lv_status = ST_DIE_OFFLINE;
  end

  wire done_wr_dn = dn_acc && !dn_is_rr;
  wire done_wr_lv = ex_leave && !ex_is_rr;
  wire drop_wr_dn = dn_acc && dn_is_rr && (dn_status != ST_OK);
  wire drop_wr_lv = ex_leave && ex_is_rr;
  wire [DONE_W-1:0] done_wdata = done_wr_dn ?
      {dn_entry[TAG_W-1:0], dn_status, cs_done_data[dn_ch*32+:32]} :
      {ex_entry[TAG_W-1:0], lv_status, 32'd0};
  wire [CTX_W-1:0] drop_wdata = drop_wr_dn ? r_ctx_q[dn_rr_idx] : r_ctx_q[ex_rr_idx];
  wire [DONE_W-1:0] done_rdata;

  bnf_fifo_sync #(
      .WIDTH(DONE_W),
      .DEPTH(4)
  ) u_done_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(done_wr_dn || done_wr_lv),
      .wr_ready(done_fifo_ready),
      .wr_data (done_wdata),
      .rd_valid(sd_done_valid),
      .rd_ready(sd_done_ready),
      .rd_data (done_rdata),
      .count   (done_fifo_count)
  );

  assign sd_done_tag    = done_rdata[DONE_W-1-:TAG_W];
  assign sd_done_status = done_rdata[39:32];
  assign sd_done_data   = done_rdata[31:0];

  bnf_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(4)
  ) u_drop_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(drop_wr_dn || drop_wr_lv),
      .wr_ready(drop_fifo_ready),
      .wr_data (drop_wdata),
      .rd_valid(sd_rd_drop_valid),
      .rd_ready(sd_rd_drop_ready),
      .rd_data (sd_rd_drop_ctx),
      .count   (drop_fifo_count)
  );

  // ============================================================================================
  // Entry next state: insertion update, releases (a done and a leaving head), staging, abort
  // ============================================================================================
  wire [NE-1:0] rel_dn = dn_acc ? ({{(NE - 1) {1'b0}}, 1'b1} << dn_entry) : {NE{1'b0}};
  wire [NE-1:0] rel_lv = ex_leave ? ({{(NE - 1) {1'b0}}, 1'b1} << ex_entry) : {NE{1'b0}};
  wire [NE-1:0] rel = rel_dn | rel_lv;
  reg  [NE-1:0] succ_release;  // successors whose predecessor leaves this cycle
  reg  [NE-1:0] ins_match_live;
  wire          ins_pred_v;
  reg  [EW-1:0] ins_pred_e;

  always @(*) begin
    succ_release = {NE{1'b0}};
    for (i = 0; i < NE; i = i + 1) begin
      if (rel[i] && e_succ_v_q[i]) succ_release[e_succ_q[i]] = 1'b1;
    end
    ins_match_live = ins_match_q & e_valid_q & e_latest_q & ~rel;
    ins_pred_e = {EW{1'b0}};
    for (i = 0; i < NE; i = i + 1) begin
      if (ins_match_live[i]) ins_pred_e = i[EW-1:0];
    end
  end
  assign ins_pred_v = |ins_match_live;

  // Abort: the tag's own entry (outstanding or about to be inserted) and its re-reads.
  wire [EW-1:0] abort_e = {{(EW - TAG_W) {1'b0}}, qm_abort_tag};
  // An entry released in the abort cycle has ended (its done or its leave already reports it):
  // marking it would leave the bit set for the tag's next command.
  wire abort_tag_live = qm_abort_valid && !rel[abort_e] &&
      (e_valid_q[abort_e] || ((ins_v_q || ins_upd_q) && !ins_rr_q && ins_e_q == abort_e) ||
       (qm_cmd_valid && qm_cmd_tag == qm_abort_tag));

  // Staging reports count only for a program that is still held (valid or being inserted) and
  // not released in this cycle: the late reports of a program that has left (aborted, offline)
  // must not count for the next command on its tag. A program reaches the scheduler behind at
  // most NUM_TAGS - 1 commands (two cycles each), while its first staging report follows the
  // host read of a whole codeword and its encode, so a report never precedes its acceptance.
  wire [EW-1:0] stg_e = {{(EW - TAG_W) {1'b0}}, dh_stg_tag};
  wire stg_live = dh_stg_valid && !rel[stg_e] &&
      (e_valid_q[stg_e] || ((ins_v_q || ins_upd_q) && !ins_rr_q && ins_e_q == stg_e));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q   <= {NE{1'b0}};
      e_predw_q   <= {NE{1'b0}};
      e_latest_q  <= {NE{1'b0}};
      e_succ_v_q  <= {NE{1'b0}};
      e_abort_q   <= {NE{1'b0}};
      t_stg_err_q <= {NUM_TAGS{1'b0}};
      r_free_q    <= {NRR{1'b1}};
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        t_stg_cnt_q[i]  <= 4'd0;
        t_stg_mask_q[i] <= 8'd0;
      end
    end else begin
      // Releases free the entry, end its block chain link and clear its per-tag records.
      for (i = 0; i < NE; i = i + 1) begin
        if (rel[i]) begin
          e_valid_q[i]  <= 1'b0;
          e_latest_q[i] <= 1'b0;
          e_succ_v_q[i] <= 1'b0;
          e_abort_q[i]  <= 1'b0;
          if (i < NUM_TAGS) begin
            t_stg_err_q[i]  <= 1'b0;
            t_stg_cnt_q[i]  <= 4'd0;
            t_stg_mask_q[i] <= 8'd0;
          end else begin
            r_free_q[i-NUM_TAGS] <= 1'b1;
          end
        end
        if (succ_release[i]) e_predw_q[i] <= 1'b0;
      end
      // The picked entry is free, so it is never the one a release frees in the same cycle.
      if (acc_rr) r_free_q[rr_pick_i] <= 1'b0;
      // Insertion update
      if (ins_upd_q) begin
        e_valid_q[ins_e_q]  <= 1'b1;
        e_predw_q[ins_e_q]  <= ins_pred_v;
        e_latest_q[ins_e_q] <= ins_blk_q;
        e_succ_v_q[ins_e_q] <= 1'b0;
        if (ins_pred_v) begin
          e_succ_v_q[ins_pred_e] <= 1'b1;
          e_latest_q[ins_pred_e] <= 1'b0;
        end
      end
      // Staging reports
      if (stg_live) begin
        if (dh_stg_err) t_stg_err_q[dh_stg_tag] <= 1'b1;
        else begin
          t_stg_cnt_q[dh_stg_tag] <= t_stg_cnt_q[dh_stg_tag] + 4'd1;
          t_stg_mask_q[dh_stg_tag][dh_stg_cw] <= 1'b1;
        end
      end
      // Abort marks
      if (abort_tag_live) e_abort_q[abort_e] <= 1'b1;
      for (i = 0; i < NRR; i = i + 1) begin
        if (qm_abort_valid && r_tag_q[i] == qm_abort_tag && !rel[NUM_TAGS+i] &&
            (e_valid_q[NUM_TAGS+i] || ((ins_v_q || ins_upd_q) && ins_rr_q &&
                                        ins_e_q == NT_E + i[EW-1:0]))) begin
          e_abort_q[NUM_TAGS+i] <= 1'b1;
        end
      end
      // A re-read accepted in the abort cycle of its tag (the recovery controller cannot withdraw
      // a valid request) is marked too; its r_tag_q is written only at the cycle's end.
      if (qm_abort_valid && acc_rr && rc_rd_tag == qm_abort_tag) e_abort_q[rr_pick_e] <= 1'b1;
    end
  end

  // ============================================================================================
  // Slot free: a program that leaves without an operation after all its codewords were staged
  // (aborted, or its die offline) returns its slots to the pool, one per cycle
  // ============================================================================================
  wire       fr_load = ex_leave && !ex_is_rr && (e_kind_q[ex_entry] == OPK_PROGRAM) &&
                       !t_stg_err_q[ex_entry[TAG_W-1:0]];
  reg [7:0] fr_mask_q;
  reg [8*SLOT_W-1:0] fr_slots_q;
  wire [7:0] fr_low;
  wire [2:0] fr_idx;
  assign fr_busy = |fr_mask_q;

  // Lowest staged codeword still to free
  bnf_arb_prio #(
      .N(8)
  ) u_fr_pick (
      .req    (fr_mask_q),
      .gnt    (fr_low),
      .gnt_idx(fr_idx)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_mask_q <= 8'd0;
    end else if (fr_load) begin
      fr_mask_q <= t_stg_mask_q[ex_entry[TAG_W-1:0]];
    end else if (sd_free_ready) begin
      fr_mask_q <= fr_mask_q & ~fr_low;
    end
  end

  always @(posedge clk) begin
    if (fr_load) fr_slots_q <= t_slots_q[ex_entry[TAG_W-1:0]];
  end

  assign sd_free_valid = fr_busy;
  assign sd_free_slot  = fr_slots_q[fr_idx*SLOT_W+:SLOT_W];

  // Entry payload (datapath, written at insertion)
  always @(posedge clk) begin
    if (ins_upd_q) begin
      e_die_q[ins_e_q]  <= ins_die_q;
      e_kind_q[ins_e_q] <= ins_kind_q;
      e_row_q[ins_e_q]  <= ins_row_q;
      e_cws_q[ins_e_q]  <= ins_cws_q;
      e_cwc_q[ins_e_q]  <= ins_cwc_q;
      e_code_q[ins_e_q] <= ins_code_q;
      e_ts_q[ins_e_q]   <= ts_now_q;
    end
    if (ins_upd_q && ins_pred_v) begin
      e_succ_q[ins_pred_e] <= ins_e_q;
    end
    if (acc_cmd) begin
      t_faddr_q[qm_cmd_tag] <= qm_cmd_faddr;
      t_fdata_q[qm_cmd_tag] <= qm_cmd_fdata;
      t_bg_q[qm_cmd_tag]    <= (qm_cmd_ring == RING_BG);
    end
    if (acc_rr) begin
      r_tag_q[rr_pick_i]  <= rc_rd_tag;
      r_ctx_q[rr_pick_i]  <= rc_rd_ctx;
      r_oset_q[rr_pick_i] <= rc_rd_oset;
      r_soft_q[rr_pick_i] <= rc_rd_soft;
    end
    if (stg_live && !dh_stg_err) begin
      t_slots_q[dh_stg_tag][dh_stg_cw*SLOT_W+:SLOT_W] <= dh_stg_slot;
    end
    for (i = 0; i < NE; i = i + 1) begin
      // An entry written by the insertion in this cycle has no age yet (its e_ts_q is written at
      // the same edge): without the first term it would inherit the previous occupant's age.
      e_aged_q[i] <= !(ins_upd_q && ins_e_q == i[EW-1:0]) &&
          ((ts_now_q - e_ts_q[i]) > cfg_age_limit);
    end
  end

  // ============================================================================================
  // Queues: push at insertion (tail), pop at a decision (head); both may hit one queue
  // ============================================================================================
  wire [QW-1:0] push_q = {ins_die_q, ins_cls_q};

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq = gq + 1) begin : g_queue
      wire pop = ex_valid && (ex_q == gq[QW-1:0]);
      wire push = ins_upd_q && (push_q == gq[QW-1:0]);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          q_ne_q[gq]          <= 1'b0;
          q_head_q[gq*EW+:EW] <= {EW{1'b0}};
          q_tail_q[gq*EW+:EW] <= {EW{1'b0}};
        end else if (pop && push) begin
          // Pop and push together: the new entry becomes the head if it was the only one.
          if (q_head_q[gq*EW+:EW] == q_tail_q[gq*EW+:EW]) q_head_q[gq*EW+:EW] <= ins_e_q;
          else q_head_q[gq*EW+:EW] <= e_next_q[q_head_q[gq*EW+:EW]];
          q_tail_q[gq*EW+:EW] <= ins_e_q;
          q_ne_q[gq] <= 1'b1;
        end else if (pop) begin
          if (q_head_q[gq*EW+:EW] == q_tail_q[gq*EW+:EW]) q_ne_q[gq] <= 1'b0;
          else q_head_q[gq*EW+:EW] <= e_next_q[q_head_q[gq*EW+:EW]];
        end else if (push) begin
          if (!q_ne_q[gq]) q_head_q[gq*EW+:EW] <= ins_e_q;
          q_tail_q[gq*EW+:EW] <= ins_e_q;
          q_ne_q[gq] <= 1'b1;
        end
      end
    end
  endgenerate

  // Link pointer of the old tail (datapath)
  always @(posedge clk) begin
    if (ins_upd_q && q_ne_q[push_q]) begin
      e_next_q[q_tail_q[push_q*EW+:EW]] <= ins_e_q;
    end
  end

  // ============================================================================================
  // Dies: busy from an issue to its done; offline from a done with the offline flag
  // ============================================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_busy_q    <= {NDIE{1'b0}};
      d_offline_q <= {NDIE{1'b0}};
      ts_pre_q    <= 6'd0;
      ts_now_q    <= 16'd0;
    end else begin
      if (dn_acc) begin
        d_busy_q[dn_die] <= 1'b0;
        if (cs_done_offline[dn_ch]) d_offline_q[dn_die] <= 1'b1;
        else if (!dn_is_rr && e_kind_q[dn_entry] == OPK_RESET && dn_status == ST_OK)
          d_offline_q[dn_die] <= 1'b0;
      end
      if (ex_issue) d_busy_q[ex_die] <= 1'b1;
      ts_pre_q <= ts_pre_q + 6'd1;
      if (ts_pre_q == 6'd63) ts_now_q <= ts_now_q + 16'd1;
    end
  end

  always @(posedge clk) begin
    if (ex_issue) d_entry_q[ex_die] <= ex_entry;
  end

  // ============================================================================================
  // Operation registers, one per channel
  // ============================================================================================
  wire [TAG_W-1:0] ex_tag = ex_is_rr ? r_tag_q[ex_rr_idx] : ex_entry[TAG_W-1:0];

  genvar gch;
  generate
    for (gch = 0; gch < NUM_CH; gch = gch + 1) begin : g_op_v
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          op_v_q[gch] <= 1'b0;
        end else if (ex_issue && ex_ch == gch[CHW-1:0]) begin
          op_v_q[gch] <= 1'b1;
        end else if (sd_op_ready[gch]) begin
          op_v_q[gch] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    for (j = 0; j < NUM_CH; j = j + 1) begin
      if (ex_issue && ex_ch == j[CHW-1:0]) begin
        sd_op_kind[j*4+:4]                <= e_kind_q[ex_entry];
        sd_op_ce[j*CEW+:CEW]              <= ex_ce;
        sd_op_tag[j*TAG_W+:TAG_W]         <= ex_tag;
        sd_op_row[j*20+:20]               <= e_row_q[ex_entry];
        sd_op_cw_start[j*3+:3]            <= e_cws_q[ex_entry];
        sd_op_cw_cnt[j*4+:4]              <= e_cwc_q[ex_entry];
        sd_op_code[j*2+:2]                <= e_code_q[ex_entry];
        sd_op_oset[j*4+:4]                <= ex_is_rr ? r_oset_q[ex_rr_idx] : OSET_DEFAULT;
        sd_op_nreads[j*2+:2]              <= (ex_is_rr && r_soft_q[ex_rr_idx]) ? 2'd3 : 2'd1;
        sd_op_rctx[j*CTX_W+:CTX_W]        <= r_ctx_q[ex_rr_idx];
        sd_op_rctx_vld[j]                 <= ex_is_rr;
        sd_op_faddr[j*8+:8]               <= t_faddr_q[ex_tag];
        sd_op_fdata[j*32+:32]             <= t_fdata_q[ex_tag];
        sd_op_slots[j*8*SLOT_W+:8*SLOT_W] <= t_slots_q[ex_tag];
      end
    end
  end

  assign sd_op_valid     = op_v_q;
  assign sd_op_cache     = {(NUM_CH * 2) {1'b0}};
  assign sd_op_mp        = {NUM_CH{1'b0}};
  assign sd_op_tag2      = {(NUM_CH * TAG_W) {1'b0}};
  assign sd_op_row2      = {(NUM_CH * 20) {1'b0}};
  assign sd_op_cw_start2 = {(NUM_CH * 3) {1'b0}};
  assign sd_op_cw_cnt2   = {(NUM_CH * 4) {1'b0}};
  assign sd_op_slots2    = {(NUM_CH * 8 * SLOT_W) {1'b0}};

  // Inputs of the extensions not implemented yet (pairing, cache chaining, suspend) and fields
  // that the scheduler does not need.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, ex_rr_full, dn_rr_full, rr_pick_oh, cfg_mp_en, cfg_cache_en, cfg_susp_en, cfg_susp_reads, cfg_susp_time,
                     qm_cmd_nopair, qm_cmd_nocache, cs_done_kind, cs_done_tag, cs_done_tag2,
                     cs_done_mp, cs_done_susp_done};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
