// bnf_sched_pair_chk: bound checker of the die scheduler's multi-plane pairing and cache-read
// chaining (bnf_sched).
//
// Checks, at each pair decision, that both entries are valid and eligible tag entries of one die
// and one kind (read, program or erase) on opposite planes, the same page for reads and
// programs, with at most 8 codewords for a read pair; at each accepted operation with mp = 1,
// that tag and tag2 differ, the planes differ, reads and programs name one page, and cache is
// CACHE_NONE; and per die, from the sd_op handshakes, that chained reads form CACHE_FIRST, any
// number of CACHE_NEXT, then CACHE_LAST, all reads (mp = 0, nreads = 1, no re-read context) on
// one plane, with no other operation of the die between them. An operation outside the chain
// is allowed only after an abort since the chain opened (the chain's successor may have been
// aborted) or on a die that went offline (the sequencer's die reset closed the chain); a done
// with the requeue report (a chained read that gave its die back) closes the chain. A read
// issued from behind its queue's head (ex_mid) is a valid, eligible, unaborted tag read of a
// read queue of its die, not the head, on the plane of the die's open chain, and goes as
// CACHE_NEXT or CACHE_LAST. The successor row: nrow_vld exactly with CACHE_FIRST and
// CACHE_NEXT, nrow on the read's plane, and both held until ready; pairing hold: set only with cfg_mp_en and a nonzero cfg_pair_hold, at
// most cfg_pair_hold eligible cycles per head, and no program issued from a candidate computed
// while its die's hold was set. At the end of the simulation it prints the number of
// multi-plane operations and chained reads.
module bnf_sched_pair_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int CEW         = 2,
    parameter int NUM_TAGS    = 64,
    parameter int NE          = 80,
    parameter int EW          = 7,
    parameter int DIE_W       = 5,
    parameter int NDIE        = NUM_CH * DIES_PER_CH
) (
    input logic                               clk,
    input logic                               rst_n,
    // pair decisions
    input logic                               ex_pair,
    input logic [                     EW-1:0] ex_entry,
    input logic [                     EW-1:0] ex_e2,
    input logic [                     NE-1:0] e_valid,
    input logic [                     NE-1:0] f_elig,
    input logic [               NE*DIE_W-1:0] e_die,
    input logic [                   NE*4-1:0] e_kind,
    input logic [                  NE*20-1:0] e_row,
    input logic [                   NE*4-1:0] e_cwc,
    // pairing hold
    input logic                               cfg_mp_en,
    input logic [                       15:0] cfg_pair_hold,
    input logic [                   NDIE-1:0] pr_hold,
    input logic [                 NDIE*4-1:0] q_ne,
    input logic [              NDIE*4*EW-1:0] q_head,
    input logic                               ex_issue,
    input logic [                        1:0] ex_cls,
    input logic [                  DIE_W-1:0] ex_die,
    // chain reads issued from behind their queue's head
    input logic                               ex_mid,
    input logic [                     NE-1:0] e_abort,
    // operations to the sequencers
    input logic [                 NUM_CH-1:0] sd_op_valid,
    input logic [                 NUM_CH-1:0] sd_op_ready,
    input logic [               NUM_CH*4-1:0] sd_op_kind,
    input logic [             NUM_CH*CEW-1:0] sd_op_ce,
    input logic [NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag,
    input logic [NUM_CH*$clog2(NUM_TAGS)-1:0] sd_op_tag2,
    input logic [              NUM_CH*20-1:0] sd_op_row,
    input logic [              NUM_CH*20-1:0] sd_op_row2,
    input logic [               NUM_CH*2-1:0] sd_op_nreads,
    input logic [                 NUM_CH-1:0] sd_op_rctx_vld,
    input logic [               NUM_CH*2-1:0] sd_op_cache,
    input logic [              NUM_CH*20-1:0] sd_op_nrow,
    input logic [                 NUM_CH-1:0] sd_op_nrow_vld,
    input logic [                 NUM_CH-1:0] sd_op_mp,
    // dones (offline) and aborts
    input logic [                 NUM_CH-1:0] cs_done_valid,
    input logic [                 NUM_CH-1:0] cs_done_ready,
    input logic [             NUM_CH*CEW-1:0] cs_done_ce,
    input logic [                 NUM_CH-1:0] cs_done_offline,
    input logic [               NUM_CH*8-1:0] cs_done_status,
    input logic                               qm_abort_valid
);

  import bnf_chk_pkg::chk_fail;

  localparam int TAG_W = $clog2(NUM_TAGS);
  // Operation kinds and cache fields (the Interfaces page, OPK_* and CACHE_*)
  localparam logic [3:0] K_READ = 4'd0;
  localparam logic [3:0] K_PROGRAM = 4'd1;
  localparam logic [3:0] K_ERASE = 4'd2;
  localparam logic [1:0] C_NONE = 2'd0;
  localparam logic [1:0] C_FIRST = 2'd1;
  localparam logic [1:0] C_NEXT = 2'd2;
  localparam logic [1:0] C_LAST = 2'd3;
  // Done status of a read that gave its die back (the Interfaces page, the done interface)
  localparam logic [7:0] ST_RQ = 8'h0C;

  // ------------------------------------------------------------------ pair decisions
  always @(posedge clk) begin
    if (rst_n && ex_pair) begin
      logic [ 3:0] k1;
      logic [ 3:0] k2;
      logic [19:0] r1;
      logic [19:0] r2;
      k1 = e_kind[int'(ex_entry)*4+:4];
      k2 = e_kind[int'(ex_e2)*4+:4];
      r1 = e_row[int'(ex_entry)*20+:20];
      r2 = e_row[int'(ex_e2)*20+:20];
      if (int'(ex_entry) >= NUM_TAGS || int'(ex_e2) >= NUM_TAGS || ex_entry == ex_e2)
        chk_fail($sformatf("%m: pair of entries %0d and %0d", ex_entry, ex_e2));
      if (!e_valid[ex_entry] || !e_valid[ex_e2] || !f_elig[ex_entry] || !f_elig[ex_e2])
        chk_fail($sformatf(
                 "%m: pair %0d, %0d with an entry not valid or not eligible", ex_entry, ex_e2));
      if (e_die[int'(ex_entry)*DIE_W+:DIE_W] != e_die[int'(ex_e2)*DIE_W+:DIE_W])
        chk_fail($sformatf("%m: pair %0d, %0d to two dies", ex_entry, ex_e2));
      if (k1 != k2 || !(k1 == K_READ || k1 == K_PROGRAM || k1 == K_ERASE))
        chk_fail($sformatf("%m: pair %0d, %0d of kinds %0d and %0d", ex_entry, ex_e2, k1, k2));
      if (r1[8] == r2[8]) chk_fail($sformatf("%m: pair %0d, %0d on one plane", ex_entry, ex_e2));
      if (k1 != K_ERASE && r1[7:0] != r2[7:0])
        chk_fail($sformatf("%m: pair %0d, %0d of two pages", ex_entry, ex_e2));
      if (k1 == K_READ && (int'(e_cwc[int'(ex_entry)*4+:4]) + int'(e_cwc[int'(ex_e2)*4+:4])) > 8)
        chk_fail($sformatf("%m: read pair %0d, %0d of more than 8 codewords", ex_entry, ex_e2));
    end
  end

  // ------------------------------------------------------------------ pairing hold
  // The arbitration stages take a candidate computed in cycle t to their decision (ex_*) in
  // cycle t + 3 (bnf_sched_pick: candidate, channel and decision registers).
  localparam int PICK_LAT = 3;
  localparam logic [1:0] CLS_WR = 2'd2;
  logic [PICK_LAT-1:0] hold_hist[NDIE];
  logic [EW-1:0] hold_head[NDIE];
  int unsigned hold_cnt[NDIE];
  logic cfg_hold_on_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_hold_on_q <= 1'b0;
      for (int d = 0; d < NDIE; d++) begin
        hold_hist[d] <= '0;
        hold_cnt[d]  <= 0;
        hold_head[d] <= '0;
      end
    end else begin
      cfg_hold_on_q <= cfg_mp_en && cfg_pair_hold != 16'd0;
      for (int d = 0; d < NDIE; d++) begin
        logic [EW-1:0] h;
        int q;
        q = d * 4 + int'(CLS_WR);
        h = q_head[q*EW+:EW];
        hold_hist[d] <= {hold_hist[d][PICK_LAT-2:0], pr_hold[d]};
        // the hold register follows the configuration of the cycle before
        if (pr_hold[d] && !cfg_hold_on_q)
          chk_fail($sformatf("%m: die %0d write head held with the pairing hold off", d));
        if (!q_ne[q] || h != hold_head[d]) begin
          hold_head[d] <= h;
          hold_cnt[d]  <= 0;
        end else if (pr_hold[d] && f_elig[h]) begin
          hold_cnt[d] <= hold_cnt[d] + 1;
          if (hold_cnt[d] + 1 > int'(cfg_pair_hold))
            chk_fail($sformatf(
                     "%m: die %0d write head %0d held for more than %0d eligible cycles",
                     d,
                     h,
                     cfg_pair_hold
                     ));
        end
      end
      if (ex_issue && ex_cls == CLS_WR && hold_hist[ex_die][PICK_LAT-1])
        chk_fail($sformatf("%m: program to die %0d from a candidate of a held cycle", ex_die));
    end
  end

  // ------------------------------------------------------------------ operations and chains
  logic [NDIE-1:0] open;  // a chain is open (FIRST or NEXT sent, LAST not yet)
  logic [NDIE-1:0] plane;
  logic [NDIE-1:0] loose;  // an abort or offline since the chain opened
  int unsigned n_mp_ops;  // accepted operations with mp = 1
  int unsigned n_chain_ops;  // accepted reads with cache != CACHE_NONE
  int unsigned n_mid_ops;  // chain reads issued from behind their queue's head
  logic [NUM_CH-1:0] mid_pend;  // the channel's next operation is such a read

  // A read from behind its queue's head, at its decision (C4).
  always @(posedge clk) begin
    if (rst_n && ex_mid) begin
      int q;
      q = int'(ex_die) * 4 + int'(ex_cls);
      if (!(ex_cls == 2'd0 || ex_cls == 2'd1) || int'(ex_entry) >= NUM_TAGS ||
          e_kind[ex_entry*4+:4] != K_READ || !e_valid[ex_entry] || !f_elig[ex_entry] ||
          e_abort[ex_entry] || e_die[ex_entry*DIE_W+:DIE_W] != ex_die)
        chk_fail($sformatf(
                 "%m: entry %0d issued from behind a head is no chainable read of die %0d",
                 ex_entry,
                 ex_die
                 ));
      if (!q_ne[q] || q_head[q*EW+:EW] == ex_entry)
        chk_fail(
            $sformatf(
            "%m: entry %0d issued as behind the head of its queue, but it is the head", ex_entry));
      if (!open[ex_die] || e_row[ex_entry*20+8] != plane[ex_die])
        chk_fail($sformatf(
                 "%m: entry %0d issued from behind a head outside a chain on its plane", ex_entry));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open     <= '0;
      loose    <= '0;
      mid_pend <= '0;
    end else begin
      if (ex_mid) begin
        mid_pend[int'(ex_die)/DIES_PER_CH] <= 1'b1;
        n_mid_ops++;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (sd_op_valid[c] && sd_op_ready[c]) begin
          if (sd_op_mp[c]) n_mp_ops++;
          if (sd_op_cache[c*2+:2] != C_NONE) n_chain_ops++;
        end
      end
      if (qm_abort_valid) loose <= '1;
      for (int c = 0; c < NUM_CH; c++) begin
        if (cs_done_valid[c] && cs_done_ready[c] && cs_done_offline[c])
          loose[c*DIES_PER_CH+int'(cs_done_ce[c*CEW+:CEW])] <= 1'b1;
      end
      // A read that gave its die back (requeue report) closes the die's chain (C5): the next
      // operation of the die starts outside any chain. Its die is busy until it is requeued,
      // so no operation of the die is accepted in the same cycle.
      for (int c = 0; c < NUM_CH; c++) begin
        if (cs_done_valid[c] && cs_done_ready[c] && cs_done_status[c*8+:8] == ST_RQ)
          open[c*DIES_PER_CH+int'(cs_done_ce[c*CEW+:CEW])] <= 1'b0;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (sd_op_valid[c] && sd_op_ready[c]) begin
          int d;
          logic [3:0] k;
          logic [1:0] ca;
          logic [19:0] r;
          logic chain_rd;
          d = c * DIES_PER_CH + int'(sd_op_ce[c*CEW+:CEW]);
          k = sd_op_kind[c*4+:4];
          ca = sd_op_cache[c*2+:2];
          r = sd_op_row[c*20+:20];
          chain_rd = k == K_READ && !sd_op_mp[c] && sd_op_nreads[c*2+:2] == 2'd1 &&
              !sd_op_rctx_vld[c];
          if (sd_op_mp[c]) begin
            logic [19:0] r2;
            r2 = sd_op_row2[c*20+:20];
            if (ca != C_NONE) chk_fail($sformatf("%m: multi-plane operation with cache %0d", ca));
            if (sd_op_tag[c*TAG_W+:TAG_W] == sd_op_tag2[c*TAG_W+:TAG_W])
              chk_fail($sformatf("%m: multi-plane operation with tag2 = tag"));
            if (r[8] == r2[8]) chk_fail($sformatf("%m: multi-plane operation on one plane"));
            if (k != K_ERASE && r[7:0] != r2[7:0])
              chk_fail($sformatf("%m: multi-plane operation of two pages"));
            if (!(k == K_READ || k == K_PROGRAM || k == K_ERASE))
              chk_fail($sformatf("%m: multi-plane operation of kind %0d", k));
          end
          if (ca != C_NONE && !chain_rd)
            chk_fail($sformatf("%m: cache %0d on an operation that cannot chain (die %0d)", ca, d));
          if (sd_op_nrow_vld[c] != (ca == C_FIRST || ca == C_NEXT))
            chk_fail($sformatf("%m: nrow_vld %0d with cache %0d (die %0d)", sd_op_nrow_vld[c], ca, d
                     ));
          else if (sd_op_nrow_vld[c] && sd_op_nrow[c*20+8] != r[8])
            chk_fail($sformatf("%m: successor row of a chained read on the other plane (die %0d)", d
                     ));
          if (open[d]) begin
            if (!(ca == C_NEXT || ca == C_LAST)) begin
              if (!loose[d])
                chk_fail($sformatf("%m: kind %0d cache %0d to die %0d inside a chain", k, ca, d));
            end else if (r[8] != plane[d]) begin
              chk_fail($sformatf("%m: chained read to die %0d on the other plane", d));
            end
          end else if (ca == C_NEXT || ca == C_LAST) begin
            chk_fail($sformatf("%m: cache %0d to die %0d without an open chain", ca, d));
          end
          if (mid_pend[c] && !(ca == C_NEXT || ca == C_LAST))
            chk_fail($sformatf("%m: read from behind a head sent with cache %0d (die %0d)", ca, d));
          mid_pend[c] <= 1'b0;
          open[d] <= (ca == C_FIRST) || (ca == C_NEXT);
          if (ca == C_FIRST) begin
            plane[d] <= r[8];
            loose[d] <= 1'b0;
          end
        end
      end
    end
  end

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc++) begin : g_hold
      a_nrow_hold :
      assert property (@(posedge clk) disable iff (!rst_n)
          sd_op_valid[gc] && !sd_op_ready[gc] |=> $stable(
          sd_op_nrow_vld[gc]
      ) && $stable(
          sd_op_nrow[gc*20+:20]
      ))
      else chk_fail($sformatf("%m: successor row of channel %0d changed before ready", gc));
    end
  endgenerate

  initial begin
    n_mp_ops = 0;
    n_chain_ops = 0;
    n_mid_ops = 0;
  end

  final
    $display(
        "%m: %0d multi-plane operations, %0d chained reads, %0d of them from behind a head",
        n_mp_ops,
        n_chain_ops,
        n_mid_ops
    );

endmodule

bind bnf_sched bnf_sched_pair_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .CEW        (CEW),
    .NUM_TAGS   (NUM_TAGS),
    .NE         (NE),
    .EW         (EW),
    .DIE_W      (DIE_W)
) u_bnf_sched_pair_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ex_pair        (ex_pair),
    .ex_entry       (ex_entry),
    .ex_e2          (ex_e2),
    .e_valid        (e_valid),
    .f_elig         (f_elig),
    .e_die          (e_die),
    .e_kind         (e_kind),
    .e_row          (e_row),
    .e_cwc          (e_cwc),
    .cfg_mp_en      (cfg_mp_en),
    .cfg_pair_hold  (cfg_pair_hold),
    .pr_hold        (pr_hold),
    .q_ne           (q_ne),
    .q_head         (q_head),
    .ex_issue       (ex_issue),
    .ex_cls         (ex_cls),
    .ex_die         (ex_die),
    // chain reads only: a designated dependency entry (write or erase class) also leaves from
    // behind its head
    .ex_mid         (ex_issue && ex_mid_q && !ex_cls[1]),
    .e_abort        (e_abort),
    .sd_op_valid    (sd_op_valid),
    .sd_op_ready    (sd_op_ready),
    .sd_op_kind     (sd_op_kind),
    .sd_op_ce       (sd_op_ce),
    .sd_op_tag      (sd_op_tag),
    .sd_op_tag2     (sd_op_tag2),
    .sd_op_row      (sd_op_row),
    .sd_op_row2     (sd_op_row2),
    .sd_op_nreads   (sd_op_nreads),
    .sd_op_rctx_vld (sd_op_rctx_vld),
    .sd_op_cache    (sd_op_cache),
    .sd_op_nrow     (sd_op_nrow),
    .sd_op_nrow_vld (sd_op_nrow_vld),
    .sd_op_mp       (sd_op_mp),
    .cs_done_valid  (cs_done_valid),
    .cs_done_ready  (cs_done_ready),
    .cs_done_ce     (cs_done_ce),
    .cs_done_offline(cs_done_offline),
    .cs_done_status (cs_done_status),
    .qm_abort_valid (qm_abort_valid)
);
