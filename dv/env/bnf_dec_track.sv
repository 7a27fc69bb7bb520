// bnf_dec_track: per-codeword decode records built from the bound monitor's events
// (bnf_dec_mon_pkg), for the scoreboard's per-codeword checks.
//
// A decoder result names a context, which is a slot that its codeword owns (Recovery
// controller, "Contexts"): every arrival of read data in a slot names the codeword (tag,
// codeword index) that the slot holds, so a result for context s belongs to the codeword that
// last arrived in slot s. Per codeword (key tag << 3 | cw) the record holds its decoder runs in
// order (bit-flip, hard or soft min-sum, with ok, iterations and flips), its read attempts (the
// arrivals of its read data: the first read and every re-read), its re-read requests and its
// report on rc_cw. take() hands a codeword's record over and forgets it; the scoreboard takes
// the records of every read at its completion, and the queue manager reuses a tag only after
// the command's completion, so keys never mix; clear() forgets everything (a reset of the block).
// The member reads of a rebuild read (Cross-die XOR parity) hold tags of their own and complete
// nothing, so nobody takes their records: an arrival for a codeword whose record already holds
// its report starts a new record (the old one, of an earlier holder of the tag, is dropped and
// counted in n_stale).
// In the gate-level run (BNF_GLS) no monitor is bound (it reads internal names of bnf_top):
// MON_BOUND is clear, no event arrives and the scoreboard leaves out the checks of the records.
class bnf_dec_track;

`ifdef BNF_GLS
  localparam bit MON_BOUND = 1'b0;
`else
  localparam bit MON_BOUND = 1'b1;
`endif

  typedef struct {
    int unsigned dec[$];  // [27:26] kind, [25] ok, [21:16] iter, [15:0] flips
    int unsigned rrd[$];  // [8] soft, [3:0] oset
    int n_arrive;  // read attempts: arrivals of the codeword's read data in a slot
    bit has_rpt;
    int n_rpt;
    bnf_dec_mon_pkg::dev_t rpt;
  } rec_t;

  int slot_key[int];  // slot -> key of the codeword whose data it holds
  bit ms_soft[int];  // context -> its min-sum job is soft
  rec_t recs[int];
  int rd_start[int];  // command id -> its die's read-log size at submission (scoreboard)
  int unsigned n_events;
  int unsigned n_orphans;
  int unsigned n_stale;  // records dropped by a new arrival after their report
  string first_orphan;

  function new();
  endfunction

  function void enable(bit on);
    bnf_dec_mon_pkg::enable = on;
  endfunction

  function int key(int tag, int cw);
    return (tag << 3) | (cw & 7);
  endfunction

  function void orphan(string what);
    if (n_orphans == 0) first_orphan = what;
    n_orphans++;
    bnf_report::error("dec_track", what);
  endfunction

  function void touch(int k);
    if (!recs.exists(k)) begin
      rec_t r;
      r.has_rpt  = 1'b0;
      r.n_rpt    = 0;
      r.n_arrive = 0;
      recs[k]    = r;
    end
  endfunction

  // Consumes every event the monitor has recorded so far.
  function void drain();
    while (bnf_dec_mon_pkg::ev_q.size() != 0) begin
      bnf_dec_mon_pkg::dev_t e;
      int k;
      e = bnf_dec_mon_pkg::ev_q.pop_front();
      n_events++;
      case (e.kind)
        bnf_dec_mon_pkg::DEV_ARRIVE: begin
          k = key(e.tag, e.cw);
          if (recs.exists(k) && recs[k].n_rpt != 0) begin
            recs.delete(k);
            n_stale++;
          end
          slot_key[e.slot] = k;
          touch(k);
          recs[k].n_arrive++;
        end
        bnf_dec_mon_pkg::DEV_MS_JOB: ms_soft[e.ctx] = e.is_soft;
        bnf_dec_mon_pkg::DEV_BF_RES, bnf_dec_mon_pkg::DEV_MS_RES: begin
          int kind;
          if (!slot_key.exists(e.ctx)) begin
            orphan($sformatf("decoder result for context %0d, whose slot holds no read", e.ctx));
            continue;
          end
          k = slot_key[e.ctx];
          touch(k);
          if (e.kind == bnf_dec_mon_pkg::DEV_BF_RES) kind = 0;
          else kind = (ms_soft.exists(e.ctx) && ms_soft[e.ctx]) ? 2 : 1;
          recs[k].dec.push_back(
              (32'(kind) << 26) | (32'(e.ok) << 25) | (32'(e.iter & 63) << 16) |
                                32'(e.flips & 16'hFFFF));
        end
        bnf_dec_mon_pkg::DEV_RC_RD: begin
          k = key(e.tag, e.cw);
          touch(k);
          recs[k].rrd.push_back((32'(e.is_soft) << 8) | 32'(e.oset & 15));
        end
        bnf_dec_mon_pkg::DEV_RC_CW: begin
          k = key(e.tag, e.cw);
          touch(k);
          recs[k].rpt = e;
          recs[k].has_rpt = 1'b1;
          recs[k].n_rpt++;
        end
        default: ;
      endcase
    end
  endfunction

  // The record of codeword cw of tag (empty when nothing was seen), removed from the table.
  function rec_t take(int tag, int cw);
    rec_t r;
    int   k;
    drain();
    k = key(tag, cw);
    if (recs.exists(k)) begin
      r = recs[k];
      recs.delete(k);
    end else begin
      r.has_rpt  = 1'b0;
      r.n_rpt    = 0;
      r.n_arrive = 0;
    end
    return r;
  endfunction

  // Forgets every record and the monitor's pending events (the block was reset: the commands
  // in flight are dropped and their tags are reused).
  function void clear();
    bnf_dec_mon_pkg::ev_q.delete();
    slot_key.delete();
    ms_soft.delete();
    recs.delete();
    rd_start.delete();
  endfunction

  static function string sdec(int unsigned v);
    string kn[3] = '{"bf", "ms", "soft"};
    return $sformatf(
        "%s:%s:i%0d:f%0d", kn[(v>>26)&3], v[25] ? "ok" : "fail", (v >> 16) & 63, v & 16'hFFFF
    );
  endfunction

endclass
