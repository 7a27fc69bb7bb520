// bnf_tlm_rlt: the reference model's read-level sweep (opcode 09h).
//
// From the Read-level tracking page (sections Sweep command, Valley search, Tracked-offset
// table, Registers) and the Interfaces page (Descriptor, Completion entry). A sweep reads one
// codeword at the offset sets RLT_SET[0 .. n-1], n = sweep_num (values above 8 act as 8), as
// the die model returns it: the ones count c_k of the raw bits at the signed first byte of
// RLT_SET[k] (bnf_tlm_model::ones_of, the die model's cells). The differences
// d_i = |c_(i+1) - c_i|, i = 0 .. n-2; the chosen index is the lowest i of the smallest
// difference (tie_hi = 0) or the highest (tie_hi = 1); with n < 2 none is set and the index is
// 0. When apply is set, none is clear and the sweep completes OK, the die's and block group's
// entry becomes {1, index}. Completion word 1 and the 32-byte result area are those of the
// Sweep command section; a sweep that fails (ABORTED, TIMEOUT, DIE_OFFLINE) applies nothing
// and writes no result area. After a sweep the die's read offset is RLT_SET[n-1] on the die,
// and the die's next read sends its own set whatever it is (the die's current set is unknown
// to the sequencer). The model is called in submission order; a test reads a group after its
// sweep has completed, so that the read sees the sweep's table write.
//
// Validation (the Queue manager's rules for 09h): another ring than erase/maintenance,
// cw_count other than 1, cw_start at or above CW_PER_PAGE, a code index not below NUM_CODES or
// not loaded, a result address not aligned to 32 or with bits above AXI_AW, a nonzero reserved
// field (words 3, 6, 7, word 2 [23:16], word 8 except [16]) make it INVALID.
typedef class bnf_tlm_model;

class bnf_tlm_rlt;

  localparam int RES_BYTES = 32;

  typedef struct {
    int              die;
    int              grp;
    int              row;
    int              cw;
    int              code;
    int              n;               // reads of the sweep
    int              cnt[8];          // ones counts, zero at k >= n
    int              off[8];          // signed read offset of each read
    logic [31:0]     feat[8];         // read-offset feature bytes of each read
    bit              none;
    int              idx;
    int              dmin;            // smallest difference (0 with none)
    bit              apply;
    bit              applied;
    bit              prev_trk;        // the entry before the sweep
    int              prev_idx;
    longint unsigned res_addr;        // 0: no result area
    logic [31:0]     word1;
    byte unsigned    res[RES_BYTES];
  } sweep_t;

  bnf_tlm_model m;
  sweep_t sw[int];  // command id -> the sweep as predicted
  int unsigned n_sweeps;

  function new(bnf_tlm_model m);
    this.m = m;
  endfunction

  function int sweep_n();
    return (m.fw.rlt_num > 8) ? 8 : m.fw.rlt_num;
  endfunction

  // The valley of counts c[0 .. n-1] (Valley search): none, index, smallest difference.
  static function void valley(const ref int c[8], input int n, input bit tie_hi, output bit none,
                              output int idx, output int dmin);
    none = (n < 2);
    idx  = 0;
    dmin = 0;
    for (int i = 0; i + 1 < n && i < 7; i++) begin
      int di;
      di = c[i+1] - c[i];
      if (di < 0) di = -di;
      if (i == 0 || di < dmin || (tie_hi && di == dmin)) begin
        dmin = di;
        idx  = i;
      end
    end
  endfunction

  // Validity of a sweep descriptor (w: its packed words).
  function bit invalid(bnf_desc d, const ref logic [31:0] w[16]);
    longint unsigned amask;
    amask = ~((64'h1 << AXI_AW) - 1);
    if (d.ring != RING_MAINT) return 1'b1;
    if (d.cw_count != 1) return 1'b1;
    if (d.cw_start >= m.fw.cw_per_page) return 1'b1;
    if (d.code >= NUM_CODES || !m.fw.code_loaded[d.code]) return 1'b1;
    if ((d.daddr % 32) != 0 || (d.daddr & amask) != 0) return 1'b1;
    if (w[2][23:16] != 0 || w[3] != 0 || w[6] != 0 || w[7] != 0) return 1'b1;
    if ((w[8] & ~32'h0001_0000) != 0) return 1'b1;
    if (w[10] != 0 || w[11] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // The prediction of a valid sweep whose die works: counts, valley, word 1, result area, the
  // table write.
  function void predict(bnf_tlm_pred p);
    bnf_desc d;
    sweep_t s;
    int k;
    d          = p.d;
    s.die      = d.die;
    s.row      = int'(d.row);
    s.grp      = int'(d.row[19:16]);
    s.cw       = d.cw_start;
    s.code     = d.code;
    s.n        = sweep_n();
    s.apply    = d.apply;
    s.res_addr = d.daddr;
    for (int i = 0; i < 8; i++) begin
      s.cnt[i]  = 0;
      s.off[i]  = int'($signed(m.fw.rlt_set[i][7:0]));
      s.feat[i] = m.fw.rlt_set[i];
    end
    for (int i = 0; i < s.n; i++) s.cnt[i] = m.ones_of(s.die, s.row, s.cw, s.code, s.off[i]);
    valley(s.cnt, s.n, m.fw.rlt_tie_hi, s.none, s.idx, s.dmin);
    s.applied = s.apply && !s.none;
    k = (s.die << 4) | s.grp;
    s.prev_trk = m.rlt_trk.exists(k);
    s.prev_idx = s.prev_trk ? m.rlt_trk[k] : 0;
    if (s.applied) m.rlt_set_entry(s.die, s.grp, 1'b1, s.idx);
    s.word1 = {
      16'(s.dmin > 65535 ? 65535 : s.dmin), 4'd0, 4'(s.n), 3'd0, s.applied, s.none, 3'(s.idx)
    };
    foreach (s.res[i]) s.res[i] = 8'h00;
    for (int i = 0; i < 8; i++) begin
      s.res[2*i]   = s.cnt[i][7:0];
      s.res[2*i+1] = s.cnt[i][15:8];
    end
    s.res[16] = 8'(s.idx);
    s.res[17] = {6'd0, s.applied, s.none};
    s.res[18] = 8'(s.n);
    s.res[20] = s.word1[23:16];
    s.res[21] = s.word1[31:24];
    p.status = ST_OK;
    p.chk_info = 1'b1;
    p.info = s.word1;
    // With none the page gives no smallest difference: word 1 [31:16] is not checked then.
    p.info_mask = s.none ? 32'h0000_FFFF : 32'hFFFF_FFFF;
    // The die holds RLT_SET[n-1]; the model's get-features prediction does not rely on it.
    m.feat_unknown[longint'(s.die)] = 1'b1;
    m.last_fail[s.die] = 1'b0;
    sw[int'(d.cid)] = s;
    n_sweeps++;
  endfunction

  // A sweep found by an abort: it completes ABORTED, the table keeps its entry (the prediction
  // had applied it), no result area.
  function void expect_aborted(bnf_tlm_pred p);
    int cid;
    cid = int'(p.d.cid);
    p.status = ST_ABORTED;
    p.chk_info = 1'b0;
    if (!sw.exists(cid)) return;
    if (sw[cid].applied)
      m.rlt_set_entry(sw[cid].die, sw[cid].grp, sw[cid].prev_trk, sw[cid].prev_idx);
    sw[cid].applied = 1'b0;
  endfunction

  function string sprint(int cid);
    string s;
    if (!sw.exists(cid)) return "no sweep";
    s = $sformatf(
        "die %0d group %0d row %05h cw %0d n %0d counts",
        sw[cid].die,
        sw[cid].grp,
        sw[cid].row,
        sw[cid].cw,
        sw[cid].n
    );
    for (int i = 0; i < sw[cid].n; i++) s = {s, $sformatf(" %0d", sw[cid].cnt[i])};
    s = {
      s,
      $sformatf(
          " -> none %0d idx %0d (offset %0d) diff %0d applied %0d word1 %08h",
          sw[cid].none,
          sw[cid].idx,
          sw[cid].off[sw[cid].idx],
          sw[cid].dmin,
          sw[cid].applied,
          sw[cid].word1
      )
    };
    return s;
  endfunction

endclass
