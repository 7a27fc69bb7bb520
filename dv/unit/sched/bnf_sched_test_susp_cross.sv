// bnf_sched_test_susp_cross: suspends that cross the operation's completion. As
// bnf_sched_test_susp, with half of the suspends finding the program or erase finishing
// (susp_done 1, then the operation's own done) and the rest held; suspends that meet an
// operation whose done is already on its way answer after it. The model checks that no resume
// follows a crossing, that each operation completes exactly once (its sd_done report), and that
// a read sent during a suspend that crossed stays alone on the die until its done.
class bnf_sched_test_susp_cross extends bnf_sched_test_susp;
  function new(string name, sched_vif_t vif);
    super.new(name, vif);
  endfunction

  virtual function void configure();
    super.configure();
    kn.sp_cross_pct = 50;
    kn.dur_max = 100;
  endfunction

  virtual function string check_end();
    string why;
    why = super.check_end();
    if (why != "") return why;
    if (model.n_susp_cross == 0) return "no suspend crossed its operation's completion";
    return "";
  endfunction
endclass
