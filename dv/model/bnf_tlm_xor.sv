// bnf_tlm_xor: the reference model's cross-die XOR parity: stripe contexts, parity pages and
// rebuild reads.
//
// From the Cross-die XOR parity page (sections Function, Member list, Descriptor and
// completion fields, Abort and reset). Each stripe context holds CWP sectors of 2,080
// information bytes (data, metadata, CRC-32 as staged), a member count (0 .. 31), a broken flag
// and per sector an empty flag. The model is called in submission order, which is staging
// order when a test submits the member and parity programs of a context to one ring: a member
// program that stages XORs its sectors into its context and counts (at 31 it breaks the
// context instead); one that fails its staging (an AXI error on its host data) breaks it. A
// parity program finds the stripe complete (not broken, count equal to its expected count) and
// takes the context's content as its sectors, bytes 0 .. 2,075 with the CRC-32 recomputed, or
// completes STRIPE_INCOMPLETE; either way the context is then free. A rebuild read fetches its
// member list from host memory (the test writes it before the submission), runs every
// requested codeword of every member through the recovery ladder of the Recovery controller
// page (the model's predict_cw on the bits the die model returns), and predicts UNCORR with the
// lowest failing entry's index, or the XOR of the members' information parts (the CRC field
// corrected by K0 for an even list length) with REBUILT, or UNCORR for a rebuilt sector whose
// CRC-32 does not match.
typedef class bnf_tlm_model;

class bnf_tlm_xor;

  localparam int CTX_MAX = 16;
  localparam int SEC_MAX = 8;
  localparam int CNT_MAX = 31;
  localparam logic [31:0] K0 = 32'h3DA5_E25C;  // CRC-32 of 2,076 zero bytes
  localparam int ENTRY_BYTES = 8;

  bnf_tlm_model m;

  // Stripe contexts
  byte unsigned ctx_sec[CTX_MAX][SEC_MAX][];  // SECTOR_INFO_BYTES each
  bit ctx_empty[CTX_MAX][SEC_MAX];
  int ctx_cnt[CTX_MAX];
  bit ctx_broken[CTX_MAX];
  // Clears of each context so far, and the clear count at which a member (by command id) was
  // counted: an aborted member is taken out of its count only if no clear came in between.
  int ctx_gen[CTX_MAX];
  int counted_gen[int];

  // Statistics of the predictions (XOR_ERR_CNT, XOR_REB_CNT as the model expects them)
  int unsigned n_member;
  int unsigned n_member_fail;
  int unsigned n_parity;
  int unsigned n_sinc;
  int unsigned n_rebuilt;
  int unsigned n_rebuild_fail;

  function new(bnf_tlm_model m);
    this.m = m;
    reset();
  endfunction

  // Every context free (after a reset of the block, and at the start).
  function void reset();
    for (int c = 0; c < CTX_MAX; c++) clear(c);
  endfunction

  function void clear(int c);
    ctx_gen[c]++;
    ctx_cnt[c]    = 0;
    ctx_broken[c] = 1'b0;
    for (int i = 0; i < SEC_MAX; i++) ctx_empty[c][i] = 1'b1;
  endfunction

  function bit is_free(int c);
    if (ctx_cnt[c] != 0 || ctx_broken[c]) return 1'b0;
    for (int i = 0; i < SEC_MAX; i++) if (!ctx_empty[c][i]) return 1'b0;
    return 1'b1;
  endfunction

  // XOR_CTX_STATE[c] fields as the model expects them with no job record held: [1:0] state
  // (free or accumulating), [2] broken, [12:8] count.
  function logic [31:0] ctx_state_word(int c);
    logic [31:0] v;
    v = 32'h0;
    v[1:0] = is_free(c) ? 2'd0 : 2'd1;
    v[2] = ctx_broken[c];
    v[12:8] = 5'(ctx_cnt[c]);
    return v;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Member and parity programs
  // ------------------------------------------------------------------------------------------
  // A member program reached the end of its staging (every codeword staged) or failed it.
  function void member(bnf_desc d, bit staged);
    int c;
    c = d.xctx;
    n_member++;
    if (!staged) begin
      n_member_fail++;
      ctx_broken[c] = 1'b1;
      return;
    end
    for (int i = 0; i < d.cw_count; i++) begin
      byte unsigned info[];
      m.sector_info(d, i, info);
      if (ctx_empty[c][i]) begin
        ctx_sec[c][i]   = info;
        ctx_empty[c][i] = 1'b0;
      end else begin
        foreach (info[b]) ctx_sec[c][i][b] ^= info[b];
      end
    end
    if (ctx_cnt[c] >= CNT_MAX) begin
      ctx_broken[c] = 1'b1;
    end else begin
      ctx_cnt[c]++;
      counted_gen[int'(d.cid)] = ctx_gen[c];
    end
  endfunction

  // The test aborted a member program before its last codeword was staged, after the model
  // counted it: it is not counted (unless a parity program cleared the context since) and its
  // context is broken (its data, partly in the context or not, is then never used: the next
  // parity program of the context finds the stripe incomplete).
  function void member_aborted(bnf_desc d);
    int c;
    c = d.xctx;
    n_member_fail++;
    if (counted_gen.exists(int'(d.cid)) && counted_gen[int'(d.cid)] == ctx_gen[c] && ctx_cnt[c] > 0)
      ctx_cnt[c]--;
    ctx_broken[c] = 1'b1;
  endfunction

  // A parity program: returns 1 with the information parts of its page in infos
  // (cw_count * SECTOR_INFO_BYTES, CRC-32 recomputed), or 0 when the stripe is incomplete. The
  // context is free afterwards in both cases.
  function bit parity(bnf_desc d, ref byte unsigned infos[]);
    int c;
    bit ok;
    c = d.xctx;
    n_parity++;
    ok = !ctx_broken[c] && ctx_cnt[c] == d.xcnt;
    if (!ok) begin
      n_sinc++;
      clear(c);
      return 1'b0;
    end
    infos = new[SECTOR_INFO_BYTES * d.cw_count];
    for (int i = 0; i < d.cw_count; i++) begin
      byte unsigned s[];
      logic [31:0] crc;
      s = new[SECTOR_INFO_BYTES];
      foreach (s[b]) s[b] = ctx_empty[c][i] ? 8'h00 : ctx_sec[c][i][b];
      crc = m.crc_of(s);
      for (int k = 0; k < 4; k++) s[SECTOR_CRC_BYTES+k] = crc[8*k+:8];
      foreach (s[b]) infos[SECTOR_INFO_BYTES*i+b] = s[b];
    end
    clear(c);
    return 1'b1;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Rebuild reads
  // ------------------------------------------------------------------------------------------
  // Entry e of d's member list, from host memory: die, row, code and whether it is invalid.
  function bit entry(bnf_desc d, int e, output int die, output int row, output int code);
    logic [31:0] w0;
    logic [31:0] w1;
    w0   = m.mem.rd32(d.xlist + ENTRY_BYTES * e);
    w1   = m.mem.rd32(d.xlist + ENTRY_BYTES * e + 4);
    die  = int'(w0[31:24]);
    row  = int'(w0[19:0]);
    code = int'(w1[1:0]);
    if (die >= NUM_DIES) return 1'b0;
    if (code >= NUM_CODES || !m.fw.code_loaded[code]) return 1'b0;
    if (w0[23:20] != 4'h0 || w1[31:2] != 30'h0) return 1'b0;
    return 1'b1;
  endfunction

  // The whole prediction of a rebuild read p (valid descriptor, XOR enabled).
  function void rebuild(bnf_tlm_pred p);
    bnf_desc d;
    int n_ent;
    int fail_idx;
    int iter_max;
    int tier_max;
    int retry_max;
    int flips_sum;
    bit crc_any;
    byte unsigned acc[][];
    d = p.d;
    n_ent = d.xcnt;
    p.member = 8'hFF;
    p.is_rebuild = 1'b1;
    m.init_read_pred(p);
    // 1. the list fetch
    if (m.range_err(d.xlist, ENTRY_BYTES * n_ent, 1'b0)) begin
      m.fail_cmd(p, ST_HOST_RD_ERR);
      n_rebuild_fail++;
      return;
    end
    for (int e = 0; e < n_ent; e++) begin
      int die;
      int row;
      int code;
      if (!entry(d, e, die, row, code)) begin
        m.fail_cmd(p, ST_INVALID);
        // no codeword in the failed mask, as for an invalid descriptor (the Cross-die XOR
        // parity page, "Units and interfaces": the reports of the rebuild tag)
        p.fail_mask = 8'h00;
        p.member = 8'(e);
        n_rebuild_fail++;
        return;
      end
      p.mem_die.push_back(die);
      p.mem_row.push_back(row);
      p.mem_code.push_back(code);
    end
    // 2.-3. one read per entry, every requested codeword through the ladder
    acc = new[d.cw_count];
    foreach (acc[j]) begin
      acc[j] = new[SECTOR_INFO_BYTES];
      foreach (acc[j][b]) acc[j][b] = 8'h00;
    end
    fail_idx  = -1;
    iter_max  = 0;
    tier_max  = 0;
    retry_max = 0;
    flips_sum = 0;
    crc_any   = 1'b0;
    for (int e = 0; e < n_ent; e++) begin
      int die;
      int row;
      int code;
      bit failed;
      die = p.mem_die[e];
      row = p.mem_row[e];
      code = p.mem_code[e];
      failed = 1'b0;
      if (m.unknown.exists(m.key(die, row))) p.predictable = 1'b0;
      if (m.offline.exists(die) && m.offline[die]) begin
        failed = 1'b1;
      end else if (m.err.die_fail_of(die) == DF_STUCK) begin
        // every attempt times out: the member read ends TIMEOUT and its die is offline
        m.offline[die] = 1'b1;
        failed = 1'b1;
      end else begin
        bnf_tlm_pred q;
        q = m.member_pred(die, row, d.cw_start, d.cw_count, code);
        for (int j = 0; j < d.cw_count; j++) begin
          byte unsigned info[];
          if (q.cw_iter[j] > iter_max) iter_max = q.cw_iter[j];
          if (q.cw_tier[j] > tier_max) tier_max = q.cw_tier[j];
          if (q.cw_retry[j] > retry_max) retry_max = q.cw_retry[j];
          flips_sum += q.cw_flips[j];
          crc_any |= q.cw_crc[j];
          if (p.cw_tier[j] < q.cw_tier[j]) p.cw_tier[j] = q.cw_tier[j];
          if (p.cw_iter[j] < q.cw_iter[j]) p.cw_iter[j] = q.cw_iter[j];
          if (q.cw_status[j] != ST_OK) begin
            p.mem_uncorr_die.push_back(die);
            failed = 1'b1;
            continue;
          end
          for (int b = 0; b < SECTOR_DATA_BYTES; b++)
          acc[j][b] ^= q.exp_data[SECTOR_DATA_BYTES*j+b];
          for (int b = 0; b < META_REC_BYTES; b++)
          acc[j][SECTOR_DATA_BYTES+b] ^= q.exp_rec[META_REC_BYTES*j+b];
        end
      end
      if (failed && fail_idx < 0) fail_idx = e;
    end
    if (flips_sum > 65535) flips_sum = 65535;
    p.chk_info  = p.predictable;
    p.info      = {flips_sum[15:0], crc_any, 2'b00, retry_max[3:0], tier_max[2:0], iter_max[5:0]};
    p.info_mask = 32'hFFFF_9FFF;
    // 4. a failing member: no data to the host
    if (fail_idx >= 0) begin
      p.status = ST_UNCORR;
      p.member = 8'(fail_idx);
      p.fail_mask = 8'((16'h1 << d.cw_count) - 1);
      foreach (p.cw_status[j]) p.cw_status[j] = ST_UNCORR;
      n_rebuild_fail++;
      return;
    end
    // 4.-5. the rebuilt sectors, their CRC check and the host writes
    p.status = ST_REBUILT;
    for (int j = 0; j < d.cw_count; j++) begin
      logic [31:0] crc;
      logic [31:0] fld;
      if ((n_ent % 2) == 0) for (int k = 0; k < 4; k++) acc[j][SECTOR_CRC_BYTES+k] ^= K0[8*k+:8];
      crc = m.crc_of(acc[j]);
      for (int k = 0; k < 4; k++) fld[8*k+:8] = acc[j][SECTOR_CRC_BYTES+k];
      for (int b = 0; b < SECTOR_DATA_BYTES; b++) p.exp_data[SECTOR_DATA_BYTES*j+b] = acc[j][b];
      for (int b = 0; b < META_REC_BYTES; b++)
      p.exp_rec[META_REC_BYTES*j+b] = acc[j][SECTOR_DATA_BYTES+b];
      p.cw_status[j] = ST_OK;
      if (crc != fld) begin
        // the DMA's CRC check: the data is in host memory, the codeword failed
        p.cw_status[j] = ST_UNCORR;
        p.cw_crc[j] = 1'b1;
        p.fail_mask[j] = 1'b1;
        p.info_mask[15] = 1'b0;
      end else if (m.range_err(
              d.daddr + SECTOR_DATA_BYTES * j, SECTOR_DATA_BYTES, 1'b1
          ) || m.range_err(
              d.maddr + META_REC_BYTES * j, META_REC_BYTES, 1'b1
          )) begin
        p.cw_status[j] = ST_HOST_WR_ERR;
        p.fail_mask[j] = 1'b1;
      end
    end
    for (int j = 0; j < d.cw_count; j++) if (p.cw_status[j] == ST_UNCORR) p.status = ST_UNCORR;
    for (int j = 0; j < d.cw_count; j++)
    if (p.cw_status[j] == ST_HOST_WR_ERR) p.status = ST_HOST_WR_ERR;
    if (p.status == ST_REBUILT) n_rebuilt++;
    else n_rebuild_fail++;
  endfunction

  // The test aborted rebuild read p: ABORTED, member index FFh, nothing predictable of its
  // mask, word 1 or data (Abort and reset).
  static function void rebuild_aborted(bnf_tlm_pred p);
    p.status      = ST_ABORTED;
    p.member      = 8'hFF;
    p.chk_info    = 1'b0;
    p.predictable = 1'b0;
    foreach (p.cw_status[j]) p.cw_status[j] = ST_ABORTED;
  endfunction

endclass
