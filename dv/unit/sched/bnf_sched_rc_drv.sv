// bnf_sched_rc_drv: the recovery controller side: re-read requests on rc_rd_* for reads whose
// operation has been issued (same die and row, one codeword, a random offset set, some soft),
// each with its own recovery context, and the drop reports of sd_rd_drop_* with random ready.
// Requests are offered while the free list may be empty, so the hold-off is exercised. The
// codeword reports of rc_cw_* (which the unit observes): once a read's done with OK has been
// taken and its re-reads have ended, each of its codewords is reported after a random delay,
// with random ready of the queue manager side.
class bnf_sched_rc_drv;
  sched_vif_t     vif;
  bnf_sched_tags  tags;
  bnf_sched_mon   mon;
  bnf_sched_knobs kn;
  bit             busy;
  int             cur_tag;
  int             cur_ctx;
  longint         next_at                               [NUM_TAGS];
  int             n_req;
  int             n_holdoff;  // cycles a request waited
  bit             cw_busy;
  int             cw_tag;
  longint         cw_at                                 [NUM_TAGS];
  int             n_cw;  // codeword reports

  function new(sched_vif_t vif, bnf_sched_tags tags, bnf_sched_mon mon, bnf_sched_knobs kn);
    this.vif = vif;
    this.tags = tags;
    this.mon = mon;
    this.kn = kn;
    n_req = 0;
    n_holdoff = 0;
    n_cw = 0;
    reset();
  endfunction

  function void reset();
    busy = 1'b0;
    cw_busy = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      next_at[t] = -1;
      cw_at[t]   = -1;
    end
  endfunction

  // A read's codewords are reported once its done is taken and no re-read of it is to come.
  function bit cw_due(int t);
    return tags.state[t] == bnf_sched_tags::T_QUEUED && tags.done_seen[t] && tags.cw_left[t] > 0 &&
        tags.rr_out[t] == 0 && (tags.rr_left[t] == 0 || tags.aborted[t]);
  endfunction

  task drive_cw(longint cyc);
    if (mon.cw_fire && cw_busy) begin
      cw_busy = 1'b0;
      n_cw++;
      cw_at[cw_tag] = cyc + $urandom_range(kn.cw_gap_max);
    end
    if (!cw_busy) begin
      for (int t = 0; t < NUM_TAGS && !cw_busy; t++) begin
        if (!cw_due(t)) begin
          cw_at[t] = -1;
        end else if (cw_at[t] < 0) begin
          cw_at[t] = cyc + 1 + $urandom_range(kn.cw_dly_max);
        end else if (cyc >= cw_at[t]) begin
          cw_busy = 1'b1;
          cw_tag  = t;
        end
      end
    end
    vif.rc_cw_valid = cw_busy;
    vif.rc_cw_tag   = cw_busy ? TAG_W'(cw_tag) : TAG_W'($urandom);
    vif.rc_cw_ready = ($urandom_range(99) < kn.cw_ready_pct);
  endtask

  task drive(longint cyc);
    if (mon.rr_fire && busy) begin
      busy = 1'b0;
      next_at[cur_tag] = cyc + 1 + $urandom_range(kn.rr_gap_max);
      n_req++;
    end else if (busy) begin
      n_holdoff++;
    end
    if (!busy) begin
      for (int t = 0; t < NUM_TAGS && !busy; t++) begin
        if (tags.state[t] == bnf_sched_tags::T_QUEUED && tags.issued[t] && tags.rr_left[t] > 0 &&
            !tags.aborted[t]) begin
          if (next_at[t] < 0 || next_at[t] < tags.t_acc[t]) begin
            next_at[t] = cyc + 1 + $urandom_range(kn.rr_gap_max);
          end else if (cyc >= next_at[t]) begin
            int ctx;
            ctx = tags.alloc_ctx();
            if (ctx >= 0) begin
              busy = 1'b1;
              cur_tag = t;
              cur_ctx = ctx;
              // counted from the offer on: an offered request is never withdrawn, so its tag
              // stays in use, and two requests never share a context
              tags.ctx_used[ctx] = 1'b1;
              tags.ctx_tag[ctx] = t;
              tags.rr_left[t]--;
              tags.rr_out[t]++;
              vif.rc_rd_tag  = TAG_W'(t);
              vif.rc_rd_ctx  = CTX_W'(ctx);
              vif.rc_rd_die  = $bits(vif.rc_rd_die)'(tags.cmd[t].die);
              vif.rc_rd_row  = tags.cmd[t].row;
              vif.rc_rd_cw   = 3'(tags.cmd[t].cws + $urandom_range(tags.cmd[t].cwc - 1));
              vif.rc_rd_code = 2'(tags.cmd[t].code);
              vif.rc_rd_oset = 4'($urandom_range(7));
              vif.rc_rd_soft = ($urandom_range(99) < kn.rr_soft_pct);
            end
          end
        end
      end
    end
    vif.rc_rd_valid = busy;
    if (!busy) begin
      vif.rc_rd_tag = TAG_W'($urandom);
      vif.rc_rd_ctx = CTX_W'($urandom);
    end
    vif.sd_rd_drop_ready = ($urandom_range(99) < kn.drop_ready_pct);
    drive_cw(cyc);
  endtask
endclass
