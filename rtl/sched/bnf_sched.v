// bnf_sched: die scheduler (the Die scheduler page of the specification).
//
// Function: keeps every command and re-read in an entry on the queue of its die and class,
//   chains same-block commands in submission order, waits for program staging, and hands die
//   operations to the channel sequencers; reports each command's end to the queue manager.
//   Parts: bnf_sched_ins (insertion and block compare), bnf_sched_ent (entries), bnf_sched_queue
//   (queues and die state), bnf_sched_pick (arbitration), bnf_sched_susp (suspend and resume),
//   bnf_sched_dnin (done input FIFOs), bnf_sched_rpt (done and leave reports, slot free),
//   bnf_sched_opreg (operation registers), bnf_sched_pair (multi-plane pairing),
//   bnf_sched_chain (cache-read chaining), bnf_sched_dep (reads behind a program or erase of
//   their block), bnf_sched_age (intake order for aging).
// Pipeline: insertion takes two cycles (block compare, then update) and accepts every other
//   cycle at most; arbitration is bnf_sched_pick (three registered stages); its decision is
//   acted on in the next cycle (queue pop, die busy, op register load or drain report); a done
//   reaches the done arbiter one cycle after its port handshake.
// Handshakes: qm_cmd, rc_rd, cs_done (ready = FIFO not full), sd_op (one register per channel),
//   sd_done and sd_rd_drop (FIFO outputs), sd_free (from a register: the staged slots of a
//   program that leaves without an operation, one per cycle); dh_stg and qm_abort are always
//   accepted; sd_perf_susp is a pulse; sd_rr_wait and sd_rd_wait are levels from registers.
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
    input  wire [                                                    15:0] cfg_pair_hold,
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
    input  wire                                                            dh_stg_sinc,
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
    output wire [                                                     7:0] sd_rd_drop_status,
    // abort broadcast
    input  wire                                                            qm_abort_valid,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // die operations to the channel sequencers (channel c in [c*W +: W])
    output wire [                                              NUM_CH-1:0] sd_op_valid,
    input  wire [                                              NUM_CH-1:0] sd_op_ready,
    output wire [                                            NUM_CH*4-1:0] sd_op_kind,
    output wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] sd_op_ce,
    output wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag,
    output wire [                                           NUM_CH*20-1:0] sd_op_row,
    output wire [                                            NUM_CH*3-1:0] sd_op_cw_start,
    output wire [                                            NUM_CH*4-1:0] sd_op_cw_cnt,
    output wire [                                            NUM_CH*2-1:0] sd_op_code,
    output wire [                                            NUM_CH*4-1:0] sd_op_oset,
    output wire [                                            NUM_CH*2-1:0] sd_op_nreads,
    output wire [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] sd_op_rctx,
    output wire [                                              NUM_CH-1:0] sd_op_rctx_vld,
    output wire [                                            NUM_CH*8-1:0] sd_op_faddr,
    output wire [                                           NUM_CH*32-1:0] sd_op_fdata,
    output wire [                          NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots,
    output wire [                                            NUM_CH*2-1:0] sd_op_cache,
    output wire [                                           NUM_CH*20-1:0] sd_op_nrow,
    output wire [                                              NUM_CH-1:0] sd_op_nrow_vld,
    output wire [                                              NUM_CH-1:0] sd_op_mp,
    output wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag2,
    output wire [                                           NUM_CH*20-1:0] sd_op_row2,
    output wire [                                            NUM_CH*3-1:0] sd_op_cw_start2,
    output wire [                                            NUM_CH*4-1:0] sd_op_cw_cnt2,
    output wire [                          NUM_CH*8*$clog2(BUF_SLOTS)-1:0] sd_op_slots2,
    input  wire [                                  NUM_CH*DIES_PER_CH-1:0] cs_ctx_busy,
    // per die: a re-read or soft read of the die is queued (registered)
    output wire [                                  NUM_CH*DIES_PER_CH-1:0] sd_rr_wait,
    // per die: an eligible read that is not to leave without an operation heads one of the
    // die's read queues (the candidate stage's register); a pending suspend of the die that
    // finds it clear in the sequencer is withdrawn
    output wire [                                  NUM_CH*DIES_PER_CH-1:0] sd_rd_wait,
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
    input  wire [                                              NUM_CH-1:0] cs_done_susp_done,
    // codeword reports of the recovery controller to the queue manager (observed)
    input  wire                                                            rc_cw_valid,
    input  wire                                                            rc_cw_ready,
    input  wire [                                    $clog2(NUM_TAGS)-1:0] rc_cw_tag,
    // suspend events to the register file
    output wire                                                            sd_perf_susp_valid,
    output wire [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] sd_perf_susp_die,
    output wire                                                            sd_perf_susp_cross
);


  // Shared encodings: the scheduler uses a few of the rings, operation kinds and statuses.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  `include "bnf_sched_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && (NUM_TAGS & (NUM_TAGS - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)
  `BNF_ELAB_CHECK(g_chk_planes, NUM_PLANES >= 1)

  // ============================================================================================
  // Wires between the parts
  // ============================================================================================
  // insertion
  wire acc_cmd;
  wire acc_rr;
  wire [RRW-1:0] rr_pick_i;
  wire [EW-1:0] rr_pick_e;
  wire ins_v_q;
  wire ins_upd_q;
  wire [EW-1:0] ins_e_q;
  wire ins_rr_q;
  wire [DIE_W-1:0] ins_die_q;
  wire [1:0] ins_cls_q;
  wire [3:0] ins_kind_q;
  wire [19:0] ins_row_q;
  wire [2:0] ins_cws_q;
  wire [3:0] ins_cwc_q;
  wire [1:0] ins_code_q;
  wire ins_blk_q;
  wire [NE-1:0] ins_match_q;
  wire [NUM_TAGS-1:0] ins_rdm_q;
  wire [1:0] ins_cls_upd;  // the queue class the update stage writes
  // entries
  wire [NE-1:0] e_valid;
  wire [NE-1:0] e_latest;
  wire [NE-1:0] e_abort;
  wire [NE-1:0] e_aged;
  wire [NE*DIE_W-1:0] e_die;
  wire [NE*4-1:0] e_kind;
  wire [NE*20-1:0] e_row;
  wire [NE*12-1:0] e_block;
  wire [NE*3-1:0] e_cws;
  wire [NE*4-1:0] e_cwc;
  wire [NE*2-1:0] e_code;
  wire [NE-1:0] f_elig;
  // A pair's partner is eligible and not aborted: an aborted entry leaves only from its queue's
  // head, so a partner aborted behind the head would otherwise reach the die with the head.
  wire [NE-1:0] f_pair_elig;
  wire [NE-1:0] f_drain;
  // An entry may leave without an operation only once its predecessor-wait bit is clear, so that
  // a same-block chain unwinds in submission order and no predecessor keeps a successor link to
  // an entry that has left.
  wire [NE-1:0] f_free;
  wire [NE-1:0] f_reset;  // a die reset: issued on an offline die, where the rest leave
  wire [NE-1:0] f_stg_wait;  // a program not eligible only because its staging is incomplete
  wire [NE-1:0] f_pred_wait;  // a tag entry that waits for its predecessor's array operation
  wire [NUM_TAGS*8-1:0] t_faddr;
  wire [NUM_TAGS*32-1:0] t_fdata;
  wire [NUM_TAGS*8*SLOT_W-1:0] t_slots;
  wire [NUM_TAGS*8-1:0] t_stg_mask;
  wire [NUM_TAGS-1:0] t_stg_err;
  wire [NUM_TAGS-1:0] t_stg_sinc;
  wire [NUM_TAGS-1:0] t_bg;
  wire [NRR*TAG_W-1:0] r_tag;
  wire [NRR*CTX_W-1:0] r_ctx;
  wire [NRR*4-1:0] r_oset;
  wire [NRR-1:0] r_soft;
  wire [NRR-1:0] r_free;
  // queues and dies
  wire [NDIE*4-1:0] q_ne;
  wire [NDIE*4*EW-1:0] q_head;
  wire [NDIE-1:0] d_busy;
  wire [NDIE-1:0] d_offline;
  wire [NDIE*EW-1:0] d_entry;
  // decision
  wire ex_valid;
  wire [CHW-1:0] ex_ch;
  wire [CEW-1:0] ex_ce;
  wire [1:0] ex_cls;
  wire ex_drain;
  wire [EW-1:0] ex_entry;
  wire ex_aux_q;
  wire ex_aux_res;
  wire [DIE_W-1:0] ex_die = {ex_ch, ex_ce};
  wire ex_aux = ex_valid && ex_aux_q;
  wire ab_recent;
  // An issue decided from the state before an abort's marks is dropped (the entry stays at its
  // head; an aborted one leaves later with ABORTED), so that an aborted command never reaches its
  // die, in whatever cycle of the insertion or arbitration pipeline the abort met it.
  // An entry that leaves from behind its queue's head (a designated dependency entry or an open
  // chain's read) is not popped in a cycle in which its queue takes an insertion (the entry may
  // be the tail that the insertion links to): the decision is dropped and taken again, as after
  // an abort.
  wire ex_mid_q;
  wire ex_mid_drop = ex_mid_q && ins_upd_q && ({ins_die_q, ins_cls_upd} == {ex_die, ex_cls});
  // A decision taken before an insertion changed a queue's head (a re-read goes to the front of
  // its queue, a requeued read to the head) is dropped the same way: the pop takes the head.
  wire q_hins_recent;
  wire ex_issue = ex_valid && !ex_drain && !ex_aux_q && !ab_recent && !ex_mid_drop &&
      !q_hins_recent;
  wire ex_leave = ex_valid && ex_drain && !ex_aux_q && !ex_mid_drop && !q_hins_recent;
  wire ex_pop = ex_issue || ex_leave;
  wire sp_go;  // the suspend or resume decision is confirmed
  wire ex_res = sp_go && ex_aux_res;
  wire [3:0] ex_kind = e_kind[ex_entry*4+:4];
  // dones and reports
  wire dn_acc;
  wire dn_rel;
  wire dn_rq;  // a requeue done: a first read gave its die back (ST_REQUEUE)
  wire [1:0] dn_cls;  // the queue class of the done's entry
  wire rq_busy;
  wire dn_busy_clr;
  wire [3:0] dn_kind;
  wire dn_susp_done;
  wire [7:0] dn_status;
  wire dn_rd_ok;
  wire [NDIE-1:0] rd_rcv;
  wire [NUM_TAGS-1:0] t_rcv;
  wire rc_close;
  wire [TAG_W-1:0] rc_close_tag;
  wire [NUM_TAGS-1:0] e_rd_open;
  wire [DIE_W-1:0] dn_die;
  wire [EW-1:0] dn_entry;
  wire dn_offline;
  wire dn_online;
  wire rep_room;
  wire [NUM_CH-1:0] op_free;
  // suspend controller
  wire [NDIE-1:0] rd_wait;
  wire [NDIE-1:0] rd_head;
  wire [NDIE-1:0] sp_req;
  wire [NDIE-1:0] sp_res;
  wire [NDIE*EW-1:0] sp_entry;
  wire [NDIE-1:0] sp_no_pe;
  wire [NDIE-1:0] sp_no_age;
  wire [NDIE-1:0] sp_no_op;
  wire [NDIE-1:0] rdf_mark;  // a die's suspended operation ended: mark its reads
  wire [NDIE-1:0] rdf_wait;  // a marked read of the die is queued
  wire sp_busy_clr;
  wire [NDIE-1:0] sp_restore;  // a withdrawn suspend's done: the die takes its held entry back
  wire [NDIE-1:0] s_held;
  wire [NDIE*EW-1:0] s_entry;
  // pairing and chaining
  wire [NDIE*4*EW-1:0] q_tail;
  wire [NE*EW-1:0] e_next;
  wire [NDIE*4-1:0] pr_ok;
  wire [NDIE*4*EW-1:0] pr_e2;
  wire [NDIE*4*2-1:0] pr_pos;
  wire [NDIE*4*EW-1:0] pr_prev;
  wire [NDIE-1:0] pr_hold;
  wire [NDIE*4-1:0] w1_v;
  wire [NDIE*4*EW-1:0] w1_e;
  wire [NDIE-1:0] ch_open;
  wire [NDIE-1:0] ch_only;
  wire [NDIE*4-1:0] ch_cls_ok;
  wire [NDIE*2*EW-1:0] ch_e;
  wire [NDIE*2-1:0] ch_mid;
  wire [NE*EW-1:0] e_succ;
  wire [NE-1:0] e_succ_rar;
  // reads behind a program or erase of their block
  wire [NE-1:0] e_queued;
  wire [NE-1:0] e_succ_v;
  wire [NE*2-1:0] e_cls;
  wire [NE-1:0] dp_dep;
  wire [NDIE-1:0] dp_mode;
  wire [NDIE-1:0] dp_stg;
  wire [NDIE-1:0] dp_v;
  wire [NDIE*EW-1:0] dp_e;
  wire [NDIE*2-1:0] dp_cls;
  // intake order: the aged candidates of the candidate stage, registered, and per entry
  // whether none of them is older
  wire [NE-1:0] ac_d;
  wire [NE-1:0] ac_q;
  wire [NE-1:0] e_first;
  wire [NDIE*4-1:0] q_mchg;
  wire [NDIE*4-1:0] q_mins;  // an entry was inserted behind a queue's head
  wire [NDIE*4*EW-1:0] q_rlead;  // the last re-read leading each queue
  wire [NDIE-1:0] d_rrf;  // the die's first reads wait for its re-reads
  wire [NDIE*2-1:0] cn_v;
  wire [NDIE*2*EW-1:0] cn_e;
  wire ex_cn_v;
  wire [EW-1:0] ex_cn_e;
  wire ex_pair_q;
  wire [EW-1:0] ex_e2;
  wire [1:0] ex_pos;
  wire [EW-1:0] ex_prev;
  // A pair is not formed when its queue takes an insertion in the same cycle (the partner may
  // be the tail that the insertion links to).
  wire ex_push_hit = ins_upd_q && ({ins_die_q, ins_cls_upd} == {ex_die, ex_cls});
  wire ex_pair = ex_issue && ex_pair_q && !ex_push_hit;
  wire ex_load = ex_issue || sp_go;
  wire [NDIE-1:0] no_pair = sp_no_pe | ch_open;
  // A write head that dependency mode holds back (it is no dependency entry) is not held for
  // its plane partner either: the hold would only keep the die's dependency entries waiting.
  reg [NDIE-1:0] no_hold;
  integer nd;
  always @(*) begin
    for (nd = 0; nd < NDIE; nd = nd + 1) begin
      no_hold[nd] = dp_mode[nd] && !dp_dep[q_head[(nd*4+{30'd0, CLS_WR})*EW+:EW]];
    end
  end
  wire dn_sub;
  wire [NUM_CH-1:0] pr_sub;
  wire [NUM_CH*EW-1:0] pr_sub_entry;
  // buffered dones (bnf_sched_dnin), to the multi-plane done split and the done arbiter
  wire [NUM_CH-1:0] dbuf_valid;
  wire [NUM_CH-1:0] dbuf_ready;
  wire [NUM_CH*CEW-1:0] dbuf_ce;
  wire [NUM_CH*4-1:0] dbuf_kind;
  wire [NUM_CH*TAG_W-1:0] dbuf_tag2;
  wire [NUM_CH-1:0] dbuf_mp;
  wire [NUM_CH*8-1:0] dbuf_status;
  wire [NUM_CH*32-1:0] dbuf_data;
  wire [NUM_CH-1:0] dbuf_offline;
  wire [NUM_CH-1:0] dbuf_susp_done;
  wire [NUM_CH-1:0] pd_ready;
  wire [NUM_CH*8-1:0] pd_status;
  wire [NUM_CH*32-1:0] pd_data;

  // ============================================================================================
  // Insertion (rules 1, 2)
  // ============================================================================================
  bnf_sched_ins #(
      .NDIE    (NDIE),
      .NUM_TAGS(NUM_TAGS),
      .NRR     (NRR)
  ) u_ins (
      .clk            (clk),
      .rst_n          (rst_n),
      .qm_cmd_valid   (qm_cmd_valid),
      .qm_cmd_ready   (qm_cmd_ready),
      .qm_cmd_tag     (qm_cmd_tag),
      .qm_cmd_ring    (qm_cmd_ring),
      .qm_cmd_kind    (qm_cmd_kind),
      .qm_cmd_die     (qm_cmd_die),
      .qm_cmd_row     (qm_cmd_row),
      .qm_cmd_cw_start(qm_cmd_cw_start),
      .qm_cmd_cw_cnt  (qm_cmd_cw_cnt),
      .qm_cmd_code    (qm_cmd_code),
      .rc_rd_valid    (rc_rd_valid),
      .rc_rd_ready    (rc_rd_ready),
      .rc_rd_tag      (rc_rd_tag),
      .rc_rd_die      (rc_rd_die),
      .rc_rd_row      (rc_rd_row),
      .rc_rd_cw       (rc_rd_cw),
      .rc_rd_code     (rc_rd_code),
      .e_valid        (e_valid),
      .e_latest       (e_latest),
      .e_die          (e_die),
      .e_block        (e_block),
      .r_free         (r_free),
      .t_bg           (t_bg),
      .e_rd_open      (e_rd_open),
      .acc_cmd        (acc_cmd),
      .acc_rr         (acc_rr),
      .rr_pick_i      (rr_pick_i),
      .rr_pick_e      (rr_pick_e),
      .ins_v_q        (ins_v_q),
      .ins_upd_q      (ins_upd_q),
      .ins_e_q        (ins_e_q),
      .ins_rr_q       (ins_rr_q),
      .ins_die_q      (ins_die_q),
      .ins_cls_q      (ins_cls_q),
      .ins_kind_q     (ins_kind_q),
      .ins_row_q      (ins_row_q),
      .ins_cws_q      (ins_cws_q),
      .ins_cwc_q      (ins_cwc_q),
      .ins_code_q     (ins_code_q),
      .ins_blk_q      (ins_blk_q),
      .ins_match_q    (ins_match_q),
      .ins_rdm_q      (ins_rdm_q)
  );

  // ============================================================================================
  // Entries (rules 2-4, 8)
  // ============================================================================================
  bnf_sched_ent #(
      .NDIE     (NDIE),
      .NUM_TAGS (NUM_TAGS),
      .NRR      (NRR),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_ent (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_age_limit (cfg_age_limit),
      .qm_cmd_valid  (qm_cmd_valid),
      .qm_cmd_tag    (qm_cmd_tag),
      .qm_cmd_ring   (qm_cmd_ring),
      .qm_cmd_faddr  (qm_cmd_faddr),
      .qm_cmd_fdata  (qm_cmd_fdata),
      .acc_cmd       (acc_cmd),
      .acc_rr        (acc_rr),
      .rr_pick_i     (rr_pick_i),
      .rr_pick_e     (rr_pick_e),
      .rc_rd_tag     (rc_rd_tag),
      .rc_rd_ctx     (rc_rd_ctx),
      .rc_rd_oset    (rc_rd_oset),
      .rc_rd_soft    (rc_rd_soft),
      .ins_v_q       (ins_v_q),
      .ins_upd_q     (ins_upd_q),
      .ins_cls_q     (ins_cls_q),
      .ins_e_q       (ins_e_q),
      .ins_rr_q      (ins_rr_q),
      .ins_die_q     (ins_die_q),
      .ins_kind_q    (ins_kind_q),
      .ins_row_q     (ins_row_q),
      .ins_cws_q     (ins_cws_q),
      .ins_cwc_q     (ins_cwc_q),
      .ins_code_q    (ins_code_q),
      .ins_blk_q     (ins_blk_q),
      .ins_match_q   (ins_match_q),
      .ins_rdm_q     (ins_rdm_q),
      .ins_cls_upd   (ins_cls_upd),
      .t_rcv         (t_rcv),
      .d_rrf         (d_rrf),
      .d_rdf_mark    (rdf_mark),
      .d_rdf_wait_q  (rdf_wait),
      .rc_close      (rc_close),
      .rc_close_tag  (rc_close_tag),
      .e_rd_open     (e_rd_open),
      .dn_rel        (dn_rel),
      .dn_rq         (dn_rq),
      .dn_cls        (dn_cls),
      .dn_entry      (dn_entry),
      .ex_leave      (ex_leave),
      .ex_entry      (ex_entry),
      .ex_issue      (ex_issue),
      .ex_pair       (ex_pair),
      .ex_e2         (ex_e2),
      .dh_stg_valid  (dh_stg_valid),
      .dh_stg_tag    (dh_stg_tag),
      .dh_stg_cw     (dh_stg_cw),
      .dh_stg_slot   (dh_stg_slot),
      .dh_stg_err    (dh_stg_err),
      .dh_stg_sinc   (dh_stg_sinc),
      .qm_abort_valid(qm_abort_valid),
      .qm_abort_tag  (qm_abort_tag),
      .e_valid       (e_valid),
      .e_latest      (e_latest),
      .e_abort       (e_abort),
      .e_aged        (e_aged),
      .e_die         (e_die),
      .e_kind        (e_kind),
      .e_row         (e_row),
      .e_block       (e_block),
      .e_cws         (e_cws),
      .e_cwc         (e_cwc),
      .e_code        (e_code),
      .e_succ        (e_succ),
      .e_succ_rar    (e_succ_rar),
      .e_queued      (e_queued),
      .e_succ_v      (e_succ_v),
      .e_cls         (e_cls),
      .f_elig        (f_elig),
      .f_drain       (f_drain),
      .f_free        (f_free),
      .f_reset       (f_reset),
      .f_stg_wait    (f_stg_wait),
      .f_pred_wait   (f_pred_wait),
      .t_faddr       (t_faddr),
      .t_fdata       (t_fdata),
      .t_slots       (t_slots),
      .t_stg_mask    (t_stg_mask),
      .t_stg_err     (t_stg_err),
      .t_stg_sinc    (t_stg_sinc),
      .t_bg          (t_bg),
      .r_tag         (r_tag),
      .r_ctx         (r_ctx),
      .r_oset        (r_oset),
      .r_soft        (r_soft),
      .r_free        (r_free),
      .ab_recent     (ab_recent)
  );

  assign dh_stg_ready = 1'b1;

  // ============================================================================================
  // Queues and dies
  // ============================================================================================
  bnf_sched_queue #(
      .NDIE (NDIE),
      .NE   (NE),
      .NTAGS(NUM_TAGS)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .ins_upd_q  (ins_upd_q),
      .ins_die_q  (ins_die_q),
      .ins_cls_q  (ins_cls_upd),
      .ins_e_q    (ins_e_q),
      .ex_pop     (ex_pop),
      .ex_issue   (ex_issue),
      .ex_res     (ex_res),
      .sp_busy_clr(sp_busy_clr),
      .sp_restore (sp_restore),
      .s_entry    (s_entry),
      .ex_die     (ex_die),
      .ex_cls     (ex_cls),
      .ex_entry   (ex_entry),
      .ex_unl     (ex_pair),
      .ex_unl_pos (ex_pos),
      .ex_unl_e   (ex_e2),
      .ex_unl_prev(ex_prev),
      .ex_mid     (ex_mid_q),
      .e_queued   (e_queued),
      .e_die      (e_die),
      .e_cls      (e_cls),
      .q_mchg_q   (q_mchg),
      .dn_rel     (dn_rel),
      .dn_busy_clr(dn_busy_clr),
      .dn_die     (dn_die),
      .dn_offline (dn_offline),
      .dn_online  (dn_online),
      .dn_rq      (dn_rq),
      .dn_rq_busy (dn_rq && !dn_sub),
      .dn_entry   (dn_entry),
      .dn_cls     (dn_cls),
      .rq_busy_q  (rq_busy),
      .q_ne_q     (q_ne),
      .q_head_q   (q_head),
      .q_tail     (q_tail),
      .e_next     (e_next),
      .d_busy_q   (d_busy),
      .d_offline_q(d_offline),
      .d_entry    (d_entry),
      .q_mins_q   (q_mins),
      .q_rlead    (q_rlead),
      .hins_recent(q_hins_recent),
      .d_rrq_q    (sd_rr_wait),
      .d_rrf_q    (d_rrf)
  );

  // ============================================================================================
  // Arbitration (rules 5-7)
  // ============================================================================================
  bnf_sched_pick #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NE         (NE),
      .NTAGS      (NUM_TAGS),
      .NQ_PER_DIE (4)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .q_ne       (q_ne),
      .q_head     (q_head),
      .f_elig     (f_elig),
      .f_drain    (f_drain),
      .f_free     (f_free),
      .f_reset    (f_reset),
      .f_aged     (e_aged),
      .d_busy     (d_busy),
      .d_offline  (d_offline),
      .cs_ctx_busy(cs_ctx_busy),
      .op_free    (op_free),
      .rep_room   (rep_room),
      .cfg_enable (cfg_enable),
      .sp_req     (sp_req),
      .sp_res     (sp_res),
      .sp_entry   (sp_entry),
      .sp_no_pe   (sp_no_pe),
      .sp_no_age  (sp_no_age),
      .sp_no_op   (sp_no_op),
      .rd_wait_q  (rd_wait),
      .rd_head_q  (rd_head),
      .pr_ok      (pr_ok),
      .pr_e2      (pr_e2),
      .pr_pos     (pr_pos),
      .pr_prev    (pr_prev),
      .pr_hold    (pr_hold),
      .ch_only    (ch_only),
      .ch_cls_ok  (ch_cls_ok),
      .ch_e       (ch_e),
      .ch_mid     (ch_mid),
      .cn_v       (cn_v),
      .cn_e       (cn_e),
      .dp_dep     (dp_dep),
      .dp_mode    (dp_mode),
      .dp_stg     (dp_stg),
      .dp_v       (dp_v),
      .dp_e       (dp_e),
      .dp_cls     (dp_cls),
      .e_queued   (e_queued),
      .ac_d       (ac_d),
      .ac_q       (ac_q),
      .e_first    (e_first),
      .ex_valid   (ex_valid),
      .ex_ch      (ex_ch),
      .ex_ce      (ex_ce),
      .ex_cls     (ex_cls),
      .ex_drain   (ex_drain),
      .ex_aux     (ex_aux_q),
      .ex_aux_res (ex_aux_res),
      .ex_entry   (ex_entry),
      .ex_pair    (ex_pair_q),
      .ex_e2      (ex_e2),
      .ex_pos     (ex_pos),
      .ex_prev    (ex_prev),
      .ex_cn_v    (ex_cn_v),
      .ex_cn_e    (ex_cn_e),
      .ex_mid     (ex_mid_q),
      .ex_pop     (ex_pop)
  );

  // The read-waiting register goes to the sequencers as it is (S1): a pending suspend that
  // finds it clear when its command could be sent is withdrawn there.
  assign sd_rd_wait = rd_wait;

  // Intake order of each die's entries, for the oldest of the aged candidates (rule 5)
  bnf_sched_age #(
      .NDIE(NDIE),
      .NE  (NE)
  ) u_age (
      .clk      (clk),
      .rst_n    (rst_n),
      .ins_v_q  (ins_v_q),
      .ins_upd_q(ins_upd_q),
      .ins_die_q(ins_die_q),
      .ins_e_q  (ins_e_q),
      .e_valid  (e_valid),
      .e_die    (e_die),
      .ac_d     (ac_d),
      .ac_q     (ac_q),
      .e_first  (e_first)
  );

  // ============================================================================================
  // Reads behind a program or erase of their block: dependency entries and per-die mode
  // ============================================================================================
  bnf_sched_dep #(
      .NDIE (NDIE),
      .NE   (NE),
      .NTAGS(NUM_TAGS)
  ) u_dep (
      .clk       (clk),
      .rst_n     (rst_n),
      .e_queued  (e_queued),
      .e_kind    (e_kind),
      .e_cls     (e_cls),
      .e_succ    (e_succ),
      .e_succ_v  (e_succ_v),
      .e_die     (e_die),
      .f_elig    (f_elig),
      .f_free    (f_free),
      .f_drain   (f_drain),
      .f_stg_wait(f_stg_wait),
      .dp_dep    (dp_dep),
      .dp_mode_q (dp_mode),
      .dp_stg    (dp_stg),
      .dp_v_q    (dp_v),
      .dp_e_q    (dp_e),
      .dp_cls_q  (dp_cls)
  );

  // ============================================================================================
  // Suspend and resume
  // ============================================================================================
  bnf_sched_susp #(
      .NDIE(NDIE),
      .NE  (NE)
  ) u_susp (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_susp_en       (cfg_susp_en),
      .cfg_susp_reads    (cfg_susp_reads),
      .cfg_susp_time     (cfg_susp_time),
      .d_busy            (d_busy),
      .d_offline         (d_offline),
      .d_entry           (d_entry),
      .rd_wait           (rd_wait),
      .rd_head           (rd_head),
      .rd_rcv            (rd_rcv),
      .rdf_wait          (rdf_wait),
      .ex_issue          (ex_issue),
      .ex_aux            (ex_aux),
      .ex_aux_res        (ex_aux_res),
      .ex_die            (ex_die),
      .ex_kind           (ex_kind),
      .dn_acc            (dn_acc && !dn_sub),
      .dn_die            (dn_die),
      .dn_kind           (dn_kind),
      .dn_susp_done      (dn_susp_done),
      .dn_status         (dn_status),
      .sp_req            (sp_req),
      .sp_res            (sp_res),
      .sp_entry          (sp_entry),
      .sp_no_pe          (sp_no_pe),
      .sp_no_age         (sp_no_age),
      .sp_rdf_mark       (rdf_mark),
      .sp_no_op          (sp_no_op),
      .sp_go             (sp_go),
      .sp_busy_clr       (sp_busy_clr),
      .sp_restore        (sp_restore),
      .s_held            (s_held),
      .s_entry           (s_entry),
      .sd_perf_susp_valid(sd_perf_susp_valid),
      .sd_perf_susp_die  (sd_perf_susp_die),
      .sd_perf_susp_cross(sd_perf_susp_cross)
  );

  // Reads whose codewords are in recovery (a suspended die waits for their re-reads)
  bnf_sched_rtrk #(
      .NDIE    (NDIE),
      .NUM_TAGS(NUM_TAGS)
  ) u_rtrk (
      .clk         (clk),
      .rst_n       (rst_n),
      .dn_rd_ok    (dn_rd_ok),
      .dn_tag      (dn_entry[TAG_W-1:0]),
      .dn_die      (dn_die),
      .dn_cwc      (e_cwc[dn_entry*4+:4]),
      .rc_cw_valid (rc_cw_valid),
      .rc_cw_ready (rc_cw_ready),
      .rc_cw_tag   (rc_cw_tag),
      .rd_rcv      (rd_rcv),
      .t_rcv       (t_rcv),
      .rc_close    (rc_close),
      .rc_close_tag(rc_close_tag)
  );

  // ============================================================================================
  // Done input stage: the sequencers' dones enter a two-word FIFO per channel, so that the
  // done split and the done arbiter start from flops
  // ============================================================================================
  bnf_sched_dnin #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS)
  ) u_dnin (
      .clk              (clk),
      .rst_n            (rst_n),
      .cs_done_valid    (cs_done_valid),
      .cs_done_ready    (cs_done_ready),
      .cs_done_ce       (cs_done_ce),
      .cs_done_kind     (cs_done_kind),
      .cs_done_tag2     (cs_done_tag2),
      .cs_done_mp       (cs_done_mp),
      .cs_done_status   (cs_done_status),
      .cs_done_data     (cs_done_data),
      .cs_done_offline  (cs_done_offline),
      .cs_done_susp_done(cs_done_susp_done),
      .dbuf_valid       (dbuf_valid),
      .dbuf_ready       (dbuf_ready),
      .dbuf_ce          (dbuf_ce),
      .dbuf_kind        (dbuf_kind),
      .dbuf_tag2        (dbuf_tag2),
      .dbuf_mp          (dbuf_mp),
      .dbuf_status      (dbuf_status),
      .dbuf_data        (dbuf_data),
      .dbuf_offline     (dbuf_offline),
      .dbuf_susp_done   (dbuf_susp_done)
  );

  // ============================================================================================
  // Dones and leave reports (rules 7, 9, 10)
  // ============================================================================================
  bnf_sched_rpt #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NRR        (NRR),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_rpt (
      .clk              (clk),
      .rst_n            (rst_n),
      .cs_done_valid    (dbuf_valid),
      .cs_done_ready    (pd_ready),
      .cs_done_ce       (dbuf_ce),
      .cs_done_status   (pd_status),
      .cs_done_data     (pd_data),
      .cs_done_offline  (dbuf_offline),
      .cs_done_kind     (dbuf_kind),
      .cs_done_susp_done(dbuf_susp_done),
      .s_held           (s_held),
      .s_entry          (s_entry),
      .pr_sub           (pr_sub),
      .pr_sub_entry     (pr_sub_entry),
      .dn_sub           (dn_sub),
      .dn_acc           (dn_acc),
      .dn_rel           (dn_rel),
      .dn_rq            (dn_rq),
      .dn_busy_clr      (dn_busy_clr),
      .dn_kind          (dn_kind),
      .dn_susp_done     (dn_susp_done),
      .dn_status        (dn_status),
      .dn_rd_ok         (dn_rd_ok),
      .dn_die           (dn_die),
      .dn_entry         (dn_entry),
      .dn_offline       (dn_offline),
      .dn_online        (dn_online),
      .ex_leave         (ex_leave),
      .ex_entry         (ex_entry),
      .ex_die           (ex_die),
      .rep_room         (rep_room),
      .rq_busy          (rq_busy),
      .d_entry          (d_entry),
      .d_offline        (d_offline),
      .e_abort          (e_abort),
      .e_kind           (e_kind),
      .t_stg_err        (t_stg_err),
      .t_stg_sinc       (t_stg_sinc),
      .t_stg_mask       (t_stg_mask),
      .t_slots          (t_slots),
      .r_ctx            (r_ctx),
      .sd_done_valid    (sd_done_valid),
      .sd_done_ready    (sd_done_ready),
      .sd_done_tag      (sd_done_tag),
      .sd_done_status   (sd_done_status),
      .sd_done_data     (sd_done_data),
      .sd_rd_drop_valid (sd_rd_drop_valid),
      .sd_rd_drop_ready (sd_rd_drop_ready),
      .sd_rd_drop_ctx   (sd_rd_drop_ctx),
      .sd_rd_drop_status(sd_rd_drop_status),
      .sd_free_valid    (sd_free_valid),
      .sd_free_ready    (sd_free_ready),
      .sd_free_slot     (sd_free_slot)
  );

  // ============================================================================================
  // Operation registers, one per channel
  // ============================================================================================
  bnf_sched_opreg #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NRR        (NRR),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_opreg (
      .clk           (clk),
      .rst_n         (rst_n),
      .ex_issue      (ex_issue),
      .ex_aux        (sp_go),
      .ex_aux_res    (ex_aux_res),
      .ex_ch         (ex_ch),
      .ex_ce         (ex_ce),
      .ex_entry      (ex_entry),
      .e_kind        (e_kind),
      .e_row         (e_row),
      .e_cws         (e_cws),
      .e_cwc         (e_cwc),
      .e_code        (e_code),
      .t_faddr       (t_faddr),
      .t_fdata       (t_fdata),
      .t_slots       (t_slots),
      .r_tag         (r_tag),
      .r_ctx         (r_ctx),
      .r_oset        (r_oset),
      .r_soft        (r_soft),
      .op_free       (op_free),
      .sd_op_valid   (sd_op_valid),
      .sd_op_ready   (sd_op_ready),
      .sd_op_kind    (sd_op_kind),
      .sd_op_ce      (sd_op_ce),
      .sd_op_tag     (sd_op_tag),
      .sd_op_row     (sd_op_row),
      .sd_op_cw_start(sd_op_cw_start),
      .sd_op_cw_cnt  (sd_op_cw_cnt),
      .sd_op_code    (sd_op_code),
      .sd_op_oset    (sd_op_oset),
      .sd_op_nreads  (sd_op_nreads),
      .sd_op_rctx    (sd_op_rctx),
      .sd_op_rctx_vld(sd_op_rctx_vld),
      .sd_op_faddr   (sd_op_faddr),
      .sd_op_fdata   (sd_op_fdata),
      .sd_op_slots   (sd_op_slots)
  );

  // ============================================================================================
  // Multi-plane pairing and cache-read chaining
  // ============================================================================================
  assign f_pair_elig = f_elig & ~e_abort;

  bnf_sched_pair #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NRR        (NRR),
      .BUF_SLOTS  (BUF_SLOTS),
      .PAIR_WIN   (4)
  ) u_pair (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_mp_en      (cfg_mp_en),
      .cfg_pair_hold  (cfg_pair_hold),
      .acc_cmd        (acc_cmd),
      .qm_cmd_tag     (qm_cmd_tag),
      .qm_cmd_nopair  (qm_cmd_nopair),
      .q_ne           (q_ne),
      .q_head         (q_head),
      .q_tail         (q_tail),
      .e_next         (e_next),
      .q_mchg         (q_mchg | q_mins),
      .e_valid        (e_valid),
      .e_kind         (e_kind),
      .e_row          (e_row),
      .e_cws          (e_cws),
      .e_cwc          (e_cwc),
      .e_code         (e_code),
      .f_elig         (f_pair_elig),
      .f_stg_wait     (f_stg_wait),
      .f_pred_wait    (f_pred_wait),
      .e_aged         (e_aged),
      .t_slots        (t_slots),
      .no_pair        (no_pair),
      .no_hold        (no_hold),
      .pr_ok          (pr_ok),
      .pr_e2          (pr_e2),
      .pr_pos         (pr_pos),
      .pr_prev        (pr_prev),
      .pr_hold        (pr_hold),
      .q_rlead        (q_rlead),
      .w1_v           (w1_v),
      .w1_e           (w1_e),
      .ex_load        (ex_load),
      .ex_pair        (ex_pair),
      .ex_ch          (ex_ch),
      .ex_e2          (ex_e2),
      .sd_op_mp       (sd_op_mp),
      .sd_op_tag2     (sd_op_tag2),
      .sd_op_row2     (sd_op_row2),
      .sd_op_cw_start2(sd_op_cw_start2),
      .sd_op_cw_cnt2  (sd_op_cw_cnt2),
      .sd_op_slots2   (sd_op_slots2),
      .cs_done_valid  (dbuf_valid),
      .cs_done_ready  (dbuf_ready),
      .cs_done_mp     (dbuf_mp),
      .cs_done_tag2   (dbuf_tag2),
      .cs_done_status (dbuf_status),
      .cs_done_data   (dbuf_data),
      .dn_ready       (pd_ready),
      .dn_status      (pd_status),
      .dn_data        (pd_data),
      .pr_sub         (pr_sub),
      .pr_sub_entry   (pr_sub_entry)
  );

  bnf_sched_chain #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .NRR        (NRR)
  ) u_chain (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_cache_en  (cfg_cache_en),
      .acc_cmd       (acc_cmd),
      .qm_cmd_tag    (qm_cmd_tag),
      .qm_cmd_nocache(qm_cmd_nocache),
      .q_ne          (q_ne),
      .q_head        (q_head),
      .q_tail        (q_tail),
      .e_next        (e_next),
      .w1_v          (w1_v),
      .w1_e          (w1_e),
      .q_mins        (q_mins),
      .e_valid       (e_valid),
      .e_kind        (e_kind),
      .e_row         (e_row),
      .f_elig        (f_elig),
      .e_aged        (e_aged),
      .e_abort       (e_abort),
      .e_queued      (e_queued),
      .e_cls         (e_cls),
      .e_die         (e_die),
      .e_succ        (e_succ),
      .e_succ_rar    (e_succ_rar),
      .sp_no_pe      (sp_no_pe),
      .sp_no_age     (sp_no_age),
      .d_offline     (d_offline),
      .dn_rq         (dn_rq),
      .dn_die        (dn_die),
      .ch_open       (ch_open),
      .ch_only       (ch_only),
      .ch_cls_ok     (ch_cls_ok),
      .ch_e          (ch_e),
      .ch_mid        (ch_mid),
      .cn_v          (cn_v),
      .cn_e          (cn_e),
      .ex_issue      (ex_issue),
      .ex_pop        (ex_pop),
      .ex_load       (ex_load),
      .ex_pair       (ex_pair),
      .ex_ch         (ex_ch),
      .ex_die        (ex_die),
      .ex_cls        (ex_cls),
      .ex_entry      (ex_entry),
      .ex_cn_v       (ex_cn_v),
      .ex_cn_e       (ex_cn_e),
      .sd_op_cache   (sd_op_cache),
      .sd_op_nrow    (sd_op_nrow),
      .sd_op_nrow_vld(sd_op_nrow_vld)
  );

  // Fields that the scheduler does not need (a done names its entry by its die).
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, cs_done_tag};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
