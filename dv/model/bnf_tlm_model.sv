// bnf_tlm_model: transaction-level reference model of the block.
//
// Predicts each command's completion in submission order from the descriptor, the settings
// the firmware programmed, the injected faults (AXI error ranges, die fault counts) and the die
// model's read-error pattern. It keeps its own image of every page it predicts programmed
// (encoded with the codec model through bnf_model_pkg, CRC-32 inserted, randomized) and, for a
// read, runs every codeword through the ladder of the "Recovery controller" page: bit-flip,
// hard min-sum, the retry ladder (RETRY_SET[0 .. RETRY_STEPS-1], bit-flip then hard min-sum
// each), soft min-sum on three reads at SOFT_SET, else uncorrectable; a decode whose CRC-32
// does not match is uncorrectable with the CRC flag. A code with an outer BCH strength
// (bch_t > 0) gets its BCH parity and padding after the CRC before the LDPC encode (the Outer
// BCH code page, "Sector layout"); with BCH_CTRL.en set, each decoder result of its reads
// passes the outer BCH step of that page's "Recovery with BCH" (bnf_tlm_bch, bch), which can
// end the ladder early with the "corrected by BCH" flag (completion word 1 [13]) or make a
// result a failure; with BCH_CTRL.en clear its reads are LDPC decodes only. Tests keep the
// commands that change a
// block in order by waiting for completions, so submission order is the order of the array
// operations that matter. The cross-die XOR parity operations (stripe members, parity programs,
// rebuild reads) are predicted by its bnf_tlm_xor (xr), the read-level sweeps (opcode 09h)
// by its bnf_tlm_rlt (rl).
class bnf_tlm_model;

  localparam int WS_RAW = 0;  // read bits (de-randomized)
  localparam int WS_DEC = 1;  // decoder output
  localparam int WS_S0 = 2;  // soft reads
  localparam int WS_S1 = 3;
  localparam int WS_S2 = 4;
  localparam int WS_INFO = 5;
  localparam int WS_CW = 6;
  localparam int LW_0 = 0;
  localparam int WS_X = 7;  // scratch codeword of make_codeword

  // Decoder kinds of a decode-history entry (bnf_tlm_pred::dec_hist)
  localparam int DK_BF = 0;
  localparam int DK_MS = 1;
  localparam int DK_SOFT = 2;

  bnf_firmware fw;
  bnf_axi_mem mem;
  bnf_nand_err err;

  // Codes as loaded into the codec model
  bit loaded[4];
  int n_b[4];
  int k_b[4];
  int z_log2[4];
  int cw_bytes[4];
  int bch_t[4];
  bit bch_cfg_done;

  // Mirror of the NAND content and die state
  byte unsigned img[longint][];  // die << 20 | row
  bit unknown[longint];
  logic [31:0] feat[longint];  // die << 8 | feature address
  bit feat_unknown[longint];
  bit last_fail[int];
  int prog_fail_n[int];
  int erase_fail_n[int];
  // Per-plane faults, as given to the die model: the program of a row (key(die, row)) or the
  // erase of a block (key(die, block << 8)) fails once, and only that command.
  bit prog_fail_key[longint];
  bit erase_fail_key[longint];
  // The program of a row (key(die, row)) whose staged data the test corrupts in the buffer: its
  // write-path CRC fails on the way to the die, the die is reset instead of the confirm and the
  // command ends INT_DATA_ERR, its page unchanged. In a multi-plane program a mismatch in either
  // plane fails both commands (Channel sequencer, "Multi-plane commands"); which programs pair
  // is the scheduler's choice, so a test that makes a pair names both rows here.
  bit wcrc_bad_key[longint];
  logic [7:0] die_fail_q[int][$];  // die -> statuses of its next array operations
  bit offline[int];  // die -> offline (after exhausted time-out retries)
  // Reads whose busy waits the test makes time out (the die model's stuck ready/busy):
  // key(die, row) -> time-outs of the next read of the row. Each time-out resets the die and,
  // within RETRY.retry_max, retries the read from its start (Channel sequencer, "Busy wait,
  // polling and time-outs" and "Cache reads"); rd_to_reads: the array reads of the row that the
  // timed-out attempts completed before their resets.
  int rd_timeouts[longint];
  int rd_to_reads[longint];
  // key(die, row) -> array reads of the row before the next read of it that the reads of the
  // row do not use: a chain's read-ahead of the row whose page a time-out reset dropped.
  int rd_dropped[longint];

  // Read-level tracking (the Read-level tracking page, "Use in reads and the retry ladder"):
  // the tracked-offset table, key die << 4 | block group -> sweep-list index (absent: no tracked
  // offset). The test sets it beside the design's (RLT_TRK writes); the predictions of reads
  // update it on a retry success with fw.rlt_retry_upd. Predictions are made in submission
  // order, so a test reads a group's codewords one at a time when an update is expected (two
  // codewords of one read could see the update in either order in the design).
  int rlt_trk[int];
  int rlt_upd_j;  // predict_cw: the sweep-list entry of its retry success, or -1

  int unsigned n_pred;

  // Cross-die XOR parity: stripe contexts and rebuild reads
  bnf_tlm_xor xr;
  // Outer BCH step of the reads of BCH-enabled codes, BCH_CTRL and the BCH counters
  bnf_tlm_bch bch;
  // Read-level sweeps (opcode 09h)
  bnf_tlm_rlt rl;

  function new(bnf_firmware fw, bnf_axi_mem mem, bnf_nand_err err);
    this.fw  = fw;
    this.mem = mem;
    this.err = err;
    foreach (loaded[i]) loaded[i] = 1'b0;
    xr  = new(this);
    bch = new(this);
    rl  = new(this);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Set-up
  // ------------------------------------------------------------------------------------------
  function void load_code(int c, string path);
    if (bnf_m_load_code(c, path) != 0) begin
      bnf_report::error("model", $sformatf("cannot load code %0d from %s", c, path));
      return;
    end
    loaded[c]   = 1'b1;
    z_log2[c]   = bnf_m_code_field(c, 0);
    n_b[c]      = bnf_m_code_field(c, 2);
    k_b[c]      = bnf_m_code_field(c, 3);
    cw_bytes[c] = n_b[c] << (z_log2[c] - 3);
    bch_t[c]    = bnf_m_code_field(c, 6);
    if (!bch_cfg_done) begin
      if (bnf_m_bch_config(AXI_DW, BCH_T_MAX) != 0)
        bnf_report::error("model", "outer BCH model: configuration refused");
      bch_cfg_done = 1'b1;
    end
    if ((k_b[c] << z_log2[c]) != ((bch_t[c] > 0) ? BCH_INFO_BITS : INFO_BITS))
      bnf_report::error("model", $sformatf(
                        "code %0d (bch_t %0d): %0d information bits, expected %0d",
                        c,
                        bch_t[c],
                        k_b[c] << z_log2[c],
                        (bch_t[c] > 0) ? BCH_INFO_BITS : INFO_BITS
                        ));
  endfunction

  function void load_codes();
    for (int c = 0; c < fw.ncodes; c++) load_code(c, fw.code_path(c));
  endfunction

  // The codec settings the firmware programs.
  function void sync_cfg();
    bnf_m_set_cfg(0, fw.bf_max_iter);
    for (int i = 0; i < 3; i++) bnf_m_set_cfg(1 + i, fw.bf_thr_w[i]);
    for (int i = 0; i < 4; i++) bnf_m_set_cfg(4 + i, fw.bf_thr_t[i]);
    bnf_m_set_cfg(8, fw.ms_max_iter);
    bnf_m_set_cfg(9, fw.ms_offset);
    bnf_m_set_cfg(10, fw.ms_hard_mag);
    for (int i = 0; i < 4; i++) bnf_m_set_cfg(11 + i, fw.ms_soft_mag[i]);
    for (int i = 0; i < 8; i++) bnf_m_set_cfg(15 + i, fw.soft_llr[i]);
  endfunction

  // The block was reset: the dies were reset by the firmware's re-initialization, and pages
  // whose program or erase was cut short are unknown (the test marks them).
  function void forget_die_state();
    feat.delete();
    feat_unknown.delete();
    last_fail.delete();
    // every stripe context is free after a reset (Cross-die XOR parity, "Abort and reset")
    xr.reset();
    // BCH_CTRL back to its reset value, the BCH counters zero
    bch.reset();
    // the tracked-offset table is cleared by reset (Read-level tracking, "Sweep command")
    rlt_clear();
  endfunction

  function void mark_unknown(int die, int row);
    unknown[(longint'(die)<<20)|row] = 1'b1;
  endfunction

  function void mark_block_unknown(int die, int row);
    for (int p = 0; p < 256; p++) mark_unknown(die, (row & 32'hFFF00) | p);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------------------------
  function longint key(int die, int row);
    return (longint'(die) << 20) | longint'(row);
  endfunction

  function int rand_seed_of(int row, int cw);
    logic [22:0] s;
    s = fw.rand_seed ^ {row[19:0], cw[2:0]};
    return int'(s);
  endfunction

  function int offset_of_set(int set);
    if (set < 0 || set >= 8) return 0;
    return int'($signed(fw.retry_set[set][7:0]));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Read-level tracking: offset set indices 0 .. 7 RETRY_SET[k], 8 .. 14 RLT_SET[set - 8],
  // 15 the default
  // ------------------------------------------------------------------------------------------
  function void rlt_set_entry(int die, int grp, bit trk, int idx);
    if (trk) rlt_trk[(die<<4)|(grp&15)] = idx & 7;
    else if (rlt_trk.exists((die << 4) | (grp & 15))) rlt_trk.delete((die << 4) | (grp & 15));
  endfunction

  function void rlt_clear();
    rlt_trk.delete();
  endfunction

  // Tracked index of a row's die and block group (-1: none, or tracking off).
  function int rlt_tracked(int die, int row);
    int k;
    k = (die << 4) | ((row >> 16) & 15);
    if (!fw.rlt_trk_en || !rlt_trk.exists(k)) return -1;
    return rlt_trk[k];
  endfunction

  // Offset set of a row's first read: the tracked entry, or the default.
  function int rlt_first_set(int die, int row);
    int t;
    t = rlt_tracked(die, row);
    return (t < 0) ? 15 : 8 + t;
  endfunction

  // Offset set of retry step s: the sweep-list entry t + (-1, +1, -2, +2, ...)[s] next to the
  // tracked entry t when it lies in 0 .. min(rlt_num, 8) - 1 and is at most 6, else RETRY_SET[s].
  function int rlt_step_set(int die, int row, int s);
    int t;
    int j;
    int n;
    t = rlt_tracked(die, row);
    if (t < 0) return s;
    j = t + (((s & 1) != 0) ? (s / 2 + 1) : -(s / 2 + 1));
    n = (fw.rlt_num > 8) ? 8 : fw.rlt_num;
    return (j >= 0 && j < n && j <= 6) ? 8 + j : s;
  endfunction

  function int offset_of_oset(int set);
    if (set >= 8 && set <= 14) return int'($signed(fw.rlt_set[set-8][7:0]));
    return offset_of_set(set);
  endfunction

  function logic [31:0] feat_of_oset(int set);
    if (set >= 8 && set <= 14) return fw.rlt_set[set-8];
    return feat_of_set(set);
  endfunction

  // Ones count of codeword cw read at an offset: the raw bits as the die returns them, before
  // the de-randomization (the PHY adapter's ones counter).
  function int ones_of(int die, int row, int cw, int code, int offset);
    byte unsigned b[];
    int cwb;
    longint k;
    cwb = cw_bytes[code];
    k   = key(die, row);
    b   = new[cwb];
    for (int i = 0; i < cwb; i++) b[i] = img.exists(k) ? img[k][cwb*cw+i] : 8'hFF;
    if (img.exists(k)) err.cells(die, row, cwb * cw, b);
    return err.ones(die, row, offset, cwb * cw, cwb, b);
  endfunction

  function void ws_from_bytes(int ws, const ref byte unsigned b[], input int lo, input int n);
    bnf_m_ws_clear(ws);
    for (int i = 0; i < n; i += 4) begin
      logic [31:0] w;
      w = 32'h0;
      for (int k = 0; k < 4; k++) if (i + k < n) w[8*k+:8] = b[lo+i+k];
      bnf_m_ws_set(ws, i / 4, w);
    end
  endfunction

  function void bytes_from_ws(int ws, int n, ref byte unsigned b[]);
    b = new[n];
    for (int i = 0; i < n; i += 4) begin
      logic [31:0] w;
      w = bnf_m_ws_get(ws, i / 4);
      for (int k = 0; k < 4; k++) if (i + k < n) b[i+k] = w[8*k+:8];
    end
  endfunction

  function bit range_err(longint unsigned lo, longint unsigned n, bit is_write);
    return mem.resp_for(lo, int'(n), is_write) != 2'b00;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Program: page image
  // ------------------------------------------------------------------------------------------
  // The CRC-32 of bytes 0 .. 2,075 of an information part.
  function logic [31:0] crc_of(const ref byte unsigned info[]);
    ws_from_bytes(WS_INFO, info, 0, SECTOR_CRC_BYTES);
    return bnf_m_crc32(WS_INFO, SECTOR_CRC_BYTES);
  endfunction

  // The information part of sector i of program d as staged: data, metadata, CRC-32.
  function void sector_info(bnf_desc d, int i, ref byte unsigned info[]);
    logic [31:0] crc;
    info = new[SECTOR_INFO_BYTES];
    for (int b = 0; b < SECTOR_DATA_BYTES; b++) info[b] = d.data[SECTOR_DATA_BYTES*i+b];
    for (int b = 0; b < SECTOR_META_BYTES; b++)
    info[SECTOR_DATA_BYTES+b] = d.meta[SECTOR_META_BYTES*i+b];
    crc = crc_of(info);
    for (int k = 0; k < 4; k++) info[SECTOR_CRC_BYTES+k] = crc[8*k+:8];
  endfunction

  function void encode_page(bnf_desc d, ref byte unsigned page[]);
    byte unsigned infos[];
    infos = new[SECTOR_INFO_BYTES * d.cw_count];
    for (int i = 0; i < d.cw_count; i++) begin
      byte unsigned info[];
      sector_info(d, i, info);
      foreach (info[b]) infos[SECTOR_INFO_BYTES*i+b] = info[b];
    end
    encode_infos(d, infos, page);
  endfunction

  // The page image of program d whose sectors' information parts (CRC-32 inserted) are infos.
  function void encode_infos(bnf_desc d, const ref byte unsigned infos[], ref byte unsigned page[]);
    int cwb;
    int code;
    code = d.code;
    cwb  = cw_bytes[code];
    page = new[PAGE_BYTES];
    foreach (page[i]) page[i] = 8'hFF;
    for (int i = 0; i < d.cw_count; i++) begin
      byte unsigned info[];
      byte unsigned cw  [];
      info = new[SECTOR_INFO_BYTES];
      foreach (info[b]) info[b] = infos[SECTOR_INFO_BYTES*i+b];
      ws_from_bytes(WS_INFO, info, 0, SECTOR_INFO_BYTES);
      if (bch_t[code] > 0) begin
        // BCH parity after the CRC; ws_from_bytes cleared the rest of the 2,096 bytes
        bnf_m_bch_encode(WS_INFO, bch_t[code]);
      end
      bnf_m_encode(code, WS_INFO, WS_CW);
      if (bnf_m_check(code, WS_CW) != 1)
        bnf_report::error("model", "encoded codeword does not satisfy H*c = 0");
      if (fw.rand_en) bnf_m_randomize(WS_CW, 8 * cwb, rand_seed_of(int'(d.row), i));
      bytes_from_ws(WS_CW, cwb, cw);
      for (int b = 0; b < cwb; b++) page[cwb*i+b] = cw[b];
    end
  endfunction

  // Diagnosis of a programmed page that differs from the prediction: per codeword, whether
  // the stored bits (de-randomized) satisfy H*c = 0 and in how many bytes the information and
  // parity parts differ from the prediction.
  function string diagnose_page(bnf_desc d, const ref byte unsigned got[],
                                const ref byte unsigned exp[]);
    string s;
    int cwb;
    cwb = cw_bytes[d.code];
    s   = "";
    for (int i = 0; i < d.cw_count; i++) begin
      int info_bad;
      int par_bad;
      info_bad = 0;
      par_bad  = 0;
      for (int b = 0; b < cwb; b++) begin
        if (got[cwb*i+b] != exp[cwb*i+b]) begin
          if (b < SECTOR_INFO_BYTES) info_bad++;
          else par_bad++;
        end
      end
      ws_from_bytes(WS_CW, got, cwb * i, cwb);
      if (fw.rand_en) bnf_m_randomize(WS_CW, 8 * cwb, rand_seed_of(int'(d.row), i));
      s = {
        s,
        $sformatf(
            " [cw%0d: %0d info, %0d parity bytes differ; H*c %s]",
            i,
            info_bad,
            par_bad,
            (bnf_m_check(
                d.code, WS_CW
            ) == 1) ? "= 0" : "!= 0"
        )
      };
    end
    return s;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Read: what the die returns and what the decoders make of it
  // ------------------------------------------------------------------------------------------
  // The read bits of codeword cw at a read offset, de-randomized, into workspace ws.
  function void read_bits(int die, int row, int cw, int code, int offset, int ws);
    byte unsigned b[];
    int cwb;
    int pos[$];
    longint k;
    cwb = cw_bytes[code];
    k   = key(die, row);
    b   = new[cwb];
    for (int i = 0; i < cwb; i++) b[i] = img.exists(k) ? img[k][cwb*cw+i] : 8'hFF;
    if (img.exists(k)) err.cells(die, row, cwb * cw, b);
    err.flips(die, row, offset, cwb * cw, cwb, b, pos);
    foreach (pos[i]) begin
      int n;
      n = pos[i] - 8 * cwb * cw;
      b[n>>3] ^= byte'(1 << (n & 7));
    end
    ws_from_bytes(ws, b, 0, cwb);
    if (fw.rand_en) bnf_m_randomize(ws, 8 * cwb, rand_seed_of(row, cw));
  endfunction

  // The decoded information bytes in WS_DEC: OK, or UNCORR with the CRC flag on a mismatch.
  function void finish_cw(ref byte unsigned info[], output bit crc_bad);
    logic [31:0] crc;
    logic [31:0] stored;
    bytes_from_ws(WS_DEC, SECTOR_INFO_BYTES, info);
    crc = bnf_m_crc32(WS_DEC, SECTOR_CRC_BYTES);
    for (int k = 0; k < 4; k++) stored[8*k+:8] = info[SECTOR_CRC_BYTES+k];
    crc_bad = (crc != stored);
  endfunction

  function void predict_cw(int die, int row, int cw, int code, bnf_tlm_pred p, int i);
    int iter;
    int flips;
    int it;
    int fl;
    int tier;
    int retry;
    bit ok;
    bit crc_bad;
    byte unsigned info[];
    bch.cw_begin(die, row, cw, code);
    iter = 0;
    flips = 0;
    retry = 0;
    crc_bad = 1'b0;
    rlt_upd_j = -1;
    if (rlt_first_set(die, row) != 15) feat_unknown[longint'(die)] = 1'b1;
    // Tier 0: bit-flip on the first read, at the default offset or the tracked one
    read_bits(die, row, cw, code, offset_of_oset(rlt_first_set(die, row)), WS_RAW);
    tier = TIER_BF;
    ok   = bnf_m_bf_decode(code, WS_RAW, WS_DEC, it, fl) == 1;
    iter = (it > iter) ? it : iter;
    flips += fl;
    p.dec_hist.push_back(dec_entry(i, DK_BF, ok, it, fl));
    ok = bch.step(code, WS_DEC, WS_RAW, 1'b0, ok, 1'b0);
    // Tier 1: hard min-sum on the same read
    if (!ok) begin
      tier = TIER_MS_HARD;
      bnf_m_hard_llr(code, WS_RAW, LW_0);
      ok   = bnf_m_ms_decode(code, 0, LW_0, WS_DEC, it) == 1;
      iter = (it > iter) ? it : iter;
      p.dec_hist.push_back(dec_entry(i, DK_MS, ok, it, 0));
      ok = bch.step(code, WS_DEC, WS_RAW, 1'b1, ok, ms_lim(ok, it));
    end
    // Tier 2: the retry ladder
    for (int s = 0; !ok && s < fw.retry_steps; s++) begin
      int os;
      tier = TIER_RETRY;
      retry = s + 1;
      os = rlt_step_set(die, row, s);
      feat_unknown[longint'(die)] = 1'b1;
      p.rrd_hist.push_back((32'(i) << 28) | 32'(s));
      p.rd_off.push_back(offset_of_oset(os));
      p.rd_feat.push_back(feat_of_oset(os));
      read_bits(die, row, cw, code, offset_of_oset(os), WS_RAW);
      ok   = bnf_m_bf_decode(code, WS_RAW, WS_DEC, it, fl) == 1;
      iter = (it > iter) ? it : iter;
      flips += fl;
      p.dec_hist.push_back(dec_entry(i, DK_BF, ok, it, fl));
      ok = bch.step(code, WS_DEC, WS_RAW, 1'b0, ok, 1'b0);
      if (!ok) begin
        bnf_m_hard_llr(code, WS_RAW, LW_0);
        ok   = bnf_m_ms_decode(code, 0, LW_0, WS_DEC, it) == 1;
        iter = (it > iter) ? it : iter;
        p.dec_hist.push_back(dec_entry(i, DK_MS, ok, it, 0));
        ok = bch.step(code, WS_DEC, WS_RAW, 1'b1, ok, ms_lim(ok, it));
      end
      // Update on retry success: only a step at a sweep-list entry moves the tracked offset.
      if (ok && os >= 8 && fw.rlt_retry_upd) rlt_upd_j = os - 8;
    end
    // Tier 3: soft min-sum on three reads
    if (!ok) begin
      tier = TIER_SOFT;
      feat_unknown[longint'(die)] = 1'b1;
      p.rrd_hist.push_back((32'(i) << 28) | 32'h100);
      for (int r = 0; r < 3; r++) begin
        p.rd_off.push_back(offset_of_set(fw.soft_set[r]));
        p.rd_feat.push_back(feat_of_set(fw.soft_set[r]));
      end
      read_bits(die, row, cw, code, offset_of_set(fw.soft_set[0]), WS_S0);
      read_bits(die, row, cw, code, offset_of_set(fw.soft_set[1]), WS_S1);
      read_bits(die, row, cw, code, offset_of_set(fw.soft_set[2]), WS_S2);
      bnf_m_combine(code, WS_S0, WS_S1, WS_S2, LW_0);
      count_triples(code, p);
      ok   = bnf_m_ms_decode(code, 1, LW_0, WS_DEC, it) == 1;
      iter = (it > iter) ? it : iter;
      p.dec_hist.push_back(dec_entry(i, DK_SOFT, ok, it, 0));
      ok = bch.step(code, WS_DEC, WS_S0, 1'b1, ok, ms_lim(ok, it));
    end
    if (flips > 65535) flips = 65535;
    p.cw_tier[i]  = tier;
    p.cw_iter[i]  = iter;
    p.cw_flips[i] = flips;
    p.cw_retry[i] = retry;
    bch.cw_end(p, i);
    if (!ok) begin
      p.cw_status[i] = ST_UNCORR;
      p.cw_crc[i] = 1'b0;
    end else begin
      finish_cw(info, crc_bad);
      p.cw_crc[i] = crc_bad;
      p.cw_status[i] = crc_bad ? ST_UNCORR : ST_OK;
      for (int b = 0; b < SECTOR_DATA_BYTES; b++) p.exp_data[SECTOR_DATA_BYTES*i+b] = info[b];
      for (int b = 0; b < META_REC_BYTES; b++)
      p.exp_rec[META_REC_BYTES*i+b] = info[SECTOR_DATA_BYTES+b];
      // A decoded sector is written to the host; an AXI error there fails it.
      if (range_err(
              p.d.daddr + SECTOR_DATA_BYTES * i, SECTOR_DATA_BYTES, 1'b1
          ) || range_err(
              p.d.maddr + META_REC_BYTES * i, META_REC_BYTES, 1'b1
          ))
        p.cw_status[i] = ST_HOST_WR_ERR;
    end
  endfunction

  // A min-sum result that stopped at its iteration limit (not a job ended at once with zero
  // iterations, as for a code that is not loaded).
  function bit ms_lim(bit ok, int it);
    return !ok && it > 0 && it >= fw.ms_max_iter;
  endfunction

  function int unsigned dec_entry(int i, int kind, bit ok, int it, int fl);
    return (32'(i) << 28) | (32'(kind) << 26) | (32'(ok) << 25) | (32'(it & 63) << 16) |
        32'(fl & 16'hFFFF);
  endfunction

  // The four read-offset feature bytes of offset set s (zero for the default set).
  function logic [31:0] feat_of_set(int set);
    if (set < 0 || set >= 8) return 32'h0;
    return fw.retry_set[set];
  endfunction

  // Soft reads in WS_S0 .. WS_S2: how many bits select each combiner table entry.
  function void count_triples(int code, bnf_tlm_pred p);
    int nw;
    nw = (n_b[code] << z_log2[code]) / 32;
    for (int w = 0; w < nw; w++) begin
      logic [31:0] b0;
      logic [31:0] b1;
      logic [31:0] b2;
      b0 = bnf_m_ws_get(WS_S0, w);
      b1 = bnf_m_ws_get(WS_S1, w);
      b2 = bnf_m_ws_get(WS_S2, w);
      for (int k = 0; k < 32; k++) p.soft_t[{b2[k], b1[k], b0[k]}]++;
    end
  endfunction

  // A valid codeword of code from random information bits (seeded), randomizer off, as page
  // bytes: added to a stored codeword it keeps the syndrome zero (the sum of two codewords is a
  // codeword) while the CRC-32 of the information part no longer matches.
  function void make_codeword(int code, int unsigned seed, ref byte unsigned cw[]);
    int nw;
    bnf_m_ws_clear(WS_INFO);
    nw = INFO_BITS / 32;
    for (int w = 0; w < nw; w++) begin
      int unsigned x;
      x = seed ^ (32'(w) * 32'h9E37_79B9);
      x = x ^ (x >> 15);
      x = x * 32'h2C1B_3C6D;
      x = x ^ (x >> 12);
      x = x * 32'h297A_2D39;
      x = x ^ (x >> 15);
      bnf_m_ws_set(WS_INFO, w, x);
    end
    bnf_m_encode(code, WS_INFO, WS_X);
    if (bnf_m_check(code, WS_X) != 1)
      bnf_report::error("model", "added codeword does not satisfy H*c = 0");
    bytes_from_ws(WS_X, cw_bytes[code], cw);
  endfunction

  // What predict would say of codeword cw of (die, row) read alone, without changing the
  // model's state: for tests that look for an error setting that lands on a given tier.
  function bnf_tlm_pred probe_cw(int die, int row, int cw, int code);
    bnf_tlm_pred p;
    bnf_desc d;
    bit fu_had;
    bit fu_val;
    int unsigned bch_cnt[4];
    d = new();
    d.die = die;
    d.row = row[19:0];
    d.cw_start = cw;
    d.cw_count = 1;
    d.code = code;
    p = new(d);
    p.n_cw = 1;
    p.cw_status = new[1];
    p.cw_tier = new[1];
    p.cw_iter = new[1];
    p.cw_flips = new[1];
    p.cw_retry = new[1];
    p.cw_crc = new[1];
    p.exp_data = new[SECTOR_DATA_BYTES];
    p.exp_rec = new[META_REC_BYTES];
    fu_had = feat_unknown.exists(longint'(die));
    fu_val = fu_had ? feat_unknown[longint'(die)] : 1'b0;
    bch_cnt = '{bch.n_syn_nz, bch.n_corr, bch.n_fail, bch.n_bits};
    predict_cw(die, row, cw, code, p, 0);
    // a probe leaves the BCH counters as they were
    bch.n_syn_nz = bch_cnt[0];
    bch.n_corr   = bch_cnt[1];
    bch.n_fail   = bch_cnt[2];
    bch.n_bits   = bch_cnt[3];
    if (fu_had) feat_unknown[longint'(die)] = fu_val;
    else if (feat_unknown.exists(longint'(die))) feat_unknown.delete(longint'(die));
    return p;
  endfunction

  // The per-codeword arrays of a read's prediction, sized for its codewords.
  function void init_read_pred(bnf_tlm_pred p);
    bnf_desc d;
    d = p.d;
    p.n_cw = d.cw_count;
    p.cw_status = new[d.cw_count];
    p.cw_tier = new[d.cw_count];
    p.cw_iter = new[d.cw_count];
    p.cw_flips = new[d.cw_count];
    p.cw_retry = new[d.cw_count];
    p.cw_crc = new[d.cw_count];
    p.exp_data = new[SECTOR_DATA_BYTES * d.cw_count];
    p.exp_rec = new[META_REC_BYTES * d.cw_count];
    foreach (p.cw_status[i]) begin
      p.cw_status[i] = ST_OK;
      p.cw_tier[i] = 0;
      p.cw_iter[i] = 0;
      p.cw_flips[i] = 0;
      p.cw_retry[i] = 0;
      p.cw_crc[i] = 1'b0;
    end
  endfunction

  // The codewords cw_start .. cw_start + n - 1 of (die, row) read by a rebuild's member read
  // (Cross-die XOR parity, "Rebuild read"), through the ladder as a read's; the die's state
  // (its read offset) changes as for a read.
  function bnf_tlm_pred member_pred(int die, int row, int cw_start, int n, int code);
    bnf_tlm_pred q;
    bnf_desc d;
    d = new();
    d.opc = DOP_READ;
    d.die = die;
    d.row = row[19:0];
    d.cw_start = cw_start;
    d.cw_count = n;
    d.code = code;
    q = new(d);
    init_read_pred(q);
    for (int i = 0; i < n; i++) begin
      predict_cw(die, row, cw_start + i, code, q, i);
      // a member's codeword goes to the rebuild context, not to the host
      if (q.cw_status[i] == ST_HOST_WR_ERR) q.cw_status[i] = ST_OK;
    end
    last_fail[die] = 1'b0;
    return q;
  endfunction

  function void predict_read(bnf_tlm_pred p);
    bnf_desc d;
    int iter_max;
    int tier_max;
    int retry_max;
    int flips_sum;
    bit crc_any;
    bit bch_any;
    d = p.d;
    init_read_pred(p);
    if (unknown.exists(key(d.die, int'(d.row)))) p.predictable = 1'b0;
    iter_max  = 0;
    tier_max  = 0;
    retry_max = 0;
    flips_sum = 0;
    crc_any   = 1'b0;
    bch_any   = 1'b0;
    p.rd_off.push_back(offset_of_oset(rlt_first_set(d.die, int'(d.row))));
    p.rd_feat.push_back(feat_of_oset(rlt_first_set(d.die, int'(d.row))));
    add_rd_repeats(p);
    for (int i = 0; i < d.cw_count; i++) begin
      predict_cw(d.die, int'(d.row), d.cw_start + i, d.code, p, i);
      if (rlt_upd_j >= 0) rlt_set_entry(d.die, int'(d.row[19:16]), 1'b1, rlt_upd_j);
      if (p.cw_iter[i] > iter_max) iter_max = p.cw_iter[i];
      if (p.cw_tier[i] > tier_max) tier_max = p.cw_tier[i];
      if (p.cw_retry[i] > retry_max) retry_max = p.cw_retry[i];
      flips_sum += p.cw_flips[i];
      crc_any |= p.cw_crc[i];
      bch_any |= p.bch_of(i);
      if (p.cw_status[i] != ST_OK) p.fail_mask[i] = 1'b1;
    end
    if (flips_sum > 65535) flips_sum = 65535;
    // Command status: the first failure by precedence (HOST_WR_ERR before UNCORR).
    p.status = ST_OK;
    for (int i = 0; i < d.cw_count; i++) if (p.cw_status[i] == ST_UNCORR) p.status = ST_UNCORR;
    for (int i = 0; i < d.cw_count; i++)
    if (p.cw_status[i] == ST_HOST_WR_ERR) p.status = ST_HOST_WR_ERR;
    p.chk_info = p.predictable;
    p.info = {
      flips_sum[15:0], crc_any, 1'b0, bch_any, retry_max[3:0], tier_max[2:0], iter_max[5:0]
    };
    // [13], corrected by the outer BCH code, is compared for the reads of BCH-enabled codes
    p.info_mask = (bch_t[d.code] > 0) ? 32'hFFFF_BFFF : 32'hFFFF_9FFF;
    last_fail[d.die] = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Validity (Interfaces, "Descriptor")
  // ------------------------------------------------------------------------------------------
  function bit invalid(bnf_desc d);
    logic [31:0] w[16];
    bit bad;
    longint unsigned amask;
    d.pack(w);
    bad = 1'b0;
    if (!(d.opc inside {[DOP_READ : DOP_SWEEP]})) bad = 1'b1;
    if (d.die >= NUM_DIES) bad = 1'b1;
    if (d.opc == DOP_READ && (d.cw_count == 0 || d.cw_start + d.cw_count > fw.cw_per_page))
      bad = 1'b1;
    if (d.opc == DOP_PROGRAM && (d.cw_start != 0 || d.cw_count != fw.cw_per_page)) bad = 1'b1;
    // The code and the addresses are checked for reads and programs only (Queue manager, "Tag
    // allocation and decode").
    if (d.opc == DOP_READ || d.opc == DOP_PROGRAM) begin
      if (d.code >= NUM_CODES || !fw.code_loaded[d.code]) bad = 1'b1;
      amask = ~((64'h1 << AXI_AW) - 1);
      if ((d.daddr % AXI_SB) != 0 || (d.maddr % 32) != 0) bad = 1'b1;
      if ((d.daddr & amask) != 0 || (d.maddr & amask) != 0) bad = 1'b1;
    end
    // reserved fields
    if (w[0][15:10] != 0 || w[1][23:20] != 0 || w[2][3] != 0 || w[2][15:10] != 0 ||
        w[2][31:24] != 0)
      bad = 1'b1;
    if (w[9] != 0) bad = 1'b1;
    for (int i = 12; i < 16; i++) if (w[i] != 0) bad = 1'b1;
    if (xor_invalid(d, w)) bad = 1'b1;
    if (d.opc == DOP_SWEEP && rl.invalid(d, w)) bad = 1'b1;
    return bad;
  endfunction

  // Word 8 and words 10-11 (Cross-die XOR parity, "Descriptor and completion fields"; the
  // read-level sweep's word 8 is checked by bnf_tlm_rlt).
  function bit xor_invalid(bnf_desc d, const ref logic [31:0] w[16]);
    logic [1:0] xm;
    logic [3:0] xc;
    logic [4:0] xn;
    longint unsigned la;
    xm = w[8][1:0];
    xc = w[8][7:4];
    xn = w[8][12:8];
    la = {w[11], w[10]};
    if (w[8][3:2] != 0 || w[8][15:13] != 0 || w[8][31:17] != 0) return 1'b1;
    if (w[8][16] && d.opc != DOP_SWEEP) return 1'b1;
    if (xm == XMODE_NONE) begin
      if (w[8] != 0 && d.opc != DOP_SWEEP) return 1'b1;
      if (la != 0) return 1'b1;
      return 1'b0;
    end
    if (!fw.xor_en) return 1'b1;
    if ((xm == XMODE_MEMBER || xm == XMODE_PARITY) && d.opc != DOP_PROGRAM) return 1'b1;
    if (xm == XMODE_REBUILD && d.opc != DOP_READ) return 1'b1;
    if ((xm == XMODE_MEMBER || xm == XMODE_PARITY) && int'(xc) >= XOR_NCTX) return 1'b1;
    if (xm == XMODE_MEMBER && xn != 0) return 1'b1;
    if ((xm == XMODE_PARITY || xm == XMODE_REBUILD) && xn == 0) return 1'b1;
    if (xm == XMODE_REBUILD && xc != 0) return 1'b1;
    if (xm == XMODE_REBUILD) begin
      if ((la & 64'hFF) != 0) return 1'b1;
      if ((la & ~((64'h1 << AXI_AW) - 1)) != 0) return 1'b1;
    end else if (la != 0) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Prediction
  // ------------------------------------------------------------------------------------------
  function bnf_tlm_pred predict(bnf_desc d);
    bnf_tlm_pred p;
    longint k;
    p = new(d);
    n_pred++;
    if (range_err(fw.sq_base[d.ring] + DESC_BYTES * d.slot, DESC_BYTES, 1'b0)) begin
      p.status = ST_FETCH_ERR;
      return p;
    end
    if (invalid(d)) begin
      p.status = ST_INVALID;
      return p;
    end
    k = key(d.die, int'(d.row));
    // A rebuild read does not read its own die (Cross-die XOR parity, "Rebuild read").
    if (d.opc == DOP_READ && d.xmode == XMODE_REBUILD) begin
      xr.rebuild(p);
      return p;
    end
    // Stripe members and parity programs: their staging comes before anything on the die.
    if (d.opc == DOP_PROGRAM && d.xmode == XMODE_MEMBER)
      xr.member(d, !(range_err(d.daddr, SECTOR_DATA_BYTES * d.cw_count, 1'b0) || range_err(
                d.maddr, META_REC_BYTES * d.cw_count, 1'b0)));
    if (d.opc == DOP_PROGRAM && d.xmode == XMODE_PARITY) begin
      byte unsigned infos[];
      if (!xr.parity(d, infos)) begin
        // nothing goes to the die (an offline die ranks first by precedence)
        p.status = (offline.exists(d.die) && offline[d.die]) ? ST_DIE_OFFLINE : ST_STRIPE_INC;
        return p;
      end
      encode_infos(d, infos, p.page_img);
    end
    // A die that went offline fails every command but a reset, which brings it back.
    if (offline.exists(d.die) && offline[d.die]) begin
      if (d.opc != DOP_RESET) begin
        fail_cmd(p, ST_DIE_OFFLINE);
        return p;
      end
      offline.delete(d.die);
    end
    // An injected array-operation failure of the test (time-out, die offline)
    if (d.opc inside {DOP_READ, DOP_PROGRAM, DOP_ERASE} && die_fail_q.exists(
            d.die
        ) && die_fail_q[d.die].size() != 0) begin
      logic [7:0] st;
      st = die_fail_q[d.die].pop_front();
      if (st == ST_DIE_OFFLINE || (st == ST_TIMEOUT && d.opc != DOP_PROGRAM)) offline[d.die] = 1'b1;
      fail_cmd(p, st);
      if (d.opc == DOP_PROGRAM) unknown[k] = 1'b1;
      if (d.opc == DOP_ERASE) mark_block_unknown(d.die, int'(d.row));
      return p;
    end
    // A failed die that never ends an array operation (the error model's DF_STUCK): every
    // attempt times out, so a read or an erase ends TIMEOUT after its retries and takes the die
    // offline, a program ends TIMEOUT at once (its page unknown). The test marks the die failed
    // with no command of it outstanding.
    if (d.opc inside {DOP_READ, DOP_PROGRAM, DOP_ERASE} && err.die_fail_of(d.die) == DF_STUCK) begin
      if (d.opc != DOP_PROGRAM) offline[d.die] = 1'b1;
      fail_cmd(p, ST_TIMEOUT);
      if (d.opc == DOP_PROGRAM) unknown[k] = 1'b1;
      if (d.opc == DOP_ERASE) mark_block_unknown(d.die, int'(d.row));
      return p;
    end
    // A read that times out more often than RETRY.retry_max allows: TIMEOUT, the die offline.
    if (d.opc == DOP_READ && rd_timeouts.exists(k) && rd_timeouts[k] > int'(fw.retry_max)) begin
      rd_timeouts.delete(k);
      rd_to_reads.delete(k);
      if (rd_dropped.exists(k)) rd_dropped.delete(k);
      offline[d.die] = 1'b1;
      fail_cmd(p, ST_TIMEOUT);
      return p;
    end
    case (d.opc)
      DOP_READ:  predict_read(p);
      DOP_SWEEP: rl.predict(p);
      DOP_PROGRAM: begin
        // a parity program's host addresses are not read
        if (d.xmode != XMODE_PARITY && range_err(
                d.daddr, SECTOR_DATA_BYTES * d.cw_count, 1'b0
            ) || range_err(
                d.maddr, META_REC_BYTES * d.cw_count, 1'b0
            )) begin
          p.status = ST_HOST_RD_ERR;
        end else if (wcrc_bad_key.exists(k)) begin
          wcrc_bad_key.delete(k);
          p.status = ST_INT_DATA_ERR;
          last_fail[d.die] = 1'b0;
        end else if (prog_fail_key.exists(k)) begin
          prog_fail_key.delete(k);
          p.status = ST_PROG_FAIL;
          unknown[k] = 1'b1;
          last_fail[d.die] = 1'b1;
        end else if (prog_fail_n.exists(d.die) && prog_fail_n[d.die] > 0) begin
          prog_fail_n[d.die]--;
          p.status = ST_PROG_FAIL;
          unknown[k] = 1'b1;
          last_fail[d.die] = 1'b1;
        end else begin
          if (d.xmode != XMODE_PARITY) encode_page(d, p.page_img);
          img[k] = p.page_img;
          if (unknown.exists(k)) unknown.delete(k);
          last_fail[d.die] = 1'b0;
        end
      end
      DOP_ERASE: begin
        if (erase_fail_key.exists(k & ~longint'(8'hFF))) begin
          erase_fail_key.delete(k & ~longint'(8'hFF));
          p.status = ST_ERASE_FAIL;
          last_fail[d.die] = 1'b1;
        end else if (erase_fail_n.exists(d.die) && erase_fail_n[d.die] > 0) begin
          erase_fail_n[d.die]--;
          p.status = ST_ERASE_FAIL;
          last_fail[d.die] = 1'b1;
        end else begin
          longint ks[$];
          foreach (img[kk]) if ((kk >> 8) == (k >> 8)) ks.push_back(kk);
          foreach (ks[i]) img.delete(ks[i]);
          ks.delete();
          foreach (unknown[kk]) if ((kk >> 8) == (k >> 8)) ks.push_back(kk);
          foreach (ks[i]) unknown.delete(ks[i]);
          last_fail[d.die] = 1'b0;
        end
      end
      DOP_RESET: begin
        feat.delete((longint'(d.die) << 8) | 8'h89);
        if (feat_unknown.exists(longint'(d.die))) feat_unknown.delete(longint'(d.die));
        last_fail[d.die] = 1'b0;
      end
      DOP_READ_ID: begin
        p.chk_info = 1'b1;
        case (d.faddr)
          8'h00:   p.info = {8'(d.die), 8'h91, 8'hD3, 8'h5A};
          8'h20:   p.info = {8'h49, 8'h46, 8'h4E, 8'h4F};
          default: p.info = 32'h0;
        endcase
      end
      DOP_READ_STATUS: begin
        p.chk_info = 1'b1;
        p.info_mask = 32'h0000_00FF;
        p.info = {24'h0, 8'hE0 | (last_fail.exists(d.die) && last_fail[d.die] ? 8'h01 : 8'h00)};
      end
      DOP_GET_FEAT: begin
        longint fk;
        fk = (longint'(d.die) << 8) | d.faddr;
        p.chk_info = !(d.faddr == fw_feat_read_offset() && feat_unknown.exists(longint'(d.die)));
        p.info = feat.exists(fk) ? feat[fk] : 32'h0;
      end
      DOP_SET_FEAT: begin
        feat[(longint'(d.die)<<8)|d.faddr] = d.fdata;
        if (d.faddr == fw_feat_read_offset() && feat_unknown.exists(longint'(d.die)))
          feat_unknown.delete(longint'(d.die));
      end
      default:   ;
    endcase
    return p;
  endfunction

  // The next array operation (read, program, erase) predicted for die completes with status
  // st: TIMEOUT (a read or an erase whose retries are exhausted also takes the die offline; a
  // program times out at once) or DIE_OFFLINE. The test injects the matching die fault.
  function void expect_die_fail(int die, logic [7:0] st);
    die_fail_q[die].push_back(st);
  endfunction

  // The next read of (die, row) times out n times (n <= RETRY.retry_max: it is retried and
  // completes; more: TIMEOUT). The test injects the matching stuck ready/busy in the die model.
  // read_first: each timed-out attempt had read the page from the array before its busy wait
  // stuck (a time-out in the cache command after the page read, its page copied to the cache
  // register), so each retry is one more array read of the page at the same offset set; else
  // the time-out came in the array read's own busy wait, which the reset cuts short, and only
  // the attempt that completes reads the array.
  function void expect_read_timeouts(int die, int row, int n, bit read_first);
    rd_timeouts[key(die, row)] = n;
    rd_to_reads[key(die, row)] = read_first ? n : 0;
  endfunction

  // The array reads row once more before the next read of it, for a read-ahead page that a
  // time-out reset drops: the chained read issued the read-ahead command of row, the command
  // stuck after the page-to-cache copy and the array read of row ended before the reset.
  function void expect_read_ahead_dropped(int die, int row);
    longint k;
    k = key(die, row);
    rd_dropped[k] = rd_dropped.exists(k) ? rd_dropped[k] + 1 : 1;
  endfunction

  // The array reads of a read beyond its first: one per time-out retry after an attempt that
  // had read the page (each from its start, with the first read's offset set; the time-out
  // reset makes the die's set unknown, so the retry writes the offset feature again) and the
  // dropped read-aheads of its row.
  function void add_rd_repeats(bnf_tlm_pred p);
    longint k;
    int n;
    k = key(p.d.die, int'(p.d.row));
    n = 0;
    if (rd_timeouts.exists(k)) begin
      n += rd_to_reads[k];
      if (rd_timeouts[k] > 0) feat.delete((longint'(p.d.die) << 8) | fw_feat_read_offset());
      rd_timeouts.delete(k);
      rd_to_reads.delete(k);
    end
    if (rd_dropped.exists(k)) begin
      n += rd_dropped[k];
      rd_dropped.delete(k);
    end
    for (int j = 0; j < n; j++) begin
      p.rd_off.push_back(p.rd_off[0]);
      p.rd_feat.push_back(p.rd_feat[0]);
    end
  endfunction

  // A command that fails before or instead of its array operation: a read then completes on
  // the array operation's report alone, with word 1 zero and every codeword in the
  // failed-codeword mask (Queue manager, completions).
  function void fail_cmd(bnf_tlm_pred p, logic [7:0] st);
    p.status = st;
    if (p.d.opc == DOP_READ) begin
      p.chk_info = 1'b1;
      p.info = 32'h0;
      p.info_mask = 32'hFFFF_FFFF;
      p.n_cw = p.d.cw_count;
      p.cw_status = new[p.n_cw];
      p.cw_tier = new[p.n_cw];
      p.cw_iter = new[p.n_cw];
      p.cw_flips = new[p.n_cw];
      p.cw_retry = new[p.n_cw];
      p.cw_crc = new[p.n_cw];
      foreach (p.cw_status[i]) p.cw_status[i] = st;
      p.fail_mask = 8'((16'h1 << p.d.cw_count) - 1);
      // Failed as a whole (also when aborted after its prediction, before its array operation
      // reached the die): no codeword reaches a decoder, no re-read, no array read.
      p.dec_hist.delete();
      p.rrd_hist.delete();
      p.rd_off.delete();
      p.rd_feat.delete();
      foreach (p.soft_t[t]) p.soft_t[t] = 0;
    end
  endfunction

  function logic [7:0] fw_feat_read_offset();
    return 8'h89;
  endfunction

endclass
