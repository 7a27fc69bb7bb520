// bf_abort: aborts at random points of a job ("Bit-flip decoder (bnf_ldpc_bf)", "Abort"). The
// iteration limit is raised to 40 so that an uncorrectable (heavy) codeword would run 40 passes;
// each heavy job is aborted (its context's bit of bf_abort_map set) at a random cycle from its
// acceptance up to its ingest and three passes later, which lands in its ingest, while it waits
// for the decode engine, or in one of its first passes. Such a job must end with abort = 1,
// ok = 0, fewer iterations than the limit, nothing written, within two ingests and two passes of
// the abort (bounds from the code's size, not from the design's cycle counts; a decoder that
// ignores the abort runs the limit's 40 passes and fails the bound). Sparse jobs aborted when they
// are accepted (during their ingest) must end aborted with nothing written, and so must sparse
// jobs aborted at a random cycle before the codeword's word count has passed since acceptance
// (the buffer gives at most one word per cycle, so their ingest is still reading). Clean jobs
// aborted at a random cycle up to a whole ingest later may end either way (their ingest can
// finish first), never writing. Every abort that finds the job's ingest still reading
// (fewer of its words taken than the codeword has, from the buffer model's record) must end the
// ingest early ("Abort", "From the abort to the result"): abort = 1 with 0 iterations; at most
// BF_RQ_OUT requests of BF_RQ_WORDS words beyond the words taken in the cycle after the abort
// (the read requests must still be consecutive from word 0, a prefix of the full set); and the
// result's valid at most RES_AFTER_READS cycles after the later of the abort and the last word
// the unit took from the slot, or the cycle after the unit's previous result was taken. Between
// them run sparse and clean jobs that are not aborted; they must match the reference model, so
// the decoder is free and decodes correctly after each abort. Random stalls everywhere.
class bnf_bf_test_abort extends bnf_bf_test_base;
  localparam int A_NONE = 0;  // not aborted
  localparam int A_HEAVY = 1;  // heavy, aborted at a random cycle: abort result required
  localparam int A_INGEST = 2;  // sparse, aborted at acceptance: abort result required
  localparam int A_EITHER = 3;  // clean, aborted at a random cycle: either result
  localparam int A_MID = 4;  // sparse, aborted while its words stream in: abort result required
  // The specification's bounds ("Bit-flip decoder (bnf_ldpc_bf)", "Abort"): requests outstanding
  // at the abort, their size, and the cycles from the later of the abort and the last word read
  // to the result's valid; the testbench samples a cycle after the unit's edge, hence + 1.
  localparam int BF_RQ_OUT = 2;
  localparam int RES_AFTER_READS = 16 + 1;

  int plan[int unsigned];  // by id: A_*
  int unsigned delay[int unsigned];  // by id: cycles from acceptance to the abort
  longint raised[int unsigned];  // by id: cycle the abort was set, -1 before
  int unsigned n_ab_first;  // abort results with 0 iterations (ingest, wait, first weight)
  int unsigned n_ab_later;  // abort results after one or more passes
  int unsigned n_ab_either;  // clean jobs that ended by abort
  int unsigned n_plain;  // jobs not aborted, checked against the model
  int unsigned to_clear[$];  // ids whose abort bit clears at the next falling edge
  int unsigned rw_raise[int unsigned];  // by id: words of the slot taken when the abort was set
  int unsigned rw_cut[int unsigned];  // by id: words taken two cycles later
  int unsigned n_ab_ingest;  // aborts that found the ingest reading, with the bounds checked
  int unsigned max_extra;  // most words read after the cut of such an abort
  longint unsigned max_res_lat;  // longest of those results after the later of abort and reads

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_abort", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  // Upper bounds in cycles of one ingest and one pass of code c: one block column per cycle, or
  // at most max(d_j, 2) <= d_j + 2 cycles per column at one circulant per cycle; plus the
  // buffer words and a margin for the pipelines.
  function int unsigned pass_max(int c);
    if (BF_COL_PER_CYC != 0) return codes.n_b[c] + 40;
    return codes.n_col[c] + 2 * codes.n_b[c] + 40;
  endfunction

  function int unsigned ingest_max(int c);
    return pass_max(c) + codes.cw_words(c);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    int unsigned r = $urandom_range(9);
    c = $urandom_range(NUM_CODES - 1);
    if (k < 2 || r < 5) begin
      kind = "heavy";
      nerr = $urandom_range(20 * bf_errors(c), 10 * bf_errors(c));
    end else if (r < 8) begin
      kind = "sparse";
      nerr = $urandom_range(bf_errors(c), 1);
    end else begin
      kind = "clean";
      nerr = 0;
    end
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    bnf_tb_job j = super.make_job(k, slot, id);
    int p = A_NONE;
    if (j.nerr == 0) begin
      if ($urandom_range(1) == 0) p = A_EITHER;
    end else if (!j.exp_ok) begin
      p = A_HEAVY;
    end else begin
      case ($urandom_range(
          2
      ))
        0: p = A_INGEST;
        1: p = A_MID;
        default: p = A_NONE;
      endcase
    end
    plan[id]   = p;
    raised[id] = -1;
    case (p)
      A_HEAVY: delay[id] = $urandom_range(ingest_max(j.code) + 3 * pass_max(j.code));
      A_EITHER: delay[id] = $urandom_range(ingest_max(j.code));
      A_MID: delay[id] = $urandom_range(codes.cw_words(j.code) - 1);
      default: delay[id] = 0;
    endcase
    if (p != A_NONE) begin
      // an aborted job writes nothing, and its reads may stop early
      j.rreq_may_stop = 1'b1;
      for (int w = 0; w < WPS; w++) begin
        j.exp[w] = j.orig[w];
        j.exp_wr[w] = 1'b0;
      end
      j.kind = $sformatf("%s, aborted %0d cycles after acceptance", j.kind, delay[id]);
    end
    return j;
  endfunction

  virtual function void check_result(bnf_tb_job j, bit [63:0] p);
    string d = j.describe();
    int a = plan[j.id];
    bit ab = p[BF_RES_ABORT_LSB];
    int unsigned it = p[BF_RES_ITER_LSB+:6];
    // The scoreboard sees a result before the rising edge of its handshake: the abort bit is
    // cleared at the next falling edge, after the handshake (as the recovery controller keeps
    // it until the context closes).
    to_clear.push_back(j.id);
    if (a == A_NONE) begin
      super.check_result(j, p);
      n_plain++;
    end else if (raised[j.id] < 0 && a != A_EITHER) begin
      fail($sformatf("%s: result before its abort was set", d));
    end else if (a == A_EITHER && !ab && (raised[j.id] < 0 || rw_raise[j.id] >= codes.cw_words(
            j.code
        ))) begin
      super.check_result(j, p);
    end else begin
      longint unsigned lat = j.done_cycle - longint'(raised[j.id]);
      longint unsigned lim = 2 * (ingest_max(j.code) + pass_max(j.code)) + 200;
      int unsigned nw = codes.cw_words(j.code);
      n_checks += 5;
      if ((a == A_INGEST || a == A_MID) && rw_raise[j.id] >= nw)
        fail($sformatf("%s: all %0d words read %0d cycles after acceptance", d, nw, delay[j.id]));
      if (!ab) fail($sformatf("%s: result without abort", d));
      if (p[BF_RES_OK_LSB]) fail($sformatf("%s: aborted result with ok = 1", d));
      if (it >= set.bf_max_iter)
        fail($sformatf("%s: aborted result after %0d iterations (limit %0d)", d, it, set.bf_max_iter
             ));
      if (raised[j.id] >= 0 && lat > lim)
        fail($sformatf("%s: result %0d cycles after the abort, at most %0d expected", d, lat, lim));
      if (raised[j.id] >= 0 && rw_raise[j.id] < codes.cw_words(j.code)) check_ingest_cut(j, it);
      if (a == A_EITHER) n_ab_either++;
      else if (it == 0) n_ab_first++;
      else n_ab_later++;
    end
    plan.delete(j.id);
    delay.delete(j.id);
    raised.delete(j.id);
    rw_raise.delete(j.id);
    rw_cut.delete(j.id);
  endfunction

  // The bounds of an abort that found the job's ingest reading.
  function void check_ingest_cut(bnf_tb_job j, int unsigned it);
    string d = j.describe();
    int unsigned asked = 0;
    int unsigned cut = rw_cut.exists(j.id) ? rw_cut[j.id] : mem.slot_rwords[j.slot];
    longint unsigned from = longint'(raised[j.id]);
    longint unsigned lim;
    foreach (mem.slot_rreq_len[j.slot][i]) asked += mem.slot_rreq_len[j.slot][i] + 1;
    n_ab_ingest++;
    n_checks += 4;
    if (it != 0) fail($sformatf("%s: aborted in its ingest, %0d iterations reported", d, it));
    if (mem.slot_rwords[j.slot] != asked)
      fail($sformatf("%s: %0d words requested, %0d taken", d, asked, mem.slot_rwords[j.slot]));
    if (asked > cut + BF_RQ_OUT * BF_RQ_WORDS)
      fail($sformatf(
           "%s: %0d words requested, %0d taken two cycles after the abort: more than %0d after it",
           d,
           asked,
           cut,
           BF_RQ_OUT * BF_RQ_WORDS
           ));
    if (asked > cut && asked - cut > max_extra) max_extra = asked - cut;
    if (mem.slot_last_rdat[j.slot] > from) from = mem.slot_last_rdat[j.slot];
    lim = from + RES_AFTER_READS;
    if (j.prev_done_cycle >= 0 && longint'(j.prev_done_cycle) + 1 > lim)
      lim = longint'(j.prev_done_cycle) + 1;
    if (longint'(j.valid_cycle) > lim)
      fail($sformatf(
           "%s: result valid in cycle %0d, abort in %0d, last word read in %0d: bound %0d",
           d,
           j.valid_cycle,
           raised[j.id],
           mem.slot_last_rdat[j.slot],
           lim
           ));
    if (longint'(j.valid_cycle) - longint'(from) > longint'(max_res_lat))
      max_res_lat = longint'(j.valid_cycle) - longint'(from);
  endfunction

  // Sets each planned abort at its cycle, once the job has been accepted.
  task drive_aborts();
    forever begin
      @(negedge ctl.clk);
      while (to_clear.size() != 0) ctl.abort_map[to_clear.pop_front()] = 1'b0;
      foreach (by_id[i]) begin
        bnf_tb_job j = by_id[i];
        if (plan.exists(
                i
            ) && plan[i] != A_NONE && raised[i] < 0 && j.accept_cycle >= 0 &&
                longint'(ctl.cycle) >= j.accept_cycle + longint'(delay[i])) begin
          ctl.abort_map[i] = 1'b1;
          raised[i] = longint'(ctl.cycle);
          rw_raise[i] = mem.slot_rwords[j.slot];
        end else if (raised.exists(
                i
            ) && raised[i] >= 0 && !rw_cut.exists(
                i
            ) && longint'(ctl.cycle) >= raised[i] + 2) begin
          rw_cut[i] = mem.slot_rwords[j.slot];
        end
      end
    end
  endtask

  virtual task body();
    set.bf_max_iter = 40;
    set_stalls(15, 4);
    window = 4;
    ctl.abort_map = '0;
    start();
    if (n_fail != 0) return;
    fork
      drive_aborts();
    join_none
    run_jobs(16 * NUM_CODES);
    repeat (2) step();
    report();
    $display("%s", $sformatf({"INFO: %s: %0d aborted before the first pass, %0d after passes, ",
                              "%0d clean ended by abort, %0d not aborted"}, name, n_ab_first,
                               n_ab_later, n_ab_either, n_plain));
    $display("%s", $sformatf({"INFO: %s: %0d aborts in an ingest: up to %0d words read after ",
                              "the cut, result valid up to %0d cycles after the abort or the ",
                              "last word"}, name, n_ab_ingest, max_extra, max_res_lat));
    n_checks++;
    if (n_ab_first == 0 || n_ab_later == 0)
      fail($sformatf(
           "aborts did not land both before and after a pass (%0d, %0d)", n_ab_first, n_ab_later));
    if (n_plain == 0) fail("no job ran without abort");
    if (n_ab_ingest < 4) fail($sformatf("only %0d aborts found an ingest reading", n_ab_ingest));
    if (ctl.abort_map != '0) fail("abort map not cleared");
  endtask
endclass
