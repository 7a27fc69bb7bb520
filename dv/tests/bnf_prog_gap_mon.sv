// bnf_prog_gap_mon: per-die gaps between programs, for the program throughput test.
//
// A gap of a die runs from the end of one program's array time (the die model's program end)
// to the next 80h to that die on its PHY bus (the start of the next data-in). Inside the
// measurement window each gap is split at milestones that are kept in order (each one at
// least the one before it), so the parts add up to the gap:
//   status    program end -> the sequencer's done of that program (status read and done)
//   staging   -> plane one's page of the die's next program staged (its last DMA report)
//   partner   -> plane two's page staged, if that came before the issue (pairing wait)
//   decision  -> the scheduler's issue of the next program to the sequencer (sd_op)
//   bus       -> the 80h on the bus (the sequencer's bus grant, waiting for another die's
//                segment)
// For the staging part it also keeps, per tag, the DMA job start (qm_h2s) and the first and
// last staging reports, and per die the submission times that the test notes (note_submit),
// so that the staging of a die's next program is split into submission -> DMA job start
// (completion write, firmware, descriptor fetch, tag, DMA job queue) and DMA job start -> last
// report (slots, host reads, encodes). Times are in PHY cycles (5 ns). Per channel it sorts
// every PHY cycle of the window: data-in, command and address, status (data-out) strobes; a
// cycle without strobe while the bus engine executes a micro-op (a timing wait); an idle cycle
// with a die that has ended and reported its program, by the state of that die's next program
// (not yet submitted; submitted but waiting behind other DMA jobs, the staging order; its
// slot allocation waiting, no free slot; host reads outstanding; encodes outstanding, the
// encoder busy; staged but not issued; issued but not yet on the bus); an idle cycle with every
// die in program time; other idle cycles. It observes the DUT's unit-to-unit handshakes by
// hierarchical name (sd_op, cs_done, qm_h2s, dh_stg, dh_alloc, enc_job, enc_done) and each
// channel's PHY interface; it drives nothing.
class bnf_prog_gap_mon extends bnf_phy_tap;

  localparam int NPART = 5;
  // Per-channel classes of a PHY cycle: strobes, then a cycle without strobe while the bus
  // engine executes a micro-op (a timing wait), then idle cycles by what the channel's dies do.
  localparam int NCLS = 13;
  localparam string CLS_NAME[NCLS] = '{
      "data_in",
      "cmd_addr",
      "status",
      "timing_wait",
      "idle_ready_not_submitted",
      "idle_ready_staging_order",
      "idle_ready_no_free_slot",
      "idle_ready_dma_fetch",
      "idle_ready_encoder_busy",
      "idle_ready_staged_not_issued",
      "idle_ready_issued",
      "idle_all_programming",
      "idle_other"
  };
  localparam int C_DIN = 0;
  localparam int C_CMD = 1;
  localparam int C_ST = 2;
  localparam int C_WAIT = 3;
  localparam int C_SUB = 4;
  localparam int C_ORDER = 5;
  localparam int C_SLOT = 6;
  localparam int C_FETCH = 7;
  localparam int C_ENC = 8;
  localparam int C_STAGED = 9;
  localparam int C_ISSUED = 10;
  localparam int C_PROG = 11;
  localparam int C_OTHER = 12;
  localparam int CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam string PART_NAME[NPART] = '{"status", "staging", "partner", "decision", "bus"};

  bnf_env env;
  bit on;  // gaps that end while on is set are counted
  realtime t_on;  // when on was set: gaps that started earlier are not counted

  // Per die: the open gap and its milestones (negative: not yet seen).
  realtime t_end[NUM_DIES];
  realtime t_done[NUM_DIES];
  realtime t_issue[NUM_DIES];
  int issue_tag[NUM_DIES];
  int issue_tag2[NUM_DIES];
  bit issue_mp[NUM_DIES];
  bit gap_open[NUM_DIES];
  int pe_seen[NUM_DIES];
  realtime sub_q[NUM_DIES][$];  // submission times of programs not yet issued
  realtime sub_of_issue[NUM_DIES];

  // Programs of each die not yet issued, as tags in submission order (from the DMA job order).
  int job_die_q[$];  // dies of the submitted programs whose DMA job has not started
  int die_tags[NUM_DIES][$];
  int n_unjobbed[NUM_DIES];  // submitted programs of the die without a DMA job yet
  int alloc_q[$];  // DMA jobs (tags) waiting for their slot allocation, oldest first
  bit tag_alloc[NUM_TAGS];
  int enc_out;  // encoder jobs accepted and not done
  bit alloc_wait;  // the DMA's allocation request is waiting this cycle
  longint unsigned cls_cnt[NUM_CH][NCLS];
  longint unsigned cls_tot[NUM_CH];

  // Per tag: DMA job start and staging reports.
  realtime t_h2s[NUM_TAGS];
  realtime t_stg0[NUM_TAGS];
  realtime t_stg1[NUM_TAGS];
  int n_stg[NUM_TAGS];

  // Sums over the counted gaps (PHY cycles).
  real sum_part[NPART];
  real max_gap;
  real sum_gap;
  real sum_sub_h2s;
  real sum_h2s_stg;
  real sum_stg_span;
  int n_split;
  int n_gap;
  int n_skip;

  // DMA host reads (AXI IDs of the DMA's read range) while on: bursts in flight, R beats, and
  // core cycles with at least one burst in flight.
  int dma_out;
  longint unsigned dma_beats;
  longint unsigned dma_busy;
  longint unsigned dma_cycles;

  function new(bnf_env env);
    super.new();
    this.env = env;
    on = 1'b0;
    foreach (gap_open[d]) begin
      gap_open[d] = 1'b0;
      pe_seen[d]  = 0;
    end
    foreach (n_stg[t]) begin
      n_stg[t] = 0;
      tag_alloc[t] = 1'b0;
    end
    foreach (n_unjobbed[d]) n_unjobbed[d] = 0;
    foreach (cls_cnt[c, k]) cls_cnt[c][k] = 0;
    foreach (cls_tot[c]) cls_tot[c] = 0;
    enc_out = 0;
    alloc_wait = 1'b0;
    foreach (sum_part[k]) sum_part[k] = 0.0;
    max_gap = 0.0;
    sum_gap = 0.0;
    sum_sub_h2s = 0.0;
    sum_h2s_stg = 0.0;
    sum_stg_span = 0.0;
    n_split = 0;
    n_gap = 0;
    n_skip = 0;
    dma_out = 0;
    dma_beats = 0;
    dma_busy = 0;
    dma_cycles = 0;
  endfunction

  static function bit dma_rd_id(logic [AXI_IDW-1:0] id);
    return id >= AXID_DMA_RD0 && id < AXID_DMA_RD0 + AXID_DMA_RD_N;
  endfunction

  function void dma_sample();
    if (on) begin
      dma_cycles++;
      if (dma_out != 0) dma_busy++;
    end
    if (env.axi_vif.arvalid === 1'b1 && env.axi_vif.arready === 1'b1 && dma_rd_id(env.axi_vif.arid))
      dma_out++;
    if (env.axi_vif.rvalid === 1'b1 && env.axi_vif.rready === 1'b1 && dma_rd_id(
            env.axi_vif.rid
        )) begin
      if (on) dma_beats++;
      if (env.axi_vif.rlast === 1'b1 && dma_out > 0) dma_out--;
    end
  endfunction

  function longint unsigned sum_tot();
    longint unsigned n;
    n = 0;
    foreach (cls_tot[c]) n += cls_tot[c];
    return (n != 0) ? n : 1;
  endfunction

  static function real phy(realtime t);
    return real'(t) / PHY_PERIOD_NS;
  endfunction

  function void set_on(bit v);
    on = v;
    if (v) t_on = $realtime;
  endfunction

  // The test submits a program for die d (in submission order per die).
  function void note_submit(int d);
    sub_q[d].push_back($realtime);
    job_die_q.push_back(d);
    n_unjobbed[d]++;
  endfunction

  task run();
    foreach (env.phys[c]) env.phys[c].tap = this;
    fork
      core_loop();
    join_none
  endtask

  // Sampled at the falling edge of the core clock: a handshake seen there transfers at the
  // next rising edge.
  task core_loop();
`ifdef BNF_GLS
    bnf_report::error("prog_gap_mon", "core_loop reads internal signals of bnf_top");
`else
    forever begin
      @(negedge bnf_tb.clk);
      dma_sample();
      if (bnf_tb.u_dut.qm_h2s_valid === 1'b1 && bnf_tb.u_dut.qm_h2s_ready === 1'b1) begin
        int t;
        t = int'(bnf_tb.u_dut.qm_h2s_tag);
        t_h2s[t] = $realtime;
        n_stg[t] = 0;
        tag_alloc[t] = 1'b0;
        alloc_q.push_back(t);
        // The queue manager hands the DMA its programs in submission order (one ring).
        if (job_die_q.size() != 0) begin
          int d;
          d = job_die_q.pop_front();
          die_tags[d].push_back(t);
          n_unjobbed[d]--;
        end
      end
      alloc_wait = bnf_tb.u_dut.dh_alloc_valid === 1'b1 && bnf_tb.u_dut.dh_alloc_ready !== 1'b1;
      if (bnf_tb.u_dut.dh_alloc_valid === 1'b1 && bnf_tb.u_dut.dh_alloc_ready === 1'b1 &&
          alloc_q.size() != 0)
        tag_alloc[alloc_q.pop_front()] = 1'b1;
      if (bnf_tb.u_dut.enc_job_valid === 1'b1 && bnf_tb.u_dut.enc_job_ready === 1'b1) enc_out++;
      if (bnf_tb.u_dut.enc_done_valid === 1'b1 && bnf_tb.u_dut.enc_done_ready === 1'b1 &&
          enc_out > 0)
        enc_out--;
      if (bnf_tb.u_dut.dh_stg_valid === 1'b1 && bnf_tb.u_dut.dh_stg_ready === 1'b1) begin
        int t;
        t = int'(bnf_tb.u_dut.dh_stg_tag);
        if (n_stg[t] == 0) t_stg0[t] = $realtime;
        t_stg1[t] = $realtime;
        n_stg[t]++;
      end
      for (int c = 0; c < NUM_CH; c++) begin
        if (bnf_tb.u_dut.sd_op_valid[c] === 1'b1 && bnf_tb.u_dut.sd_op_ready[c] === 1'b1 &&
            bnf_tb.u_dut.sd_op_kind[4*c+:4] === OPK_PROGRAM) begin
          int d;
          d = c * DIES_PER_CH + int'(bnf_tb.u_dut.sd_op_ce[CE_W*c+:CE_W]);
          t_issue[d] = $realtime;
          issue_tag[d] = int'(bnf_tb.u_dut.sd_op_tag[TAG_W*c+:TAG_W]);
          issue_tag2[d] = int'(bnf_tb.u_dut.sd_op_tag2[TAG_W*c+:TAG_W]);
          issue_mp[d] = bnf_tb.u_dut.sd_op_mp[c] === 1'b1;
          sub_of_issue[d] = (sub_q[d].size() != 0) ? sub_q[d].pop_front() : -1.0;
          if (issue_mp[d] && sub_q[d].size() != 0) void'(sub_q[d].pop_front());
          drop_tag(d, issue_tag[d]);
          if (issue_mp[d]) drop_tag(d, issue_tag2[d]);
        end
        if (bnf_tb.u_dut.cs_done_valid[c] === 1'b1 && bnf_tb.u_dut.cs_done_ready[c] === 1'b1 &&
            bnf_tb.u_dut.cs_done_kind[4*c+:4] === OPK_PROGRAM) begin
          int d;
          d = c * DIES_PER_CH + int'(bnf_tb.u_dut.cs_done_ce[CE_W*c+:CE_W]);
          if (gap_open[d] && t_done[d] < 0.0) t_done[d] = $realtime;
        end
      end
    end
`endif
  endtask

  function void drop_tag(int d, int t);
    foreach (die_tags[d][i]) begin
      if (die_tags[d][i] == t) begin
        die_tags[d].delete(i);
        return;
      end
    end
  endfunction

  // The class of an idle PHY cycle of channel c: a die that has ended its program and reported
  // it waits for its next data-in, and why (its next program's state); else whether every die
  // is in program time.
  function int idle_class(int c);
    bit all_prog;
    all_prog = 1'b1;
    for (int k = 0; k < DIES_PER_CH; k++) begin
      int d;
      d = c * DIES_PER_CH + k;
      if (env.dies[d].busy_kind != bnf_nand_die::BK_PROG) all_prog = 1'b0;
    end
    for (int k = 0; k < DIES_PER_CH; k++) begin
      int d;
      int t;
      d = c * DIES_PER_CH + k;
      if (!gap_open[d] || t_done[d] < 0.0) continue;
      if (t_issue[d] > t_end[d]) return C_ISSUED;
      if (die_tags[d].size() == 0) return (n_unjobbed[d] != 0) ? C_ORDER : C_SUB;
      t = die_tags[d][0];
      if (!tag_alloc[t])
        return alloc_wait && alloc_q.size() != 0 && alloc_q[0] == t ? C_SLOT : C_ORDER;
      if (n_stg[t] < env.fw.cw_per_page) return (enc_out != 0) ? C_ENC : C_FETCH;
      return C_STAGED;
    end
    return all_prog ? C_PROG : C_OTHER;
  endfunction

  // Per channel, each PHY clock (called by the PHY model): program ends of its dies, the class
  // of the cycle, and 80h commands on its bus.
  virtual function void phy_tick(int ch, bit cle, bit ale, bit wen, bit ren, logic [15:0] dq,
                                 logic [DIES_PER_CH-1:0] ce_n, bit exec);
    for (int k = 0; k < DIES_PER_CH; k++) begin
      int d;
      d = ch * DIES_PER_CH + k;
      while (pe_seen[d] < env.dies[d].pe_end_t.size()) begin
        if (env.dies[d].pe_end_kind[pe_seen[d]] == DS_PROGRAM) begin
          gap_open[d] = 1'b1;
          t_end[d] = env.dies[d].pe_end_t[pe_seen[d]];
          t_done[d] = -1.0;
        end
        pe_seen[d]++;
      end
    end
    if (on) begin
      int k;
      if (wen) k = C_DIN;
      else if (cle || ale) k = C_CMD;
      else if (ren) k = C_ST;
      else if (exec) k = C_WAIT;
      else k = idle_class(ch);
      cls_cnt[ch][k]++;
      cls_tot[ch]++;
    end
    if (cle && dq[7:0] === 8'h80) begin
      for (int k = 0; k < DIES_PER_CH; k++) begin
        int d;
        d = ch * DIES_PER_CH + k;
        if (ce_n[k] === 1'b0 && gap_open[d]) begin
          gap_open[d] = 1'b0;
          close_gap(d, $realtime);
        end
      end
    end
  endfunction

  function void close_gap(int d, realtime t_din);
    realtime m  [NPART+1];
    realtime s1;
    realtime s2;
    if (!on || t_end[d] < t_on || t_done[d] < 0.0 || t_issue[d] < t_end[d]) begin
      n_skip++;
      return;
    end
    s1   = (n_stg[issue_tag[d]] != 0) ? t_stg1[issue_tag[d]] : t_issue[d];
    s2   = (issue_mp[d] && n_stg[issue_tag2[d]] != 0) ? t_stg1[issue_tag2[d]] : s1;
    m[0] = t_end[d];
    m[1] = t_done[d];
    m[2] = (s1 > m[1]) ? s1 : m[1];
    m[3] = (s2 > m[2]) ? s2 : m[2];
    if (m[2] > t_issue[d]) m[2] = t_issue[d];
    if (m[3] > t_issue[d]) m[3] = t_issue[d];
    if (m[3] < m[2]) m[3] = m[2];
    m[4] = t_issue[d];
    m[5] = t_din;
    for (int k = 0; k < NPART; k++) sum_part[k] += phy(m[k+1] - m[k]);
    sum_gap += phy(t_din - t_end[d]);
    if (phy(t_din - t_end[d]) > max_gap) max_gap = phy(t_din - t_end[d]);
    n_gap++;
    if (sub_of_issue[d] >= 0.0 && n_stg[issue_tag[d]] != 0) begin
      sum_sub_h2s += phy(t_h2s[issue_tag[d]] - sub_of_issue[d]);
      sum_h2s_stg += phy(t_stg1[issue_tag[d]] - t_h2s[issue_tag[d]]);
      sum_stg_span += phy(t_stg1[issue_tag[d]] - t_stg0[issue_tag[d]]);
      n_split++;
    end
  endfunction

  // Prints the MEASURE lines of the gap split (means over the counted gaps) and of the DMA.
  function void report(string cfg);
    for (int k = 0; k < NCLS; k++) begin
      longint unsigned sum;
      real lo;
      sum = 0;
      lo  = 100.0;
      for (int c = 0; c < NUM_CH; c++) begin
        real p;
        sum += cls_cnt[c][k];
        p = (cls_tot[c] != 0) ? 100.0 * real'(cls_cnt[c][k]) / real'(cls_tot[c]) : 0.0;
        if (p < lo) lo = p;
      end
      $display("MEASURE prog_bus_%s_pct %.2f (%s, %s, lowest channel %.2f)", CLS_NAME[k],
               100.0 * real'(sum) / real'(sum_tot()), cfg, "share of all channels' PHY cycles", lo);
    end
    if (dma_busy != 0)
      $display(
          "MEASURE prog_dma_rd_bytes_per_cycle %.2f (%s, %s %.2f, %s %.0f%%)",
          real'(dma_beats * AXI_SB) / real'(dma_busy),
          cfg,
          "core cycles with a host read in flight; average over the window",
          real'(dma_beats * AXI_SB) / real'(dma_cycles),
          "in flight",
          100.0 * real'(dma_busy) / real'(dma_cycles)
      );
    if (n_gap == 0) begin
      $display("MEASURE prog_gap_count 0 (%s, no gap in the window)", cfg);
      return;
    end
    $display("MEASURE prog_gap_phy %.0f (%s, %s, %0d gaps, longest %.0f)", sum_gap / n_gap, cfg,
             "mean program end to next data-in of a die in PHY cycles", n_gap, max_gap);
    for (int k = 0; k < NPART; k++)
    $display(
        "MEASURE prog_gap_%s_phy %.0f (%s, mean per gap, PHY cycles)",
        PART_NAME[k],
        sum_part[k] / n_gap,
        cfg
    );
    if (n_split != 0) begin
      $display("MEASURE prog_stage_submit_to_job_phy %.0f (%s, %s, mean of %0d)",
               sum_sub_h2s / n_split, cfg, "plane one's program: submission to DMA job start",
               n_split);
      $display("MEASURE prog_stage_job_to_staged_phy %.0f (%s, %s %.0f from the first report)",
               sum_h2s_stg / n_split, cfg, "DMA job start to the last staging report, of which",
               sum_stg_span / n_split);
    end
  endfunction

endclass
