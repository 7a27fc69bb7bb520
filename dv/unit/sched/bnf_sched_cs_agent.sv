// bnf_sched_cs_agent: the channel sequencer of one channel. Takes sd_op_* with random ready,
// holds the die's context busy from the operation until a random time after its done (and at
// random other times while the die is idle), runs each operation for a random time and reports
// it on cs_done_* (valid held until ready) with a random status, random data and, rarely, the
// offline flag. A re-read that ends with OK ends its recovery context here.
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

  function new(sched_vif_t vif, bnf_sched_tags tags, bnf_sched_mon mon, bnf_sched_knobs kn, int ch);
    this.vif = vif;
    this.tags = tags;
    this.mon = mon;
    this.kn = kn;
    this.ch = ch;
    n_ops = 0;
    n_offline = 0;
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
    if (!presenting || rctx_vld[pres_ce]) return -1;
    return tag[pres_ce];
  endfunction

  task drive(longint cyc);
    // transfers of the last cycle
    if (mon.op_fire[ch]) begin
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
      ctx_busy[ce]  = 1'b1;
      ctx_timer[ce] = 0;
      n_ops++;
    end
    if (mon.done_fire[ch] && presenting) begin
      presenting = 1'b0;
      active[pres_ce] = 1'b0;
      ctx_timer[pres_ce] = $urandom_range(kn.ctx_tail_max);
      if (rctx_vld[pres_ce] && pres_status == ST_OK) tags.rr_end(rctx[pres_ce]);
      gap = $urandom_range(kn.done_gap_max);
    end
    // operations and contexts
    for (int d = 0; d < DIES_PER_CH; d++) begin
      if (active[d] && timer[d] > 0) begin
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
    end
    // done reports
    if (gap > 0) gap--;
    if (!presenting && gap == 0 && done_q.size() > 0) begin
      presenting = 1'b1;
      pres_ce = done_q.pop_front();
      pres_status = rand_status(kind[pres_ce]);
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
  endtask
endclass
