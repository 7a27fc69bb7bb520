// ms_abort: aborts at random points of a job ("Layered min-sum decoder (bnf_ldpc_ms)", "Codeword
// contexts"). The iteration limit is raised to 40 so that an uncorrectable (heavy) codeword would
// run 40 iterations; each heavy job is aborted (its context's bit of ms_abort_map set) at a random
// cycle from its acceptance up to its load and three iterations later, which lands in its load or
// in one of its first iterations. Such a job must end with abort = 1, ok = 0, fewer iterations
// than the limit and nothing written, within two loads and two iterations of the abort plus a
// margin (bounds from the code's size: N_b columns and n_row / CPC pairs per iteration, doubled
// for the other codeword's layers; a decoder that ignores the abort runs 40 iterations and fails
// the bound). Sparse jobs aborted at their acceptance (during their load) must end aborted with
// 0 iterations and nothing written, and so must sparse jobs aborted at a random cycle before
// N_b cycles have passed since acceptance (one LLR beat per cycle at most, so their load is still
// running). Every abort that finds the job's LLR
// stream not yet taken in full must end the load at once ("Codeword contexts", abort): abort = 1
// with 0 iterations, the result's valid at most ABORT_LOAD_RES cycles after the abort (or the
// cycle after the unit's previous result was taken), without waiting for the rest of the stream.
// No job may be accepted before the previous job's stream has been taken to its last beat (the
// loader drops the rest of an aborted job's stream); between the aborted jobs run sparse jobs
// that are not aborted and must match the reference model, so the dropped beats reach no other
// job. Random stalls everywhere.
class bnf_ms_test_abort extends bnf_ms_test_base;
  localparam int A_NONE = 0;  // not aborted
  localparam int A_HEAVY = 1;  // heavy, aborted at a random cycle: abort result required
  localparam int A_LOAD = 2;  // sparse, aborted at acceptance: abort with 0 iterations required
  localparam int A_MID = 3;  // sparse, aborted while its stream comes in: abort result required
  // The specification's bound from the abort to the result's valid during a load; the testbench
  // samples a cycle after the unit's edge, hence + 1.
  localparam int ABORT_LOAD_RES = 4 + 1;

  int plan[int unsigned];  // by id: A_*
  int unsigned delay[int unsigned];  // by id: cycles from acceptance to the abort
  longint raised[int unsigned];  // by id: cycle the abort was set, -1 before
  int unsigned to_clear[$];  // ids whose abort bit clears at the next falling edge
  int unsigned n_ab_load;  // abort results with 0 iterations
  int unsigned n_ab_later;  // abort results after one or more iterations
  int unsigned n_plain;  // jobs not aborted, checked against the model
  bit in_load[int unsigned];  // by id: the job's stream was not taken in full at the abort
  int unsigned n_ab_cut;  // aborts that found the load running, with the bound checked
  longint unsigned max_cut_lat;  // longest of those from the abort to the result's valid

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_abort", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  // Upper bounds in cycles of a load and of one iteration of code c (with the other codeword's
  // layers interleaved), plus a margin for the pipelines.
  function int unsigned load_max(int c);
    return codes.n_b[c] + 40;
  endfunction

  function int unsigned iter_max(int c);
    return 2 * (codes.n_row[c] / CPC) + 60;
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    int unsigned r = $urandom_range(9);
    c = $urandom_range(NUM_CODES - 1);
    is_soft = 1'b0;
    if (k < 2 || r < 5) begin
      kind = "heavy";
      nerr = $urandom_range(6 * ms_errors(c), 4 * ms_errors(c));
    end else begin
      kind = "sparse";
      nerr = $urandom_range(ms_errors(c), 1);
    end
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    bnf_tb_job j = super.make_job(k, slot, id);
    int p = A_NONE;
    if (!j.exp_ok) p = A_HEAVY;
    else
      case ($urandom_range(
          2
      ))
        0: p = A_LOAD;
        1: p = A_MID;
        default: p = A_NONE;
      endcase
    plan[id]   = p;
    raised[id] = -1;
    case (p)
      A_HEAVY: delay[id] = $urandom_range(load_max(j.code) + 3 * iter_max(j.code));
      A_MID:   delay[id] = $urandom_range(codes.n_b[j.code] - 1);
      default: delay[id] = 0;
    endcase
    if (p != A_NONE) begin
      // an aborted job writes nothing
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
    bit ab = p[MS_RES_ABORT_LSB];
    int unsigned it = p[MS_RES_ITER_LSB+:6];
    // cleared at the next falling edge, after the handshake
    to_clear.push_back(j.id);
    // the job was accepted only once the previous job's stream had been taken to its last beat
    n_checks++;
    if (j.idx != 0 && (llr.last_cycle.size() < j.idx ||
                       longint'(llr.last_cycle[j.idx-1]) >= j.accept_cycle))
      fail($sformatf(
           "%s: accepted in cycle %0d before the previous stream's last beat", d, j.accept_cycle));
    if (a == A_NONE) begin
      super.check_result(j, p);
      n_plain++;
    end else if (raised[j.id] < 0) begin
      fail($sformatf("%s: result before its abort was set", d));
    end else begin
      longint unsigned lat = j.done_cycle - longint'(raised[j.id]);
      longint unsigned lim = 2 * (load_max(j.code) + iter_max(j.code)) + 200;
      n_checks += 4;
      if (!ab) fail($sformatf("%s: result without abort", d));
      if (p[MS_RES_LIM_LSB]) fail($sformatf("%s: aborted result marked as a stop at the limit", d));
      if (p[MS_RES_OK_LSB]) fail($sformatf("%s: aborted result with ok = 1", d));
      if (it >= set.ms_max_iter)
        fail($sformatf("%s: aborted result after %0d iterations (limit %0d)", d, it, set.ms_max_iter
             ));
      if ((a == A_LOAD || a == A_MID) && !in_load[j.id])
        fail($sformatf("%s: stream taken in full %0d cycles after acceptance", d, delay[j.id]));
      if (a == A_LOAD && it != 0)
        fail($sformatf("%s: aborted during its load, %0d iterations reported", d, it));
      if (lat > lim)
        fail($sformatf("%s: result %0d cycles after the abort, at most %0d expected", d, lat, lim));
      if (in_load[j.id]) check_load_cut(j, it);
      if (it == 0) n_ab_load++;
      else n_ab_later++;
    end
    plan.delete(j.id);
    delay.delete(j.id);
    raised.delete(j.id);
    in_load.delete(j.id);
  endfunction

  // The bound of an abort that found the job's load running.
  function void check_load_cut(bnf_tb_job j, int unsigned it);
    string d = j.describe();
    longint unsigned lim = longint'(raised[j.id]) + ABORT_LOAD_RES;
    n_ab_cut++;
    n_checks += 2;
    if (it != 0) fail($sformatf("%s: aborted in its load, %0d iterations reported", d, it));
    if (j.prev_done_cycle >= 0 && longint'(j.prev_done_cycle) + 1 > lim)
      lim = longint'(j.prev_done_cycle) + 1;
    if (longint'(j.valid_cycle) > lim)
      fail($sformatf(
           "%s: aborted in cycle %0d during its load, result valid in cycle %0d: bound %0d",
           d,
           raised[j.id],
           j.valid_cycle,
           lim
           ));
    if (longint'(j.valid_cycle) - raised[j.id] > longint'(max_cut_lat))
      max_cut_lat = longint'(j.valid_cycle) - raised[j.id];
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
          // codeword j.idx's stream is j.idx-th in the driver's order (no reset in this test)
          in_load[i] = (llr.n_done <= j.idx);
        end
      end
    end
  endtask

  virtual task body();
    set.ms_max_iter = 40;
    set_stalls(15, 4);
    ctl.abort_map = '0;
    start();
    if (n_fail != 0) return;
    fork
      drive_aborts();
    join_none
    run_jobs(12 * NUM_CODES);
    repeat (2) step();
    report();
    $display("%s", $sformatf({"INFO: %s: %0d aborted with 0 iterations, %0d after iterations, ",
                              "%0d not aborted"}, name, n_ab_load, n_ab_later, n_plain));
    n_checks++;
    if (n_ab_load == 0 || n_ab_later == 0)
      fail($sformatf(
           "aborts did not land both in a load and after an iteration (%0d, %0d)",
           n_ab_load,
           n_ab_later
           ));
    $display("%s", $sformatf("INFO: %s: %0d aborts in a load, result valid up to %0d cycles after",
                             name, n_ab_cut, max_cut_lat));
    if (n_plain == 0) fail("no job ran without abort");
    if (n_ab_cut < 4) fail($sformatf("only %0d aborts found a load running", n_ab_cut));
    if (ctl.abort_map != '0) fail("abort map not cleared");
  endtask
endclass
