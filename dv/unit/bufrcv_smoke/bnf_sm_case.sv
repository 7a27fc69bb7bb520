// bnf_sm_case: one read codeword of the smoke test: its true content, the decode plan (which
// decode step succeeds), the expected report, and the progress seen so far.
//
// Decode steps: 0 bit-flip on the first read, 1 hard min-sum on it, then for retry k
// (k = 0 .. retry_steps - 1) 2 + 2k bit-flip and 3 + 2k hard min-sum on the re-read, then
// 2 + 2 * retry_steps the soft min-sum. A plan succeeds at one step or never (-1).
class bnf_sm_case;
  int id;
  int tag;
  int cw;
  int code;
  int ch;
  int ce;
  int row;
  int retry_steps;
  int succeed;  // decode step that succeeds, -1 = uncorrectable
  bit clean;  // first read has no error (bit-flip succeeds with 0 flips)
  bit miscorrect;  // bit-flip reports success with 0 flips on a read that has an error
  bit drop_reread;  // the scheduler drops the first re-read
  byte unsigned drop_status;  // the status the scheduler gives that drop
  bit hold_bf;  // the bit-flip model holds the first decode until released (abort test)
  bit aborted;  // aborted by the test: only the ABORTED status is expected
  bit status_only;  // the ladder is cut short: only the status is checked
  byte unsigned info[];  // 2,080 information bytes, CRC included
  logic [W-1:0] parity[];
  // progress
  int step;
  int reads;
  int rereads_seen;
  int soft_slots[$];
  bit reported;
  // expected report
  byte unsigned exp_status;
  int exp_tier;
  int exp_retry;
  int exp_iter;
  int exp_flips;
  bit exp_crc;

  function new(int id, int tag, int cw);
    this.id = id;
    this.tag = tag;
    this.cw = cw;
    this.step = 0;
    this.reads = 0;
    this.rereads_seen = 0;
    this.reported = 1'b0;
    this.clean = 1'b0;
    this.miscorrect = 1'b0;
    this.drop_reread = 1'b0;
    this.drop_status = 8'h08;
    this.hold_bf = 1'b0;
    this.aborted = 1'b0;
    this.status_only = 1'b0;
  endfunction

  // Steps of each kind and the history a decoder model reports for them.
  function bit is_bf_step(int s);
    return (s == 0) || (s >= 2 && s < 2 + 2 * retry_steps && (s % 2) == 0);
  endfunction
  function int soft_step();
    return 2 + 2 * retry_steps;
  endfunction
  function int bf_iter(int s);
    return 3 + s;
  endfunction
  function int bf_flips(int s);
    return (s == 0 && (clean || miscorrect)) ? 0 : 7 + s;
  endfunction
  function int ms_iter(int s);
    return 11 + s;
  endfunction

  // The read attempt whose data a decode step works on: 0 first read, 1 + k retry k, then the
  // soft read.
  function int step_read(int s);
    if (s < 2) return 0;
    if (s < soft_step()) return 1 + (s - 2) / 2;
    return 1 + retry_steps;
  endfunction

  // Expected report from the plan (the specification's escalation rules).
  function void expect_report();
    int last;
    last = (succeed < 0) ? soft_step() : succeed;
    exp_iter = 0;
    exp_flips = 0;
    for (int s = 0; s <= last; s++) begin
      if (s == soft_step() || !is_bf_step(s)) begin
        if (ms_iter(s) > exp_iter) exp_iter = ms_iter(s);
      end else begin
        if (bf_iter(s) > exp_iter) exp_iter = bf_iter(s);
        exp_flips += bf_flips(s);
      end
    end
    if (last == 0) exp_tier = 0;
    else if (last == 1) exp_tier = 1;
    else if (last < soft_step()) exp_tier = 2;
    else exp_tier = 3;
    exp_retry = (last < 2) ? 0 : ((last < soft_step()) ? 1 + (last - 2) / 2 : retry_steps);
    exp_crc   = miscorrect;
    if (succeed < 0 || miscorrect) exp_status = 8'h08;
    else exp_status = 8'h00;
  endfunction
endclass
