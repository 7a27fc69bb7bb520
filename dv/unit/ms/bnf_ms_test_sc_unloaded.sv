// ms_sc_unloaded: soft and hard jobs on a code that was never loaded through the soft-read
// combiner into the decoder, paired as the recovery controller pairs them (both jobs offered
// together, the next pair once both are taken). "Soft-read combiner (bnf_ldpc_soft)", "Code never
// loaded": the combiner makes no read request on any port and streams no beat for such a job;
// "Layered min-sum decoder (bnf_ldpc_ms)", "Codeword contexts": the decoder ends it with ok = 0,
// iter = 0, writes nothing, and presents the result within UNLOADED_RES cycles of its acceptance
// (or the cycle after the previous result was taken). The last code is left out of the initial
// load. Phase 0: jobs on it alone, one at a time. Phase 1: they alternate with hard and soft jobs
// on the loaded codes, two pairs in flight, so that a loaded job's stream follows an empty job at
// once. Phase 2: the code is loaded and every code runs. For the loaded jobs every LLR beat of the
// combiner must equal the reference model's mapping of the slots (bnf_m_combine for soft jobs,
// {bit, 2'b00} for hard ones), the combiner must read each of its slots in one request of the
// codeword's words from word 0, and the decoder's result and write-back must match the model.
class bnf_ms_test_sc_unloaded extends bnf_ms_test_base;
  typedef bit [Z_MAX*LLR_W-1:0] beat_t;
  localparam int UNLOADED_RES = 2;

  virtual bnf_tb_hs_if scj_vif;
  virtual bnf_tb_llr_if scl_vif;
  bnf_tb_job_driver scdrv;
  bnf_tb_buf_mem mem1;  // combiner port 1 (slot1 = slot ^ 1 of a job)
  bnf_tb_buf_mem mem2;  // combiner port 2 (slot2 = slot ^ 2)
  int cu;
  int phase;
  beat_t exp_beats[$];  // beats of the loaded jobs in job order
  bit exp_last[$];
  int unsigned n_beats;
  int unsigned n_cw;  // loaded jobs' streams ended with sc_llr_last
  int unsigned n_cw_exp;
  int unsigned n_unl;
  int unsigned n_unl_soft;
  int unsigned n_sc_soft;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif,
               string name = "ms_sc_unloaded");
    super.new(name, ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  // The combiner's job port, its read ports 1 and 2 and its LLR output (from the tb top).
  function void attach_sc(virtual bnf_tb_hs_if scj, virtual bnf_tb_buf_if b1,
                          virtual bnf_tb_buf_if b2, virtual bnf_tb_llr_if scl);
    scj_vif = scj;
    scl_vif = scl;
    scdrv = new("sc_job", scj);
    mem1 = new("sc1", b1);
    mem2 = new("sc2", b2);
    scdrv.partner = jdrv;
    jdrv.partner = scdrv;
  endfunction

  virtual task run_components();
    super.run_components();
    fork
      scdrv.run();
      mem1.run();
      mem2.run();
      monitor();
    join_none
  endtask

  // Each combiner beat against the expected beats of the loaded jobs, in job order.
  task monitor();
    forever begin
      @(negedge ctl.clk);
      #(SAMPLE_DLY);
      if (scl_vif.rst_n && scl_vif.valid && scl_vif.ready) begin
        n_beats++;
        n_checks++;
        if (exp_beats.size() == 0) begin
          fail($sformatf("combiner beat %0d with no loaded job's beat expected", n_beats));
        end else begin
          if (scl_vif.data != exp_beats[0] || scl_vif.last != exp_last[0])
            fail($sformatf(
                 "combiner beat %0d (last %0b) differs from the model (last %0b)",
                 n_beats,
                 scl_vif.last,
                 exp_last[0]
                 ));
          void'(exp_beats.pop_front());
          void'(exp_last.pop_front());
        end
        if (scl_vif.last) n_cw++;
        progress();
      end
    end
  endtask

  virtual function void set_stalls(int unsigned pct, int unsigned max_len);
    super.set_stalls(pct, max_len);
    mem1.set_stalls(pct, max_len, 1 + max_len);
    mem2.set_stalls(pct, max_len, 1 + max_len);
    // the pair is offered together, as the recovery controller's dispatcher does
    jdrv.gap.set(0, 1);
    scdrv.gap.set(0, 1);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    if (phase == 0) c = cu;
    else if (phase == 1) c = (k % 2 == 0) ? cu : int'((k / 2) % (NUM_CODES - 1));
    else c = int'(k % NUM_CODES);
    kind = "random";
    is_soft = ((k / 2) % 2 == 1) || (phase == 0 && k % 2 == 1);
    nerr = $urandom_range(ms_errors(c), 0);
  endfunction

  // Expected combiner beats of a loaded job: the model's LLRs of LW_IN, zero lanes at Z and up.
  function void expect_beats(int c);
    int unsigned z = codes.z[c];
    for (int col = 0; col < int'(codes.n_b[c]); col++) begin
      beat_t b = '0;
      for (int unsigned k = 0; k < z; k++)
      b[LLR_W*k+:LLR_W] = 3'(bnf_m_lw_get(LW_IN, col * int'(z) + int'(k)));
      exp_beats.push_back(b);
      exp_last.push_back(col == int'(codes.n_b[c]) - 1);
    end
    n_cw_exp++;
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    int c;
    string kind;
    bit is_soft;
    int unsigned nerr;
    int unsigned errors;
    int iter;
    bit ok;
    bnf_tb_job j;
    pick(k, c, kind, is_soft, nerr);
    mem.fill_random(slot);
    mem1.fill_random(slot ^ 1);
    mem2.fill_random(slot ^ 2);
    if (!loaded[c]) begin
      j = new(k, c, slot, id);
      j.kind = $sformatf("%s %s, code not loaded", kind, is_soft ? "soft" : "hard");
      j.is_soft = is_soft;
      j.exp_ok = 1'b0;
      j.exp_iter = 0;
      j.snapshot(mem);
      n_unl++;
      if (is_soft) n_unl_soft++;
      return j;
    end
    ok = prepare(c, is_soft, nerr, iter, errors);
    j = new(k, c, slot, id);
    j.kind = $sformatf("%s %s, %0d errors", kind, is_soft ? "soft" : "hard", errors);
    j.is_soft = is_soft;
    j.nerr = errors;
    j.exp_ok = ok;
    j.exp_iter = iter;
    if (is_soft) begin
      mem.load_ws(slot, WS_R0, codes.cw_words(c));
      mem1.load_ws(slot ^ 1, WS_R1, codes.cw_words(c));
      mem2.load_ws(slot ^ 2, WS_R2, codes.cw_words(c));
      n_sc_soft++;
    end else begin
      mem.load_ws(slot, WS_RX, codes.cw_words(c));
    end
    j.snapshot(mem);
    // a success and a stop at the iteration limit both write the hard decisions back
    j.expect_words(WS_DEC, 0, codes.info_words(c));
    j.exp_rreq_len = int'(codes.cw_words(c)) - 1;
    expect_beats(c);
    if (is_soft) n_soft++;
    return j;
  endfunction

  // The combiner's job goes with the decoder's: slot0 is the write-back slot.
  virtual function void on_submit(bnf_tb_job j);
    bit [63:0] p = '0;
    p[SC_JOB_SOFT_LSB] = j.is_soft;
    p[SC_JOB_SLOT0_LSB+:SLOT_W] = SLOT_W'(j.slot);
    p[SC_JOB_SLOT1_LSB+:SLOT_W] = SLOT_W'(j.slot ^ 1);
    p[SC_JOB_SLOT2_LSB+:SLOT_W] = SLOT_W'(j.slot ^ 2);
    p[SC_JOB_CODE_LSB+:CODE_W] = CODE_W'(j.code);
    mem1.open_slot(j.slot ^ 1);
    mem2.open_slot(j.slot ^ 2);
    scdrv.push(p);
  endfunction

  // One read request of the codeword's words from word 0 on a port the job uses, none otherwise.
  function void check_port(bnf_tb_buf_mem m, int slot, bit used, bnf_tb_job j);
    int unsigned nreq = m.slot_rreq_len[slot].size();
    n_checks++;
    if (!used) begin
      if (nreq != 0)
        fail($sformatf("%s: %0d read requests on port %s", j.describe(), nreq, m.name));
    end else if (nreq != 1 || m.slot_rreq_word[slot][0] != 0 ||
                 m.slot_rreq_len[slot][0] != codes.cw_words(
            j.code
        ) - 1) begin
      fail($sformatf(
           "%s: %0d read requests on port %s, one of word 0 len %0d expected",
           j.describe(),
           nreq,
           m.name,
           codes.cw_words(
               j.code
           ) - 1
           ));
    end
  endfunction

  virtual function void check_result(bnf_tb_job j, bit [63:0] p);
    bit used = (j.exp_rreq_len >= 0);
    super.check_result(j, p);
    check_port(mem1, j.slot ^ 1, used && j.is_soft, j);
    check_port(mem2, j.slot ^ 2, used && j.is_soft, j);
    if (j.exp_rreq_len < 0) begin
      longint lim = j.accept_cycle + UNLOADED_RES;
      if (j.prev_done_cycle >= 0 && j.prev_done_cycle + 1 > lim) lim = j.prev_done_cycle + 1;
      n_checks++;
      if (j.valid_cycle > lim)
        fail($sformatf(
             "%s: accepted in cycle %0d, result valid in cycle %0d: bound %0d",
             j.describe(),
             j.accept_cycle,
             j.valid_cycle,
             lim
             ));
    end
    mem1.close_slot(j.slot ^ 1);
    mem2.close_slot(j.slot ^ 2);
  endfunction

  virtual task body();
    int unsigned beats0;
    set_stalls(10, 4);
    cu = NUM_CODES - 1;
    skip_load[cu] = 1'b1;
    start();
    if (n_fail != 0) return;
    // phase 0: only the code never loaded, one pair at a time
    phase  = 0;
    window = 1;
    beats0 = n_beats;
    run_jobs(4);
    n_checks++;
    if (n_beats != beats0) fail("the combiner streamed for a job on a code never loaded");
    // phase 1: empty and loaded jobs mixed, two pairs in flight
    phase  = 1;
    window = 2;
    run_jobs(4 * (NUM_CODES - 1) + 4);
    // phase 2: the code loaded, every code through the combiner as the model decodes
    load_code(cu);
    phase = 2;
    run_jobs(2 * NUM_CODES);
    report();
    $display("%s", $sformatf({"INFO: %s: %0d jobs on the code never loaded (%0d soft), ",
                              "%0d soft jobs through the combiner, %0d beats"}, name, n_unl,
                               n_unl_soft, n_sc_soft, n_beats));
    n_checks += 4;
    if (n_cw != n_cw_exp || exp_beats.size() != 0)
      fail($sformatf(
           "%0d combiner streams ended, %0d expected, %0d beats missing",
           n_cw,
           n_cw_exp,
           exp_beats.size()
           ));
    if (n_unl < 6 || n_unl_soft == 0)
      fail($sformatf("only %0d jobs (%0d soft) on the code never loaded", n_unl, n_unl_soft));
    if (n_sc_soft == 0) fail("no soft job through the combiner");
    if (n_ok == 0) fail("no job succeeded");
  endtask
endclass
