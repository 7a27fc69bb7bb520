// bnf_sched_test_offline: rule 7 and 9 for offline dies. Dones carry the offline flag now and
// then, so dies go offline one by one under traffic; every command queued on an offline die,
// and every command sent to it later, must leave with DIE_OFFLINE (ABORTED or HOST_RD_ERR when
// those apply) and every re-read of it with a drop report; only a die reset may reach it, and
// that reset's done with OK brings the die back (rules 7 and 9).
class bnf_sched_test_offline extends bnf_sched_test_base;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 800 : 300;
    kn.cmd_pct = 70;
    kn.n_blocks = 16;
    kn.rr_pct = 30;
    kn.rr_gap_max = 40;
    kn.offline_pm = (NUM_TAGS > 16) ? 8 : 15;
    kn.stg_err_pct = 5;
    kn.abort_pct = 5;
    kn.dur_min = 20;
    kn.dur_max = 100;
  endfunction

  // Now and then a die reset to a die that is offline, so that dies come back.
  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    int off[$];
    c = super.gen_cmd(t);
    for (int d = 0; d < NDIE; d++) if (model.offline[d]) off.push_back(d);
    if (off.size() > 0 && $urandom_range(99) < 10) begin
      c.kind = OPK_RESET;
      c.ring = RING_MAINT;
      c.die  = off[$urandom_range(off.size()-1)];
      fill_plan(c);
    end
    return c;
  endfunction

  virtual function string check_end();
    int n;
    n = 0;
    for (int c = 0; c < NUM_CH; c++) n += cs[c].n_offline;
    if (n < 1) return "no die went offline";
    if (model.n_online < 1) return "no offline die came back through a die reset";
    if (model.n_leave_offline < 5)
      return $sformatf("only %0d offline leaves", model.n_leave_offline);
    return "";
  endfunction
endclass
