// bnf_tlm_errlog: the reference model's error log, error status and per-die error counters.
//
// From the Registers page (sections Interrupts and errors, Error log, Performance and per-die
// counters) and the Queue manager page (sections Pieces and status, Completion writer): every
// command that completes with a status other than OK leaves one 128-bit record when its
// completion entry issues, and an entry lost to a completion-write error leaves one more record
// with the lost bit (86) set; records go into a 16-entry FIFO, and a record that finds it full
// is dropped and sets ERR_STATUS[10]. Each applied report sets the ERR_STATUS bit of its status;
// program fails, erase fails, uncorrectable codewords and time-outs count per die, saturating at
// 255. A rebuild read (Cross-die XOR parity, "Error log") is logged unless it completes
// REBUILT, with its failing member index in bits [95:88] (FFh when none, 00h for every other
// command); its members' uncorrectable codewords count on the members' dies. Bit [87] of a
// read's record is the "corrected by BCH" flag of its decode history (the Outer BCH code page,
// "Recovery with BCH"; the Registers page still calls the bit reserved). The model is fed,
// in completion order, with the predictions the scoreboard matched (sync) and with the lost
// entries the test caused (lost); the test pops the records it reads.
class bnf_tlm_errlog;

  localparam int DEPTH = 16;
  localparam int CNT_MAX = 255;

  typedef struct {
    logic [127:0]    rec;   // expected record (time stamp zero)
    logic [127:0]    care;  // bits compared
    longint unsigned t_lo;  // core cycle (bnf_ctl_if) window of the time stamp
    longint unsigned t_hi;
    string           what;
  } rec_t;

  rec_t held[$];  // what the block's log holds, oldest first
  int unsigned n_logged;
  int unsigned n_dropped;
  logic [11:0] err_status;
  int die_err[NUM_DIES][4];  // program, erase, uncorrectable, time-out
  int unsigned n_synced;  // completions of the scoreboard already taken

  function new();
    clear_counters();
    err_status = 12'h0;
    n_synced   = 0;
  endfunction

  function void clear_counters();
    foreach (die_err[d, k]) die_err[d][k] = 0;
  endfunction

  // ERR_STATUS bit of a status code, or -1 for OK and ABORTED.
  static function int err_bit(logic [7:0] st);
    case (st)
      ST_FETCH_ERR: return ERRB_FETCH;
      ST_HOST_RD_ERR: return ERRB_HOST_RD;
      ST_HOST_WR_ERR: return ERRB_HOST_WR;
      ST_UNCORR: return ERRB_UNCORR;
      ST_PROG_FAIL, ST_ERASE_FAIL: return ERRB_PROG_ERASE;
      ST_TIMEOUT: return ERRB_TIMEOUT;
      ST_DIE_OFFLINE: return ERRB_OFFLINE;
      ST_INT_DATA_ERR: return ERRB_WR_CRC;
      ST_INVALID: return ERRB_INVALID;
      default: return -1;
    endcase
  endfunction

  function void count(int die, int kind);
    if (die < 0 || die >= NUM_DIES) return;
    if (die_err[die][kind] < CNT_MAX) die_err[die][kind]++;
  endfunction

  // The reports of one command: their ERR_STATUS bits and per-die counts.
  function void apply_reports(bnf_tlm_pred p);
    int b;
    b = err_bit(p.status);
    if (b >= 0) err_status[b] = 1'b1;
    if (p.status == ST_PROG_FAIL) count(p.d.die, 0);
    if (p.status == ST_ERASE_FAIL) count(p.d.die, 1);
    if (p.status == ST_TIMEOUT) count(p.d.die, 3);
    // A rebuild's member codewords count on their own dies.
    if (p.is_rebuild) begin
      foreach (p.mem_uncorr_die[i]) count(p.mem_uncorr_die[i], 2);
      return;
    end
    // A read's codeword reports (present when its array operation succeeded).
    if (p.d.opc == DOP_READ && p.status != ST_FETCH_ERR && p.status != ST_INVALID &&
        p.status != ST_TIMEOUT && p.status != ST_DIE_OFFLINE && p.status != ST_ABORTED) begin
      for (int i = 0; i < p.n_cw; i++) begin
        b = err_bit(p.cw_status[i]);
        if (b >= 0) err_status[b] = 1'b1;
        if (p.cw_status[i] == ST_UNCORR) count(p.d.die, 2);
      end
    end
  endfunction

  // The record of command p (its completion entry c, or null for a lost entry whose tag the
  // test cannot see), with the bits that are compared.
  function void make(bnf_tlm_pred p, bnf_cpl c, bit lost, output logic [127:0] rec,
                     output logic [127:0] care);
    bnf_desc d;
    bit is_read;
    d    = p.d;
    rec  = 128'h0;
    care = {32'h0, {96{1'b1}}};
    is_read = d.opc == DOP_READ && p.status != ST_FETCH_ERR && p.status != ST_INVALID;
    // A rebuild read refused for its member list (INVALID from an entry) was a valid
    // descriptor: its record carries its failed mask (none, as for an invalid descriptor) and
    // zero decode fields.
    if (p.is_rebuild) is_read = 1'b1;
    rec[15:0]  = (p.status == ST_FETCH_ERR) ? CID_NONE : d.cid;
    rec[23:16] = p.status;
    if (c != null) rec[31:24] = 8'(c.tag());
    else care[31:24] = 8'h0;
    if (p.status != ST_FETCH_ERR) begin
      rec[51:32] = d.row;
      rec[59:52] = 8'(d.die);
    end
    rec[61:60] = 2'(d.ring);
    if (is_read) begin
      rec[71:64] = p.fail_mask;
      if (!p.predictable) care[71:64] = 8'h0;
      if (p.chk_info) begin
        rec[74:72] = p.info[8:6];
        rec[78:75] = p.info[12:9];
        rec[84:79] = p.info[5:0];
        rec[85] = p.info[15];
        care[85:72] = care[85:72] & {p.info_mask[15], p.info_mask[12:9], p.info_mask[8:6],
                                     p.info_mask[5:0]};
        // corrected by the outer BCH code (the Outer BCH code page, "Recovery with BCH");
        // zero for the reads of codes without BCH parity
        rec[87] = p.info[13] & p.info_mask[13];
      end else begin
        care[85:72] = 14'h0;
        care[87] = 1'b0;
      end
    end
    rec[86] = lost;
    rec[95:88] = p.member;
  endfunction

  function void push(logic [127:0] rec, logic [127:0] care, bnf_tlm_pred p, longint unsigned t_hi,
                     string what);
    rec_t r;
    r.rec  = rec;
    r.care = care;
    r.t_lo = p.d.submit_cycle;
    r.t_hi = t_hi;
    r.what = what;
    if (held.size() >= DEPTH) begin
      n_dropped++;
      err_status[ERRB_LOG_OVF] = 1'b1;
      return;
    end
    n_logged++;
    held.push_back(r);
  endfunction

  // A completion the firmware read (in completion order).
  function void on_cpl(bnf_tlm_pred p, bnf_cpl c);
    logic [127:0] rec;
    logic [127:0] care;
    apply_reports(p);
    if (c.status() == ST_OK || c.status() == ST_REBUILT) return;
    make(p, c, 1'b0, rec, care);
    push(rec, care, p, c.cycle, {"record of ", p.d.sprint()});
  endfunction

  // Takes the scoreboard's completions not yet seen (done_q / done_cpl, in completion order).
  function void sync(const ref bnf_tlm_pred done_q[$], const ref bnf_cpl done_cpl[$]);
    while (n_synced < done_q.size()) begin
      on_cpl(done_q[n_synced], done_cpl[n_synced]);
      n_synced++;
    end
  endfunction

  // The completion entry of p was lost to a completion-write error: a failed command has
  // logged its record at issue (its status bit set then), and the error logs it again with the
  // lost bit; t_hi is a core cycle after the error response.
  function void lost(bnf_tlm_pred p, longint unsigned t_hi);
    logic [127:0] rec;
    logic [127:0] care;
    apply_reports(p);
    err_status[ERRB_CPL_WR] = 1'b1;
    if (p.status != ST_OK) begin
      make(p, null, 1'b0, rec, care);
      push(rec, care, p, t_hi, {"record of ", p.d.sprint()});
    end
    make(p, null, 1'b1, rec, care);
    push(rec, care, p, t_hi, {"lost-completion record of ", p.d.sprint()});
  endfunction

  // Field-by-field comparison of a record read from the log with the oldest expected one;
  // cyc_ofs converts the time stamp (CYCLES_LO) to the harness's core cycle. Returns "" when
  // they agree.
  function string compare(logic [127:0] got, rec_t e, longint cyc_ofs);
    string  s;
    longint ts;
    s = "";
    if (((got ^ e.rec) & e.care & 128'h0000_0000_0000_0000_0000_0000_FFFF_FFFF) != 0)
      s = {s, $sformatf(" id/status/tag %08h, expected %08h", got[31:0], e.rec[31:0])};
    if (((got[63:32] ^ e.rec[63:32]) & e.care[63:32]) != 0)
      s = {s, $sformatf(" row/die/ring %08h, expected %08h", got[63:32], e.rec[63:32])};
    if (((got[71:64] ^ e.rec[71:64]) & e.care[71:64]) != 0)
      s = {s, $sformatf(" mask %02h, expected %02h", got[71:64], e.rec[71:64])};
    if (((got[85:72] ^ e.rec[85:72]) & e.care[85:72]) != 0)
      s = {
        s,
        $sformatf(
            " tier %0d retry %0d iter %0d crc %0b, expected %0d %0d %0d %0b",
            got[74:72],
            got[78:75],
            got[84:79],
            got[85],
            e.rec[74:72],
            e.rec[78:75],
            e.rec[84:79],
            e.rec[85]
        )
      };
    if (got[86] !== e.rec[86])
      s = {s, $sformatf(" lost bit %0b, expected %0b", got[86], e.rec[86])};
    if (((got[87] ^ e.rec[87]) & e.care[87]) != 0)
      s = {s, $sformatf(" corrected-by-BCH bit 87 %0b, expected %0b", got[87], e.rec[87])};
    if (got[95:88] !== e.rec[95:88])
      s = {s, $sformatf(" member index %02h, expected %02h", got[95:88], e.rec[95:88])};
    if (e.care[31:24] == 8'h0 && int'(got[31:24]) >= NUM_TAGS)
      s = {s, $sformatf(" tag %0d out of range", got[31:24])};
    ts = longint'(got[127:96]) + cyc_ofs;
    // The offset is measured with one APB read: a few cycles of slack.
    if (ts + 8 < longint'(e.t_lo) || ts > longint'(e.t_hi) + 8)
      s = {s, $sformatf(" time stamp at core cycle %0d, outside [%0d, %0d]", ts, e.t_lo, e.t_hi)};
    return s;
  endfunction

  // The record a read of the log must return next (the oldest held).
  function bit pop(output rec_t e);
    if (held.size() == 0) return 1'b0;
    e = held.pop_front();
    return 1'b1;
  endfunction

  // DIE_ERR[die] as the Registers page lays it out.
  function logic [31:0] die_err_word(int die);
    return {8'(die_err[die][3]), 8'(die_err[die][2]), 8'(die_err[die][1]), 8'(die_err[die][0])};
  endfunction

endclass
