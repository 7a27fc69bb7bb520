// bnf_sched_cs_agent: the channel sequencer of one channel. Takes sd_op_* with random ready,
// holds the die's context busy from the operation until a random time after its done (and at
// random other times while the die is idle), runs each operation for a random time and reports
// it on cs_done_* (valid held until ready) with a random status, random data and, rarely, the
// offline flag; a first read, with kn.rq_pct, the requeue report (it gave its die back). A
// re-read that ends with OK ends its recovery context here. Suspend and resume
// (Channel sequencer page, "Suspend and resume"; Interfaces page, cs_done_susp_done): an
// OPK_SUSPEND for a die running a program or erase either holds it (its time stops; done with
// susp_done 0 after a random delay) or, with kn.sp_cross_pct, finds it finishing (done with
// susp_done 1, then the operation's own done); for a die whose operation has already ended, a
// done with susp_done 1 after that operation's done. Reads sent while suspended run in a
// second context; OPK_RESUME is answered once that context is idle, and the operation's time
// runs again. While suspended, cs_ctx_busy follows the second context and a pending resume.
// A program or erase spends kn.pe_pre_min..pe_pre_max cycles (data-in, command phases) before
// its busy wait, in which its time runs; a suspend taken before then is acted on once the busy
// wait starts. Acting, the agent looks at the die's sd_rd_wait as the sequencer registers it
// (the value of the cycle before): clear, the suspend is withdrawn (no command: done of kind
// OPK_SUSPEND with ABORTED and susp_done 0 at once, the operation runs on and any operation
// for the die before its done is an error); set, it goes to the bus as above.
class bnf_sched_cs_agent;
  sched_vif_t     vif;
  bnf_sched_tags  tags;
  bnf_sched_mon   mon;
  bnf_sched_knobs kn;
  int             ch;

  bit             active      [DIES_PER_CH];
  int             kind        [DIES_PER_CH];
  int             tag         [DIES_PER_CH];
  int             rctx        [DIES_PER_CH];
  bit             rctx_vld    [DIES_PER_CH];
  int             timer       [DIES_PER_CH];
  bit             ctx_busy    [DIES_PER_CH];
  int             ctx_timer   [DIES_PER_CH];
  int             done_q      [          $];  // dies whose operation has ended, in order
  bit             presenting;
  int             pres_ce;
  int             pres_status;
  int             gap;
  int             n_ops;
  int             n_offline;
  int             n_requeue;
  // suspend and resume
  int             sp_state    [DIES_PER_CH];  // 0 none, 1 suspend pending, 2 held, 3 resuming
  bit             sp_after_pe [DIES_PER_CH];  // suspend done due after the operation's done
  bit             sp_cross    [DIES_PER_CH];  // the operation ends inside the suspend window
  int             sp_timer    [DIES_PER_CH];
  bit             r2_active   [DIES_PER_CH];  // the read served while suspended
  int             r2_tag      [DIES_PER_CH];
  int             r2_rctx     [DIES_PER_CH];
  bit             r2_rctx_vld [DIES_PER_CH];
  int             r2_timer    [DIES_PER_CH];
  int             sp_done_q   [          $];  // {withdrawn, susp_done, src, die}: src 1 read,
                                              // 2 suspend, 3 resume
  int             pres_src;
  bit             pres_sdone;
  bit             pres_wdr;
  int             n_sp_held;
  int             n_sp_cross;
  int             n_sp_reads;
  // the busy wait and the withdrawn suspend (n_sp_early: suspends taken before the busy wait)
  int             pre         [DIES_PER_CH];  // cycles left before the operation's busy wait
  bit             sp_mark     [DIES_PER_CH];  // a suspend waits for the busy wait
  bit             rdw_q       [DIES_PER_CH];  // sd_rd_wait of the die, registered
  bit             sp_wdr      [DIES_PER_CH];  // the operation runs on after a withdrawn suspend
  int             sp_cmds     [DIES_PER_CH];  // suspend commands sent to the die's bus
  int             sp_wdrs     [DIES_PER_CH];  // suspends withdrawn
  int             n_sp_early;
  int             n_sp_wdr;

  function new(sched_vif_t vif, bnf_sched_tags tags, bnf_sched_mon mon, bnf_sched_knobs kn, int ch);
    this.vif = vif;
    this.tags = tags;
    this.mon = mon;
    this.kn = kn;
    this.ch = ch;
    n_ops = 0;
    n_offline = 0;
    n_requeue = 0;
    n_sp_early = 0;
    n_sp_wdr = 0;
    for (int d = 0; d < DIES_PER_CH; d++) begin
      sp_cmds[d] = 0;
      sp_wdrs[d] = 0;
    end
    reset();
  endfunction

  function void reset();
    for (int d = 0; d < DIES_PER_CH; d++) begin
      active[d] = 1'b0;
      ctx_busy[d] = 1'b0;
      ctx_timer[d] = 0;
      timer[d] = 0;
    end
    done_q.delete();
    presenting = 1'b0;
    for (int d = 0; d < DIES_PER_CH; d++) begin
      sp_state[d] = 0;
      sp_after_pe[d] = 1'b0;
      sp_cross[d] = 1'b0;
      r2_active[d] = 1'b0;
      pre[d] = 0;
      sp_mark[d] = 1'b0;
      rdw_q[d] = 1'b0;
      sp_wdr[d] = 1'b0;
    end
    sp_done_q.delete();
    pres_src = 0;
    gap = 0;
  endfunction

  function int rand_status(int k);
    if ($urandom_range(99) >= kn.fail_pct) return ST_OK;
    case (k)
      OPK_PROGRAM: return ($urandom_range(1)) ? ST_PROG_FAIL : ST_INT_DATA_ERR;
      OPK_ERASE:   return ($urandom_range(1)) ? ST_ERASE_FAIL : ST_TIMEOUT;
      default:     return ST_TIMEOUT;
    endcase
  endfunction

  // The tag of the done offered now, -1 if none or a re-read.
  function int offered_tag();
    if (presenting && pres_src != 0)
      return (pres_src == 1 && !r2_rctx_vld[pres_ce]) ? r2_tag[pres_ce] : -1;
    if (!presenting || rctx_vld[pres_ce]) return -1;
    return tag[pres_ce];
  endfunction

  task drive(longint cyc);
    // transfers of the last cycle
    if (mon.op_fire[ch] && !sp_take_op()) begin
      int ce;
      ce = int'(vif.sd_op_ce[ch*CE_W+:CE_W]);
      active[ce] = 1'b1;
      kind[ce] = int'(vif.sd_op_kind[ch*4+:4]);
      tag[ce] = int'(vif.sd_op_tag[ch*TAG_W+:TAG_W]);
      rctx[ce] = int'(vif.sd_op_rctx[ch*CTX_W+:CTX_W]);
      rctx_vld[ce] = vif.sd_op_rctx_vld[ch];
      timer[ce] = kn.dur_min + $urandom_range(kn.dur_max - kn.dur_min) *
          ((kind[ce] == OPK_PROGRAM || kind[ce] == OPK_ERASE) ? 2 : 1);
      if (timer[ce] < 1) timer[ce] = 1;
      // (no random draw without pe_pre_max: the other tests keep their random streams)
      pre[ce] = 0;
      if (kn.pe_pre_max > 0 && (kind[ce] == OPK_PROGRAM || kind[ce] == OPK_ERASE))
        pre[ce] = kn.pe_pre_min + $urandom_range(kn.pe_pre_max - kn.pe_pre_min);
      sp_wdr[ce] = 1'b0;
      ctx_busy[ce] = 1'b1;
      ctx_timer[ce] = 0;
      n_ops++;
    end
    if (mon.done_fire[ch] && presenting && pres_src != 0) begin
      sp_done_taken();
    end else if (mon.done_fire[ch] && presenting) begin
      presenting = 1'b0;
      if (sp_after_pe[pres_ce]) begin
        sp_after_pe[pres_ce] = 1'b0;
        sp_done_q.push_back((2 << 8) | (1 << 12) | pres_ce);
      end
      active[pres_ce] = 1'b0;
      sp_wdr[pres_ce] = 1'b0;
      ctx_timer[pres_ce] = $urandom_range(kn.ctx_tail_max);
      if (rctx_vld[pres_ce] && pres_status == ST_OK) tags.rr_end(rctx[pres_ce]);
      gap = $urandom_range(kn.done_gap_max);
    end
    // operations and contexts
    for (int d = 0; d < DIES_PER_CH; d++) begin
      if (active[d] && pre[d] > 0) begin
        pre[d]--;
      end else if (active[d] && timer[d] > 0 && sp_state[d] < 2) begin
        timer[d]--;
        if (timer[d] == 0) done_q.push_back(d);
      end
      if (!active[d] && ctx_busy[d]) begin
        if (ctx_timer[d] > 0) ctx_timer[d]--;
        else ctx_busy[d] = 1'b0;
      end else if (!active[d] && !ctx_busy[d] && kn.spont_pct > 0 && $urandom_range(
              999
          ) < kn.spont_pct * 10) begin
        ctx_busy[d]  = 1'b1;
        ctx_timer[d] = 1 + $urandom_range(kn.spont_max);
      end
      vif.cs_ctx_busy[ch*DIES_PER_CH+d] = ctx_busy[d];
      sp_tick(d);
    end
    // done reports
    if (gap > 0) gap--;
    if (!presenting && gap == 0 && sp_done_q.size() > 0) begin
      sp_present();
    end else if (!presenting && gap == 0 && done_q.size() > 0) begin
      presenting = 1'b1;
      pres_ce = done_q.pop_front();
      pres_status = rand_status(kind[pres_ce]);
      // A first read that gives its die back (Interfaces page, the done interface).
      // (no random draw without rq_pct: the other tests keep their random streams)
      if (kn.rq_pct > 0 && kind[pres_ce] == OPK_READ && !rctx_vld[pres_ce] && $urandom_range(
              99
          ) < kn.rq_pct) begin
        pres_status = ST_REQUEUE;
        n_requeue++;
      end
      vif.cs_done_ce[ch*CE_W+:CE_W] = CE_W'(pres_ce);
      vif.cs_done_kind[ch*4+:4] = 4'(kind[pres_ce]);
      vif.cs_done_tag[ch*TAG_W+:TAG_W] = TAG_W'(tag[pres_ce]);
      vif.cs_done_tag2[ch*TAG_W+:TAG_W] = '0;
      vif.cs_done_mp[ch] = 1'b0;
      vif.cs_done_status[ch*8+:8] = 8'(pres_status);
      vif.cs_done_data[ch*32+:32] = $urandom;
      vif.cs_done_offline[ch] = (kn.offline_pm > 0) && ($urandom_range(999) < kn.offline_pm);
      vif.cs_done_susp_done[ch] = 1'b0;
      if (vif.cs_done_offline[ch]) n_offline++;
    end
    vif.cs_done_valid[ch] = presenting;
    vif.sd_op_ready[ch]   = ($urandom_range(99) < kn.op_ready_pct);
    // the sequencer's register of sd_rd_wait, used in the next cycle
    for (int d = 0; d < DIES_PER_CH; d++) rdw_q[d] = (vif.sd_rd_wait[ch*DIES_PER_CH+d] === 1'b1);
  endtask

  // ------------------------------------------------------------------------------------------
  // Suspend and resume
  // ------------------------------------------------------------------------------------------
  // An operation taken this cycle that is a suspend, a resume or a read while suspended.
  function bit sp_take_op();
    int ce;
    int k;
    ce = int'(vif.sd_op_ce[ch*CE_W+:CE_W]);
    k  = int'(vif.sd_op_kind[ch*4+:4]);
    if (k == OPK_SUSPEND) begin
      sp_wdr[ce] = 1'b0;
      if (active[ce] && (kind[ce] == OPK_PROGRAM || kind[ce] == OPK_ERASE) && timer[ce] > 0) begin
        sp_state[ce] = 1;
        if (pre[ce] > 0) begin
          // not yet in its busy wait: acted on once it is (sp_tick)
          n_sp_early++;
          sp_mark[ce] = 1'b1;
        end else begin
          sp_act(ce);
        end
      end else if (active[ce] && (kind[ce] == OPK_PROGRAM || kind[ce] == OPK_ERASE)) begin
        // finished, its done not yet taken: the suspend's done follows it
        n_sp_cross++;
        sp_after_pe[ce] = 1'b1;
      end else begin
        // nothing to suspend: done at once with susp_done 1
        n_sp_cross++;
        sp_done_q.push_back((2 << 8) | (1 << 12) | ce);
      end
      return 1'b1;
    end
    if (k == OPK_RESUME) begin
      if (sp_state[ce] == 2) begin
        sp_state[ce] = 3;
        sp_timer[ce] = 1 + $urandom_range(kn.sp_lat_max);
      end else begin
        $display("sched cs agent: channel %0d die %0d: resume in suspend state %0d", ch, ce,
                 sp_state[ce]);
        mon.fail("cs agent", $sformatf(
                 "resume for die %0d, which holds no suspended operation", ch * DIES_PER_CH + ce));
      end
      return 1'b1;
    end
    // after a withdrawn suspend the die is busy with its operation until that operation's done
    if (sp_wdr[ce] && sp_state[ce] == 0 && !sp_after_pe[ce]) begin
      mon.fail("cs agent", $sformatf(
               "operation kind %0d for die %0d, whose operation runs on after a withdrawn suspend",
               k,
               ch * DIES_PER_CH + ce
               ));
      return 1'b1;
    end
    // (also a read after a suspend that crossed, while the operation's done is still to come)
    if (sp_state[ce] != 0 || sp_after_pe[ce] ||
        (k == OPK_READ && active[ce] && (kind[ce] == OPK_PROGRAM || kind[ce] == OPK_ERASE))) begin
      if (k != OPK_READ || r2_active[ce]) begin
        mon.fail("cs agent", $sformatf(
                 "operation kind %0d for die %0d during a suspend", k, ch * DIES_PER_CH + ce));
        return 1'b1;
      end
      r2_active[ce] = 1'b1;
      r2_tag[ce] = int'(vif.sd_op_tag[ch*TAG_W+:TAG_W]);
      r2_rctx[ce] = int'(vif.sd_op_rctx[ch*CTX_W+:CTX_W]);
      r2_rctx_vld[ce] = vif.sd_op_rctx_vld[ch];
      r2_timer[ce] = kn.dur_min + $urandom_range(kn.dur_max - kn.dur_min);
      n_sp_reads++;
      n_ops++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // A suspend acted on by the engine in its busy wait (Channel sequencer page, "Suspend and
  // resume"): withdrawn when the registered sd_rd_wait of the die is clear, else sent (held, or
  // crossing the operation's end with kn.sp_cross_pct).
  function void sp_act(int d);
    sp_mark[d] = 1'b0;
    if (!rdw_q[d]) begin
      n_sp_wdr++;
      sp_wdrs[d]++;
      sp_state[d] = 0;
      sp_wdr[d]   = 1'b1;
      sp_done_q.push_back((2 << 8) | (1 << 13) | d);
      return;
    end
    sp_cmds[d]++;
    if ($urandom_range(99) < kn.sp_cross_pct) begin
      // the operation ends inside the suspend window
      n_sp_cross++;
      sp_cross[d] = 1'b1;
      sp_timer[d] = 1 + $urandom_range(kn.sp_lat_max);
    end else begin
      n_sp_held++;
      sp_cross[d] = 1'b0;
      sp_timer[d] = 1 + $urandom_range(kn.sp_lat_max);
    end
  endfunction

  // Per cycle and die: the busy wait's start, the suspend's latency, the read's time, the
  // resume.
  function void sp_tick(int d);
    if (sp_mark[d] && pre[d] == 0) sp_act(d);
    if (sp_state[d] == 1 && !sp_mark[d] && !sp_after_pe[d] && sp_timer[d] > 0) begin
      sp_timer[d]--;
      if (sp_timer[d] == 0 && (sp_cross[d] || !active[d] || timer[d] == 0)) begin
        // finished in the window: done with susp_done 1, then the operation's own done
        sp_done_q.push_back((2 << 8) | (1 << 12) | d);
        if (active[d] && timer[d] > 1) timer[d] = 1;
        sp_cross[d] = 1'b0;
      end else if (sp_timer[d] == 0) begin
        sp_state[d] = 2;
        sp_done_q.push_back((2 << 8) | d);
      end
    end
    if (r2_active[d] && r2_timer[d] > 0 && (sp_state[d] != 1 || sp_after_pe[d])) begin
      r2_timer[d]--;
      if (r2_timer[d] == 0) sp_done_q.push_back((1 << 8) | d);
    end
    if (sp_state[d] == 3 && !r2_active[d] && sp_timer[d] > 0) begin
      sp_timer[d]--;
      if (sp_timer[d] == 0) sp_done_q.push_back((3 << 8) | d);
    end
    // while suspended the sequencer's active context is the second one
    if (sp_state[d] >= 1 && !sp_after_pe[d])
      vif.cs_ctx_busy[ch*DIES_PER_CH+d] = r2_active[d] || sp_state[d] == 3;
    else if (r2_active[d]) vif.cs_ctx_busy[ch*DIES_PER_CH+d] = 1'b1;
  endfunction

  function void sp_present();
    int v;
    int d;
    v = sp_done_q.pop_front();
    d = v & 8'hFF;
    presenting = 1'b1;
    pres_ce = d;
    pres_src = (v >> 8) & 3;
    pres_sdone = v[12];
    pres_wdr = v[13];
    vif.cs_done_ce[ch*CE_W+:CE_W] = CE_W'(d);
    vif.cs_done_tag2[ch*TAG_W+:TAG_W] = '0;
    vif.cs_done_mp[ch] = 1'b0;
    vif.cs_done_offline[ch] = 1'b0;
    vif.cs_done_susp_done[ch] = 1'b0;
    vif.cs_done_data[ch*32+:32] = $urandom;
    pres_status = ST_OK;
    case (pres_src)
      1: begin
        pres_status = rand_status(OPK_READ);
        vif.cs_done_kind[ch*4+:4] = 4'(OPK_READ);
        vif.cs_done_tag[ch*TAG_W+:TAG_W] = TAG_W'(r2_tag[d]);
      end
      2: begin
        vif.cs_done_kind[ch*4+:4] = 4'(OPK_SUSPEND);
        vif.cs_done_tag[ch*TAG_W+:TAG_W] = TAG_W'(tag[d]);
        vif.cs_done_susp_done[ch] = pres_sdone;
        if (pres_wdr) pres_status = ST_ABORTED;
      end
      default: begin
        vif.cs_done_kind[ch*4+:4] = 4'(OPK_RESUME);
        vif.cs_done_tag[ch*TAG_W+:TAG_W] = TAG_W'(tag[d]);
      end
    endcase
    vif.cs_done_status[ch*8+:8] = 8'(pres_status);
  endfunction

  function void sp_done_taken();
    int d;
    d = pres_ce;
    presenting = 1'b0;
    gap = $urandom_range(kn.done_gap_max);
    case (pres_src)
      1: begin
        r2_active[d] = 1'b0;
        if (r2_rctx_vld[d] && pres_status == ST_OK) tags.rr_end(r2_rctx[d]);
      end
      2: begin
        // held: stays suspended; crossed: nothing more (the operation's done is separate)
        if (pres_sdone) sp_state[d] = 0;
      end
      default: begin
        sp_state[d] = 0;
      end
    endcase
    pres_src = 0;
  endfunction
endclass
