// bnf_sched_stg_drv: the DMA and the buffer pool. For every accepted program, in acceptance
// order, the DMA takes one slot per codeword from the pool (all at once, as the pool allocates)
// and sends one staging report per codeword (dh_stg_*) in a random order at random times; a
// program planned to fail staging gets err = 1 after some of its codewords, and the DMA frees
// its slots. Reports go on after an abort (the DMA stops only at its next boundary). Slots come
// back to the pool when the program's operation is issued (the PHY adapter frees them once sent)
// or on sd_free_* (taken with random ready) when the program leaves without an operation.
class bnf_sched_stg_drv;
  typedef struct {
    longint due;
    int     tag;
    int     cw;
    int     slot;
    bit     err;
  } rep_t;

  sched_vif_t vif;
  bnf_sched_tags tags;
  bnf_sched_mon mon;
  bnf_sched_knobs kn;
  rep_t plan[$];
  longint acc_seen[NUM_TAGS];
  int waiting[$];  // accepted programs waiting for slots, in order
  bit slot_used[BUF_SLOTS];
  int held[NUM_TAGS][$];  // slots held by a tag's program
  bit busy;
  rep_t cur;
  int n_reports;

  function new(sched_vif_t vif, bnf_sched_tags tags, bnf_sched_mon mon, bnf_sched_knobs kn);
    this.vif  = vif;
    this.tags = tags;
    this.mon  = mon;
    this.kn   = kn;
    n_reports = 0;
    reset();
  endfunction

  function void reset();
    plan.delete();
    waiting.delete();
    busy = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      acc_seen[t] = -1;
      held[t].delete();
    end
    for (int s = 0; s < BUF_SLOTS; s++) slot_used[s] = 1'b0;
  endfunction

  function void free_slot(int s);
    slot_used[s] = 1'b0;
  endfunction

  function void free_held(int t);
    foreach (held[t][k]) free_slot(held[t][k]);
    held[t].delete();
  endfunction

  // Slots for the program of tag t, all or none.
  function bit take_slots(int t, int n);
    int fr[$];
    for (int s = 0; s < BUF_SLOTS; s++) if (!slot_used[s]) fr.push_back(s);
    if (fr.size() < n) return 1'b0;
    fr.shuffle();
    held[t].delete();
    for (int i = 0; i < n; i++) begin
      slot_used[fr[i]] = 1'b1;
      held[t].push_back(fr[i]);
    end
    return 1'b1;
  endfunction

  function void plan_program(int t, longint cyc);
    bnf_sched_cmd c;
    int order[$];
    longint due;
    int n;
    c = tags.cmd[t];
    for (int i = 0; i < c.cwc; i++) order.push_back(i);
    order.shuffle();
    n   = (c.stg_err_at >= 0 && c.stg_err_at < c.cwc) ? c.stg_err_at : c.cwc;
    due = ((cyc > tags.t_acc[t] + 3) ? cyc : tags.t_acc[t] + 3) + $urandom_range(c.stg_start);
    for (int i = 0; i < n; i++) begin
      rep_t r;
      r.due  = due;
      r.tag  = t;
      r.cw   = order[i];
      r.slot = held[t][order[i]];
      r.err  = 1'b0;
      plan.push_back(r);
      due += 1 + $urandom_range(c.stg_gap);
    end
    if (n < c.cwc) begin
      rep_t r;
      r.due  = due;
      r.tag  = t;
      r.cw   = 0;
      r.slot = 0;
      r.err  = 1'b1;
      plan.push_back(r);
    end
  endfunction

  task drive(longint cyc);
    if (mon.stg_fire && busy) begin
      busy = 1'b0;
      if (tags.stg_left[cur.tag] > 0) tags.stg_left[cur.tag]--;
      if (cur.err) free_held(cur.tag);
      n_reports++;
    end
    if (mon.free_fire) begin
      free_slot(mon.free_slot);
      for (int t = 0; t < NUM_TAGS; t++) begin
        foreach (held[t][k]) begin
          if (held[t][k] == mon.free_slot) begin
            held[t].delete(k);
            break;
          end
        end
      end
    end
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tags.state[t] == bnf_sched_tags::T_QUEUED && tags.cmd[t] != null &&
          tags.cmd[t].kind == OPK_PROGRAM && acc_seen[t] != tags.t_acc[t]) begin
        acc_seen[t] = tags.t_acc[t];
        waiting.push_back(t);
      end
      // an issued program's codewords go to the die and their slots come back
      if (tags.issued[t] && held[t].size() > 0 && tags.cmd[t] != null &&
          tags.cmd[t].kind == OPK_PROGRAM) begin
        free_held(t);
      end
    end
    while (waiting.size() > 0 && take_slots(
        waiting[0], tags.cmd[waiting[0]].cwc
    )) begin
      plan_program(waiting[0], cyc);
      void'(waiting.pop_front());
    end
    if (!busy) begin
      int k;
      k = -1;
      foreach (plan[i]) begin
        if (plan[i].due <= cyc && (k < 0 || plan[i].due < plan[k].due)) k = i;
      end
      if (k >= 0) begin
        cur = plan[k];
        plan.delete(k);
        busy = 1'b1;
      end
    end
    vif.dh_stg_valid = busy;
    vif.dh_stg_tag   = TAG_W'(busy ? cur.tag : $urandom);
    vif.dh_stg_cw    = 3'(busy ? cur.cw : $urandom);
    vif.dh_stg_slot  = SLOT_W'(busy ? cur.slot : $urandom);
    vif.dh_stg_err   = busy ? cur.err : 1'($urandom);
    vif.sd_free_ready = ($urandom_range(99) < kn.free_ready_pct);
  endtask
endclass
