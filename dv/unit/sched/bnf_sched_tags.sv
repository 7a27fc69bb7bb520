// bnf_sched_tags: the testbench's view of each tag (the queue manager's tag table) and of each
// recovery context: a tag is in use from its command's submission until its done report has
// been taken, its staging has finished, every re-read of it has ended and, for a read whose
// done had status OK, every codeword of it has been reported on rc_cw_*; only then is it given
// to a new command.
class bnf_sched_tags;
  typedef enum int {
    T_FREE,
    T_OFFERED,
    T_QUEUED
  } tstate_e;

  tstate_e      state    [ NUM_TAGS];
  bnf_sched_cmd cmd      [ NUM_TAGS];
  bit           done_seen[ NUM_TAGS];
  bit           issued   [ NUM_TAGS];
  bit           aborted  [ NUM_TAGS];
  longint       t_acc    [ NUM_TAGS];
  int           stg_left [ NUM_TAGS];  // staging reports still to come
  int           rr_left  [ NUM_TAGS];  // re-reads still to request
  int           rr_out   [ NUM_TAGS];  // re-reads requested and not ended
  int           cw_left  [ NUM_TAGS];  // codewords in recovery still to report on rc_cw_*
  // recovery contexts
  bit           ctx_used [BUF_SLOTS];
  int           ctx_tag  [BUF_SLOTS];

  function new();
    reset();
  endfunction

  function void reset();
    for (int t = 0; t < NUM_TAGS; t++) begin
      state[t] = T_FREE;
      cmd[t] = null;
      done_seen[t] = 1'b0;
      issued[t] = 1'b0;
      aborted[t] = 1'b0;
      stg_left[t] = 0;
      rr_left[t] = 0;
      rr_out[t] = 0;
      cw_left[t] = 0;
    end
    for (int c = 0; c < BUF_SLOTS; c++) ctx_used[c] = 1'b0;
  endfunction

  function int n_used();
    int n;
    n = 0;
    for (int t = 0; t < NUM_TAGS; t++) if (state[t] != T_FREE) n++;
    return n;
  endfunction

  // A random free tag, -1 if none.
  function int alloc();
    int fr[$];
    for (int t = 0; t < NUM_TAGS; t++) if (state[t] == T_FREE) fr.push_back(t);
    if (fr.size() == 0) return -1;
    return fr[$urandom_range(fr.size()-1)];
  endfunction

  function int alloc_ctx();
    int fr[$];
    for (int c = 0; c < BUF_SLOTS; c++) if (!ctx_used[c]) fr.push_back(c);
    if (fr.size() == 0) return -1;
    return fr[$urandom_range(fr.size()-1)];
  endfunction

  // A re-read has ended (its operation ended with OK, or its drop report was taken).
  function void rr_end(int ctx);
    if (ctx_used[ctx]) begin
      ctx_used[ctx] = 1'b0;
      if (rr_out[ctx_tag[ctx]] > 0) rr_out[ctx_tag[ctx]]--;
    end
  endfunction

  // A new command takes tag t.
  function void start(int t, bnf_sched_cmd c);
    cmd[t] = c;
    state[t] = T_OFFERED;
    done_seen[t] = 1'b0;
    issued[t] = 1'b0;
    aborted[t] = 1'b0;
    stg_left[t] = (c.kind == OPK_PROGRAM) ? ((c.stg_err_at >= 0) ? c.stg_err_at + 1 : c.cwc) : 0;
    rr_left[t] = c.n_rr;
    rr_out[t] = 0;
    cw_left[t] = 0;
  endfunction

  // Tags whose every piece has ended are given back.
  function void release_done();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (state[t] == T_QUEUED && done_seen[t] && stg_left[t] == 0 && rr_out[t] == 0 &&
          (rr_left[t] == 0 || aborted[t] || !issued[t]) && cw_left[t] == 0) begin
        state[t] = T_FREE;
      end
    end
  endfunction

  // Tags still in use, for a drain failure message.
  function string busy_str();
    string s;
    int n;
    s = "";
    n = 0;
    for (int t = 0; t < NUM_TAGS && n < 6; t++) begin
      if (state[t] != T_FREE) begin
        s = {
          s,
          $sformatf(
              " tag %0d(state %0d done %0d issued %0d staging %0d re-reads %0d+%0d cw %0d)",
              t,
              state[t],
              done_seen[t],
              issued[t],
              stg_left[t],
              rr_left[t],
              rr_out[t],
              cw_left[t]
          )
        };
        n++;
      end
    end
    return s;
  endfunction

  // Commands of die d and class ring/kind still queued or on the die (for directed traffic).
  function int n_live(int die, int kind, int ring);
    int n;
    n = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (state[t] != T_FREE && !done_seen[t] && cmd[t] != null && cmd[t].die == die &&
          cmd[t].kind == kind && (ring < 0 || cmd[t].ring == ring))
        n++;
    end
    return n;
  endfunction
endclass
