// reread_erase: a re-read never reaches its block after a later erase of that block (the Die
// scheduler page, "Reads in recovery"; the Recovery controller page, "Re-reads and block order").
//
// With the full-length ladder of bnf_test_rcv_base, pages whose read-offset optimum and cell
// noise make the reference model predict a correction at step 0 of the retry ladder (the first
// read fails bit-flip and hard min-sum decoding, the re-read at offset set 0 succeeds), so each
// read's codeword is re-read after its done. Two cases, each on its own die and block:
//   - queued behind: the read is submitted and the erase of its block at once after it, so the
//     erase is queued behind the read before the read's done;
//   - arriving later: the read is submitted alone; once its first array read is in the die's
//     log and DIE_STATE shows the die's sequencer idle again (the read's done is out), and
//     before its re-read, the erase of its block is submitted.
// Checked: every read completes OK with the programmed data (the scoreboard against the
// reference model, which predicts the read before the erase; its per-codeword checks compare
// the decoder runs, the re-read request and the report), the prediction is the retry tier with
// one step, the erase completes OK, and the die's log holds the read and its re-read of the page,
// both before the erase started (in the second case the re-read had not yet happened when the
// erase was submitted). Without the hold of the Die scheduler page the erase runs between the
// read and its re-read, and the re-read decodes an erased page.
class bnf_test_reread_erase extends bnf_test_rcv_base;

  localparam logic [15:0] R_DIE_STATE = 16'h0C00;  // + 4 * die (Registers page)

  // array reads of a row in the die's log: all of them, and those before the die's first erase
  // after the test's mark
  int n_before[2];
  int erases0[2];
  bit seen_erase[2];

  function new(bnf_env env);
    super.new("reread_erase", env);
  endfunction

  function int reads_of(int die, int row);
    int n;
    n = 0;
    foreach (env.dies[die].read_log[i]) if (env.dies[die].read_log[i].row == row) n++;
    return n;
  endfunction

  // Follows die's erase count from now on: the reads of row logged when the first erase starts.
  task watch_erase(int k, int die, int row);
    erases0[k] = env.dies[die].n_erases;
    seen_erase[k] = 1'b0;
    fork
      begin
        while (env.dies[die].n_erases == erases0[k]) env.wait_cycles(1);
        n_before[k]   = reads_of(die, row);
        seen_erase[k] = 1'b1;
      end
    join_none
  endtask

  virtual task body();
    page_err_t cand[$];
    int die[2];
    int row[2];
    bnf_desc er[2];
    int n_at_submit;
    setup_ladder();
    env.set_array_times(plusarg_int("T_R", 600), 2500, 3000);
    init_env();
    if (failed()) return;
    for (int k = 0; k < 2; k++) begin
      die[k] = (k + 1) % NUM_DIES;
      row[k] = env.make_row(40 + 2 * k + env.rng.range(0, 1), env.rng.range(0, 255));
      program_page(die[k], row[k]);
      if (failed()) return;
      cand = '{
          '{0.35, OFFS[0]},
          '{0.30, OFFS[0]},
          '{0.33, OFFS[0]},
          '{0.37, OFFS[0]},
          '{0.28, OFFS[0]},
          '{0.39, OFFS[0]}
      };
      if (!search_page(
              $sformatf("case %0d", k), die[k], row[k], 0, cand, TIER_RETRY, 1, 1'b1, 1'b0
          ))
        return;
    end
    // Case 0: the erase queued behind the read.
    watch_erase(0, die[0], row[0]);
    submit_read(die[0], row[0], 0, 1);
    er[0] = env.new_erase(RING_MAINT, die[0], row[0]);
    env.submit(er[0]);
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    // Case 1: the erase arrives after the read's done, while its codeword is in recovery.
    watch_erase(1, die[1], row[1]);
    n_at_submit = reads_of(die[1], row[1]);
    submit_read(die[1], row[1], 0, 1);
    wait_sequencer_idle(die[1], row[1], n_at_submit);
    if (failed()) return;
    n_at_submit = reads_of(die[1], row[1]) - n_at_submit;
    er[1] = env.new_erase(RING_MAINT, die[1], row[1]);
    env.submit(er[1]);
    wait_all(plusarg_int("MAX_CYCLES", 3_000_000));
    if (failed()) return;
    if (n_at_submit != 1)
      fail($sformatf(
           "case 1: %0d array reads of the page when the erase was submitted, expected 1 %s",
           n_at_submit,
           "(the erase must arrive before the re-read)"
           ));
    for (int k = 0; k < 2; k++) check_case(k, rd_cmds[k], er[k], die[k], row[k]);
    check_counts(2);
    foreach (rd_cmds[k]) measure($sformatf("case %0d", k), rd_cmds[k]);
  endtask

  // Waits until the read's first array read of row is logged and the die's sequencer is idle
  // again (DIE_STATE[die] bit 0, the active engine, clear): the read's done has been sent.
  task wait_sequencer_idle(int die, int row, int n0);
    logic [31:0] v;
    int n;
    n = 0;
    while (reads_of(
        die, row
    ) == n0) begin
      env.wait_cycles(16);
      n += 16;
      if (n > 2_000_000) begin
        fail("case 1: the read's array read never came");
        return;
      end
    end
    do begin
      env.fw.rd(R_DIE_STATE + 16'(4 * die), v);
      n += 1;
      if (n > 2_000_000) begin
        fail("case 1: the die's sequencer never became idle");
        return;
      end
    end while (v[0]);
    bnf_report::info(
        1, name, $sformatf(
        "case 1: die %0d idle at core cycle %0d, erase submitted", die, env.ctl_vif.cycle));
  endtask

  function void check_case(int k, bnf_desc rd, bnf_desc er, int die, int row);
    bnf_tlm_pred p;
    int n_all;
    p = pred_of(rd);
    if (p == null || !env.cpl_of.exists(int'(rd.cid)) || !env.cpl_of.exists(int'(er.cid))) begin
      fail($sformatf("case %0d: no completion of the read or the erase", k));
      return;
    end
    if (p.status != ST_OK || p.cw_tier[0] != TIER_RETRY || p.cw_retry[0] != 1)
      fail($sformatf(
           "case %0d: the model predicts %s, not a correction at ladder step 0", k, p.sprint()));
    if (env.cpl_of[int'(rd.cid)].status() != ST_OK)
      fail($sformatf(
           "case %0d: read completed with status %02h", k, env.cpl_of[int'(rd.cid)].status()));
    if (env.cpl_of[int'(er.cid)].status() != ST_OK)
      fail($sformatf(
           "case %0d: erase completed with status %02h", k, env.cpl_of[int'(er.cid)].status()));
    n_all = reads_of(die, row);
    if (!seen_erase[k]) begin
      fail($sformatf("case %0d: the die never started the erase", k));
    end else if (n_before[k] < 2 || n_before[k] != n_all) begin
      fail($sformatf(
           "case %0d: %0d array reads of row %05h before the erase, %0d in all (expected the %s",
           k,
           n_before[k],
           row,
           n_all,
           "read and its re-read, both before the erase)"
           ));
    end
    $display("MEASURE %s case %0d: %0d array reads of the page before the erase, %0d in all", name,
             k, n_before[k], n_all);
  endfunction

endclass
