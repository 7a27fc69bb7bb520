// bnf_sm_sched: model of the die scheduler's re-read path. Checks each rc_rd against the
// codeword's ladder position (offset set k for the k-th retry, then one is_soft read), then has
// the codeword's channel read it again into new slots (three for a is_soft read) with rctx, or, for
// a codeword marked so, drops the re-read and answers sd_rd_drop with the case's drop status.
class bnf_sm_sched extends bnf_sm_agent;
  bnf_sm_phy phy[];
  int drops[$];
  byte unsigned drop_st[$];
  longint unsigned drop_t[$];
  int rereads;

  function new(bnf_sm_store st, int unsigned seed, bnf_sm_phy phy[]);
    super.new(st, seed);
    this.phy = phy;
    rereads  = 0;
  endfunction

  virtual function void reset_state();
    drops.delete();
    drop_st.delete();
    drop_t.delete();
  endfunction

  function void take(int tag, int ctx, int die, int row, int cw, int code, int oset, bit is_soft);
    bnf_sm_case c;
    bnf_sm_phy_job j;
    int id;
    id = tag * 8 + cw;
    if (!st.cases.exists(id)) begin
      st.fail($sformatf("sched: re-read of unknown codeword tag %0d cw %0d", tag, cw));
      return;
    end
    c = st.cases[id];
    if (die != c.ch * DIES_PER_CH + c.ce || row != c.row || code != c.code)
      st.fail($sformatf("sched: re-read of %0d names die %0d row %h code %0d", id, die, row, code));
    if (is_soft != (c.rereads_seen == c.retry_steps))
      st.fail($sformatf("sched: re-read %0d of %0d has is_soft %0b", c.rereads_seen, id, is_soft));
    if (!is_soft && oset != c.rereads_seen)
      st.fail($sformatf("sched: re-read %0d of %0d has offset set %0d", c.rereads_seen, id, oset));
    rereads++;
    if (c.drop_reread && c.rereads_seen == 0) begin
      drops.push_back(ctx);
      drop_st.push_back(c.drop_status);
      drop_t.push_back(st.cycle + 20);
    end else begin
      j          = new(bnf_sm_phy_job::PJ_READ);
      j.case_id  = id;
      j.rctx     = ctx;
      j.rctx_vld = 1'b1;
      if (is_soft) begin
        for (int k = 0; k < 3; k++) j.reads.push_back(1 + c.retry_steps + k);
      end else begin
        j.reads.push_back(1 + c.rereads_seen);
      end
      phy[c.ch].jobs.push_back(j);
    end
    c.rereads_seen++;
  endfunction

  virtual function void drive();
    st.vif.rc_rd_ready       = chance(60);
    st.vif.sd_rd_drop_valid  = (drops.size() != 0) && (st.cycle >= drop_t[0]);
    st.vif.sd_rd_drop_ctx    = (drops.size() != 0) ? SLOT_W'(drops[0]) : '0;
    st.vif.sd_rd_drop_status = (drops.size() != 0) ? drop_st[0] : 8'h00;
  endfunction

  virtual function void sample ();
    if (st.vif.rc_rd_valid && st.vif.rc_rd_ready) begin
      take(int'(st.vif.rc_rd_tag), int'(st.vif.rc_rd_ctx), int'(st.vif.rc_rd_die),
           int'(st.vif.rc_rd_row), int'(st.vif.rc_rd_cw), int'(st.vif.rc_rd_code),
           int'(st.vif.rc_rd_oset), st.vif.rc_rd_soft);
    end
    if (st.vif.sd_rd_drop_valid && st.vif.sd_rd_drop_ready) begin
      void'(drops.pop_front());
      void'(drop_st.pop_front());
      void'(drop_t.pop_front());
    end
  endfunction
endclass
