// bnf_sched_cmd_drv: the queue manager side: offers the test's commands on qm_cmd_* (valid held
// with its payload until ready), takes sd_done_* with random ready, and sends the planned
// aborts on qm_abort_* (one pulse per cycle at most), including aborts timed to meet a done of
// the same tag on cs_done_* and aborts that meet queued re-reads of the tag.
class bnf_sched_cmd_drv;
  sched_vif_t     vif;
  bnf_sched_tags  tags;
  bnf_sched_mon   mon;
  bnf_sched_knobs kn;
  bnf_sched_cmd   pending         [       $];  // to offer, in order
  bnf_sched_cmd   cur;
  longint         abort_at        [NUM_TAGS];
  int             n_sent;
  int             n_aborts;
  int             n_abort_at_done;

  function new(sched_vif_t vif, bnf_sched_tags tags, bnf_sched_mon mon, bnf_sched_knobs kn);
    this.vif = vif;
    this.tags = tags;
    this.mon = mon;
    this.kn = kn;
    n_sent = 0;
    n_aborts = 0;
    n_abort_at_done = 0;
    reset();
  endfunction

  function void reset();
    pending.delete();
    cur = null;
    for (int t = 0; t < NUM_TAGS; t++) abort_at[t] = -1;
  endfunction

  function void idle_outputs();
    vif.qm_cmd_valid   = 1'b0;
    vif.qm_abort_valid = 1'b0;
    vif.sd_done_ready  = 1'b0;
  endfunction

  // Drive the cycle `cyc`; the monitor's flags describe the transfers of cycle cyc - 1.
  // done_tags: tags of the dones offered on cs_done_* in this cycle (re-reads excluded).
  task drive(longint cyc, int done_tags[$]);
    int ab;
    if (mon.cmd_fire && cur != null) begin
      tags.state[cur.tag] = bnf_sched_tags::T_QUEUED;
      tags.t_acc[cur.tag] = cyc - 1;
      abort_at[cur.tag]   = (cur.abort_dly >= 0) ? cyc - 1 + cur.abort_dly : -1;
      n_sent++;
      cur = null;
    end
    if (cur == null && pending.size() > 0 && $urandom_range(99) < kn.cmd_pct) begin
      cur = pending.pop_front();
      tags.state[cur.tag] = bnf_sched_tags::T_OFFERED;
    end
    vif.qm_cmd_valid = (cur != null);
    if (cur != null) begin
      vif.qm_cmd_tag      = TAG_W'(cur.tag);
      vif.qm_cmd_ring     = 2'(cur.ring);
      vif.qm_cmd_kind     = 4'(cur.kind);
      vif.qm_cmd_die      = $bits(vif.qm_cmd_die)'(cur.die);
      vif.qm_cmd_row      = cur.row;
      vif.qm_cmd_cw_start = 3'(cur.cws);
      vif.qm_cmd_cw_cnt   = 4'(cur.cwc);
      vif.qm_cmd_code     = 2'(cur.code);
      vif.qm_cmd_faddr    = cur.faddr;
      vif.qm_cmd_fdata    = cur.fdata;
      vif.qm_cmd_nopair   = cur.nopair;
      vif.qm_cmd_nocache  = cur.nocache;
    end else begin
      // payload is random while valid is low
      vif.qm_cmd_tag = TAG_W'($urandom);
      vif.qm_cmd_row = 20'($urandom);
    end
    vif.sd_done_ready = ($urandom_range(99) < kn.done_ready_pct);
    // an abort soon after a re-read of the tag was accepted (the re-read is then still queued)
    if (mon.rr_fire && $urandom_range(99) < kn.abort_rr_pct) begin
      int t;
      t = int'(vif.rc_rd_tag);
      if (tags.state[t] == bnf_sched_tags::T_QUEUED && !tags.aborted[t] && abort_at[t] < 0) begin
        abort_at[t] = cyc + 1 + $urandom_range(30);
      end
    end
    // aborts: one per cycle, of a tag whose command has been accepted
    ab = -1;
    foreach (done_tags[k]) begin
      if (ab < 0 && !tags.aborted[done_tags[k]] && $urandom_range(99) < kn.abort_done_pct) begin
        ab = done_tags[k];
        n_abort_at_done++;
      end
    end
    for (int t = 0; t < NUM_TAGS && ab < 0; t++) begin
      if (abort_at[t] >= 0 && cyc >= abort_at[t] && tags.state[t] == bnf_sched_tags::T_QUEUED &&
          !tags.aborted[t]) begin
        ab = t;
      end
    end
    vif.qm_abort_valid = (ab >= 0);
    vif.qm_abort_tag   = TAG_W'((ab >= 0) ? ab : $urandom);
    if (ab >= 0) begin
      tags.aborted[ab] = 1'b1;
      abort_at[ab] = -1;
      n_aborts++;
    end
  endtask
endclass
