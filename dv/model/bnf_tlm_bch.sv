// bnf_tlm_bch: the reference model's outer BCH step on the read path.
//
// From the Outer BCH code page, sections "Read path", "Recovery with BCH" and "Registers", and
// the Recovery controller page, "Outer BCH step": with BCH_CTRL.en set and a code of strength
// t > 0, every decoder result that the page's recovery table checks (a bit-flip or min-sum
// success, a min-sum stop at its iteration limit; not a bit-flip stop) passes the syndrome
// check of the decoder's hard decisions (information-part bits 0 .. K + 15 t - 1, the outer
// BCH model bnf_bch_model). Zero syndromes: the result is taken as today (a min-sum stop then
// stays a failure). Nonzero: a correction-engine job; its success (every root inside the
// shortened code, as many as the locator's degree, at most t) corrects the decoder's output in
// place and makes the result a success with the "corrected by BCH" flag, so the DMA's CRC-32
// check decides; its failure makes the result the decoder's failure, and the ladder goes on as
// today. A bit-flip success whose engine job fails leaves the slot holding the bit-flip
// decoder's information part over the raw read's parity (the decoder writes back only the
// information part), and that is what the hard min-sum tier decodes.
//
// Counters as the Registers section defines them: BCH_SYN_NZ (checked results with nonzero
// syndromes), BCH_CORR, BCH_FAIL (engine jobs that succeeded, failed), BCH_BITS (bits the
// successful jobs corrected); they count while BCH_CTRL.en is set (with it clear the engine
// does not run); PERF_CTRL's clear and a reset of the block clear them, and the reset sets
// BCH_CTRL.en to its reset value 1.
//
// For the error-floor test the model also records, per codeword, the residual errors of the
// results the step checks: the bits 0 .. K + 15 t - 1 of the decoder's output that differ from
// the programmed codeword (the model's page image, de-randomized), whether or not BCH_CTRL.en
// is set. The cycle timing of the step is not modelled.
typedef class bnf_tlm_model;

class bnf_tlm_bch;

  // Workspaces of the codec model that this class uses (the top-level model uses 0 .. 7)
  localparam int WS_TRUE = 13;  // the programmed codeword of the codeword being predicted
  localparam int WS_PAT = 14;  // crafted information parts and codewords

  bnf_tlm_model m;

  bit en;  // BCH_CTRL.en as the test programmed it
  int unsigned n_syn_nz;
  int unsigned n_corr;
  int unsigned n_fail;
  int unsigned n_bits;

  // The codeword being predicted (cw_begin .. cw_end)
  bit cur_flag;  // an engine job succeeded
  int cur_resid;  // residual errors of the first checked result (-1: none checked or unknown)
  bit cur_elig;  // a checked result had 1 .. t residual errors
  bit cur_true;  // WS_TRUE holds the programmed codeword

  function new(bnf_tlm_model m);
    this.m = m;
    reset();
  endfunction

  // A reset of the block: BCH_CTRL at its reset value, the counters zero.
  function void reset();
    en = 1'b1;
    clear_counters();
  endfunction

  // PERF_CTRL's clear.
  function void clear_counters();
    n_syn_nz = 0;
    n_corr   = 0;
    n_fail   = 0;
    n_bits   = 0;
  endfunction

  // Bits the syndrome check and the engine cover at strength t (K = INFO_BITS, bytes
  // 0 .. 2,079 of the information part).
  static function int covered_bits(int t);
    return INFO_BITS + 15 * t;
  endfunction

  function void cw_begin(int die, int row, int cw, int code);
    cur_flag  = 1'b0;
    cur_resid = -1;
    cur_elig  = 1'b0;
    cur_true  = 1'b0;
    if (m.bch_t[code] > 0) cur_true = load_true(die, row, cw, code);
  endfunction

  // The programmed codeword cw of (die, row) into WS_TRUE, de-randomized; 0 when the model
  // holds no image of the page.
  function bit load_true(int die, int row, int cw, int code);
    byte unsigned b[];
    longint k;
    int cwb;
    k = m.key(die, row);
    if (!m.img.exists(k) || m.unknown.exists(k)) return 1'b0;
    cwb = m.cw_bytes[code];
    b   = new[cwb];
    for (int i = 0; i < cwb; i++) b[i] = m.img[k][cwb*cw+i];
    m.ws_from_bytes(WS_TRUE, b, 0, cwb);
    if (m.fw.rand_en) bnf_m_randomize(WS_TRUE, 8 * cwb, m.rand_seed_of(row, cw));
    return 1'b1;
  endfunction

  // Bits 0 .. K + 15 t - 1 of workspace ws that differ from WS_TRUE.
  function int residual(int ws, int t);
    int nb;
    int n;
    nb = covered_bits(t);
    n  = 0;
    for (int w = 0; 32 * w < nb; w++) begin
      logic [31:0] x;
      x = bnf_m_ws_get(ws, w) ^ bnf_m_ws_get(WS_TRUE, w);
      if (32 * w + 32 > nb) x = x & ((32'h1 << (nb - 32 * w)) - 1);
      n += $countones(x);
    end
    return n;
  endfunction

  // The step after one decoder result whose output is in ws_dec; ws_slot: the read's bits
  // (the slot of a bit-flip job). is_ms: a min-sum result; lim: it stopped at its iteration
  // limit. Returns the result as the ladder takes it (1: success, to the DMA's transfer and
  // CRC check).
  function bit step(int code, int ws_dec, int ws_slot, bit is_ms, bit ok, bit lim);
    int t;
    int st;
    int r;
    t = m.bch_t[code];
    if (t == 0 || !(ok || (is_ms && lim))) return ok;
    if (cur_true) begin
      r = residual(ws_dec, t);
      if (cur_resid < 0) cur_resid = r;
      if (r >= 1 && r <= t) cur_elig = 1'b1;
    end
    if (!en) return ok;
    st = bnf_m_bch_decode(ws_dec, t);
    if (st == 0) return ok;
    n_syn_nz++;
    if (st == 1) begin
      n_corr++;
      n_bits += bnf_m_bch_nroots();
      cur_flag = 1'b1;
      return 1'b1;
    end
    n_fail++;
    // A bit-flip success wrote its information part back to the slot before the check.
    if (!is_ms && ok) begin
      int nw;
      nw = (m.k_b[code] << m.z_log2[code]) / 32;
      for (int w = 0; w < nw; w++) bnf_m_ws_set(ws_slot, w, bnf_m_ws_get(ws_dec, w));
    end
    return 1'b0;
  endfunction

  // The codeword's BCH record into prediction p (codeword i of the command).
  function void cw_end(bnf_tlm_pred p, int i);
    if (p.cw_bch.size() < p.n_cw) begin
      p.cw_bch   = new[p.n_cw] (p.cw_bch);
      p.cw_resid = new[p.n_cw] (p.cw_resid);
      p.cw_elig  = new[p.n_cw] (p.cw_elig);
    end
    p.cw_bch[i]   = cur_flag;
    p.cw_resid[i] = cur_resid;
    p.cw_elig[i]  = cur_elig;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Crafted patterns for the tests (randomizer off, as page bytes of codeword length)
  // ------------------------------------------------------------------------------------------
  // Random covered bits from seed, the BCH parity of strength t after them when bch_par is
  // set (else zero), then bits flip[] inverted, the padding zero; LDPC-encoded with code.
  // Added to a stored codeword of code (add_xor of the die model) it moves the information
  // part by this pattern and keeps the LDPC syndrome zero. With bch_par set and no flips it
  // is a codeword of the BCH code too: zero BCH syndromes, a CRC-32 that no longer matches.
  // With flips at covered positions the BCH syndromes are those of the flips alone.
  function void make_pattern(int code, int unsigned seed, bit bch_par, const ref int flip[$],
                             ref byte unsigned cw[]);
    int nw;
    int t;
    t = m.bch_t[code];
    bnf_m_ws_clear(WS_PAT);
    nw = INFO_BITS / 32;
    for (int w = 0; w < nw; w++) begin
      int unsigned x;
      x = seed ^ (32'(w) * 32'h9E37_79B9);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A_2D39;
      x = x ^ (x >> 15);
      bnf_m_ws_set(WS_PAT, w, x);
    end
    if (bch_par && t > 0) bnf_m_bch_encode(WS_PAT, t);
    foreach (flip[j]) begin
      logic [31:0] v;
      v = bnf_m_ws_get(WS_PAT, flip[j] / 32);
      v[flip[j]%32] = ~v[flip[j]%32];
      bnf_m_ws_set(WS_PAT, flip[j] / 32, v);
    end
    bnf_m_encode(code, WS_PAT, WS_PAT);
    if (bnf_m_check(code, WS_PAT) != 1)
      bnf_report::error("model", "crafted codeword does not satisfy H*c = 0");
    m.bytes_from_ws(WS_PAT, m.cw_bytes[code], cw);
  endfunction

endclass
