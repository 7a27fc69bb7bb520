// bnf_test_rlt_base: what the read-level tracking tests share.
//
// The recovery-ladder settings of bnf_test_rcv_base (its far-apart retry sets, reliability
// mode, per-codeword checks), tracking on (RLT_CTRL trk_en), a sweep list of eight sets one
// offset step apart (-4 .. +3 in the first feature byte, the reset values) with distinct values
// in the other three bytes so that the set-features payload of each entry is checked, and the
// ones count of every codeword report recorded (bnf_ones_mon) and compared with the reference
// model's count of the raw bits at the read's offset. The die model's drift (per die and block
// group) moves the offset with the fewest errors: a group with drift D * step has its optimum
// at offset D, sweep-list entry D + 4.
virtual class bnf_test_rlt_base extends bnf_test_rcv_base;

  // ones counts checked, and reports seen
  int n_ones_checked;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  function void setup_rlt(bit retry_upd);
    setup_ladder();
    for (int k = 0; k < 8; k++)
    env.fw.rlt_set[k] = {8'hC3 ^ 8'(k), 8'h5A, 8'h20 + 8'(k), 8'(k - 4)};
    env.fw.rlt_num = 8;
    env.fw.rlt_trk_en = 1'b1;
    env.fw.rlt_retry_upd = retry_upd;
  endfunction

  // After init_env: the tracking registers, and the ones-count recording.
  task start_rlt();
    env.fw.rlt_setup();
    bnf_dec_mon_pkg::ones_q.delete();
    bnf_dec_mon_pkg::ones_enable = 1'b1;
  endtask

  // Sets one entry in the design (RLT_TRK) and in the reference model.
  task set_entry(int die, int grp, bit trk, int idx);
    env.fw.rlt_set_entry(die, grp, trk, idx);
    env.model.rlt_set_entry(die, grp, trk, idx);
  endtask

  // The design's entry (RLT_TRK) against the reference model's.
  task check_entry(string what, int die, int grp);
    bit trk;
    int idx;
    int k;
    bit exp_trk;
    int exp_idx;
    env.fw.rlt_get_entry(die, grp, trk, idx);
    k = (die << 4) | grp;
    exp_trk = env.model.rlt_trk.exists(k);
    exp_idx = exp_trk ? env.model.rlt_trk[k] : 0;
    if (trk != exp_trk || (trk && idx != exp_idx))
      fail($sformatf(
           "%s: tracked offset of die %0d group %0d is {%0d, %0d}, expected {%0d, %0d}",
           what,
           die,
           grp,
           trk,
           idx,
           exp_trk,
           exp_idx
           ));
    else
      bnf_report::info(1, name, $sformatf(
                       "%s: die %0d group %0d tracked {%0d, %0d}", what, die, grp, trk, idx));
  endtask

  // The ones count of each first-read report recorded since the last call, against the model's
  // count at the offset set the model gave that read (its first array read); the re-reads'
  // reports are counted at their offsets in the same order. cmds: the reads of the interval.
  function void check_ones(const ref bnf_desc cmds[$]);
    foreach (bnf_dec_mon_pkg::ones_q[i]) begin
      bnf_dec_mon_pkg::ones_t e;
      bnf_desc d;
      bnf_tlm_pred p;
      int die;
      int exp;
      int off;
      int nrd;
      e   = bnf_dec_mon_pkg::ones_q[i];
      die = e.ch * DIES_PER_CH + e.ce;
      d   = null;
      foreach (cmds[j])
      if (cmds[j].die == die && int'(cmds[j].row) == e.row && e.cw >= cmds[j].cw_start &&
          e.cw < cmds[j].cw_start + cmds[j].cw_count)
        d = cmds[j];
      if (d == null) begin
        fail($sformatf("ones count of die %0d row %05h cw %0d: no read of it", die, e.row, e.cw));
        continue;
      end
      p = pred_of(d);
      if (p == null) continue;
      // The k-th report of this codeword was read at the k-th offset of its reads: the first
      // read (rd_off[0]), then its re-reads in order.
      nrd = 0;
      for (int j = 0; j < i; j++)
      if (bnf_dec_mon_pkg::ones_q[j].ch == e.ch && bnf_dec_mon_pkg::ones_q[j].ce == e.ce &&
          bnf_dec_mon_pkg::ones_q[j].row == e.row && bnf_dec_mon_pkg::ones_q[j].cw == e.cw)
        nrd++;
      if (!e.rctx_vld) off = p.rd_off[0];
      else if (p.n_cw == 1 && nrd < p.rd_off.size()) off = p.rd_off[nrd];
      else continue;
      exp = env.model.ones_of(die, e.row, e.cw, d.code, off);
      if (e.ones != exp)
        fail($sformatf(
             "ones count of die %0d row %05h cw %0d (report %0d, offset %0d): %0d, expected %0d",
             die,
             e.row,
             e.cw,
             nrd,
             off,
             e.ones,
             exp
             ));
      else n_ones_checked++;
    end
    bnf_dec_mon_pkg::ones_q.delete();
  endfunction

endclass
