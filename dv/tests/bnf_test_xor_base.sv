// bnf_test_xor_base: what the cross-die XOR parity tests share (the Cross-die XOR parity page).
//
// xor_init() initializes the block with XOR_CTRL xor_en set and checks XOR_INFO (XOR_CTX) and
// that every context reads free. A stripe is built by submitting its member programs and then
// its parity program to the host-write ring, so that submission order is staging order; each
// program is a full page of random sectors (the page size is the test's PAGE_CFG, kept small
// where the test allows). A rebuild read names the page to rebuild and a member list written
// into host memory (one 256-byte aligned area per list). The reference model predicts every
// completion, the parity page image (checked on the die) and the rebuilt sectors (checked in
// host memory); check_rebuild_model() also compares the model's rebuilt sectors with the data
// that was programmed, so a wrong XOR in the model cannot pass unseen. +XOR_REBUILD=0 leaves
// out every rebuild read (and what only they check), to run the rest of a test on RTL without
// the rebuild engine (the Cross-die XOR parity page, "Not implemented"); the tests' make
// targets run everything.
virtual class bnf_test_xor_base extends bnf_test_base;

  localparam longint unsigned LIST_BASE = 64'h0000_3800_0000;
  localparam int LIST_STRIDE = 256;

  longint unsigned list_ptr;
  bnf_tlm_errlog lm;  // the model's error log, fed with the completions in order
  longint cyc_ofs;  // CYCLES_LO to the harness's core cycle
  bit rebuild_on;  // +XOR_REBUILD (default 1): the rebuild reads run

  function new(string name, bnf_env env);
    super.new(name, env);
    list_ptr = LIST_BASE;
    lm = new();
    rebuild_on = plusarg_int("XOR_REBUILD", 1) != 0;
  endfunction

  // Initialization with the XOR parity engine enabled; XOR_INFO and the context states.
  task xor_init();
    env.fw.xor_en = 1'b1;
    init_env();
    if (failed()) return;
    check_xor_info();
    check_ctx_free("after initialization");
  endtask

  task check_xor_info();
    logic [31:0] v;
    env.fw.rd(R_XOR_INFO, v);
    if (int'(v[3:0]) != XOR_NCTX)
      fail($sformatf(
           "XOR_INFO %08h: %0d stripe contexts, the specification's XOR_CTX is %0d",
           v,
           v[3:0],
           XOR_NCTX
           ));
  endtask

  // Every context reads free (state 0, not broken, count 0, no job record), as the model has it.
  task check_ctx_free(string when);
    for (int c = 0; c < XOR_NCTX; c++) begin
      logic [31:0] v;
      env.fw.xor_ctx_state(c, v);
      if (v != 32'h0) fail($sformatf("%s: XOR_CTX_STATE[%0d] %08h, expected 0 (free)", when, c, v));
      if (!env.model.xr.is_free(c))
        fail($sformatf(
             "%s: the model holds context %0d not free (count %0d, broken %0b)",
             when,
             c,
             env.model.xr.ctx_cnt[c],
             env.model.xr.ctx_broken[c]
             ));
    end
  endtask

  // XOR_CTX_STATE[c] against the model, with no XOR job in the DMA.
  task check_ctx_state(int c, string when);
    logic [31:0] v;
    logic [31:0] e;
    env.fw.xor_ctx_state(c, v);
    e = env.model.xr.ctx_state_word(c);
    if (v != e) fail($sformatf("%s: XOR_CTX_STATE[%0d] %08h, expected %08h", when, c, v, e));
  endtask

  // ------------------------------------------------------------------------------------------
  // Error log (the Registers page, "Error log"; the Cross-die XOR parity page, "Error log")
  // ------------------------------------------------------------------------------------------
  task calibrate();
    logic [31:0] v;
    env.fw.cycles_lo(v);
    cyc_ofs = longint'(env.ctl_vif.cycle) - longint'(v);
  endtask

  // Every record the log holds, read out and compared field by field with the model's
  // (failing member index included); LOG_COUNT before and after.
  task check_log(string when);
    int cnt;
    logic [127:0] r;
    bnf_tlm_errlog::rec_t e;
    string s;
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    env.fw.log_count(cnt);
    if (cnt != lm.held.size()) begin
      fail($sformatf("%s: LOG_COUNT %0d, the model holds %0d records", when, cnt, lm.held.size()));
      return;
    end
    for (int i = 0; i < cnt; i++) begin
      env.fw.read_log_entry(1'b1, r);
      if (!lm.pop(e)) return;
      s = lm.compare(r, e, cyc_ofs);
      if (s != "") fail($sformatf("%s: log %s: %032h:%s", when, e.what, r, s));
    end
    env.fw.log_count(cnt);
    if (cnt != 0) fail($sformatf("%s: LOG_COUNT %0d after reading every record", when, cnt));
  endtask

  // DIE_ERR of every die against the model's counts.
  task check_die_err(string when);
    logic [31:0] v;
    lm.sync(env.sb.done_q, env.sb.done_cpl);
    for (int d = 0; d < NUM_DIES; d++) begin
      env.fw.rd(R_DIE_ERR + 16'(4 * d), v);
      if (v !== lm.die_err_word(d))
        fail($sformatf("%s: DIE_ERR[%0d] %08h, expected %08h", when, d, v, lm.die_err_word(d)));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Descriptors
  // ------------------------------------------------------------------------------------------
  function bnf_desc new_member(int die, int row, int ctx);
    bnf_desc d;
    d = env.new_program(RING_HOST_WR, die, row);
    d.xmode = XMODE_MEMBER;
    d.xctx = ctx;
    return d;
  endfunction

  // A parity program: its host addresses are valid but not read (random data is placed there
  // all the same, so that a parity page staged from host memory would not match).
  function bnf_desc new_parity(int die, int row, int ctx, int n_members);
    bnf_desc d;
    d = env.new_program(RING_HOST_WR, die, row);
    d.xmode = XMODE_PARITY;
    d.xctx = ctx;
    d.xcnt = n_members;
    return d;
  endfunction

  // Writes the member list of the pages of ps (die, row, code) to a fresh 256-byte aligned
  // area and returns its address.
  function longint unsigned write_list(bnf_desc ps[$]);
    longint unsigned a;
    a = list_ptr;
    list_ptr += LIST_STRIDE;
    env.mem.fill(a, LIST_STRIDE, 8'h00);
    foreach (ps[m]) begin
      env.mem.wr32(a + 8 * m, {8'(ps[m].die), 4'h0, ps[m].row});
      env.mem.wr32(a + 8 * m + 4, {30'h0, 2'(ps[m].code)});
    end
    return a;
  endfunction

  // A rebuild read of codewords cw_start .. cw_start + n - 1 of (die, row) from the list at la
  // of len entries, into fresh host buffers.
  function bnf_desc new_rebuild(int die, int row, int cw_start, int n, longint unsigned la,
                                int len);
    bnf_desc d;
    d = env.new_read(RING_HOST_RD, die, row, cw_start, n);
    d.xmode = XMODE_REBUILD;
    d.xcnt = len;
    d.xlist = la;
    return d;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stripes
  // ------------------------------------------------------------------------------------------
  // Submits one member program per die of dies (row row, context ctx), then the parity program
  // on pdie expecting them all; returns the members and the parity. Nothing is waited for.
  task submit_stripe(int dies[$], int pdie, int row, int ctx, ref bnf_desc mem[$],
                     output bnf_desc par);
    mem.delete();
    foreach (dies[i]) begin
      bnf_desc d;
      d = new_member(dies[i], row, ctx);
      env.submit(d);
      mem.push_back(d);
    end
    par = new_parity(pdie, row, ctx, dies.size());
    env.submit(par);
  endtask

  // The other pages of the stripe (members and parity) than the page of target.
  function void others(bnf_desc mem[$], bnf_desc par, bnf_desc target, ref bnf_desc ps[$]);
    ps.delete();
    foreach (mem[i]) if (mem[i] != target) ps.push_back(mem[i]);
    if (par != target) ps.push_back(par);
  endfunction

  // The prediction of command d while it is outstanding (null once completed).
  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  // The model's rebuilt sectors of rebuild r (prediction p) against what was programmed in the
  // page (target, a member: its host data and metadata; expected a REBUILT prediction). For a
  // parity page (target a parity program) the expected sectors are the XOR of the members'.
  function void check_rebuild_model(bnf_tlm_pred p, bnf_desc target, bnf_desc mem[$]);
    bnf_desc r;
    r = p.d;
    if (p.status != ST_REBUILT) begin
      fail($sformatf(
           "the model predicts %s for the rebuild %s of a sound stripe", p.sprint(), r.sprint()));
      return;
    end
    for (int j = 0; j < r.cw_count; j++) begin
      int i;
      int bad;
      i   = r.cw_start + j;
      bad = 0;
      for (int b = 0; b < SECTOR_DATA_BYTES; b++) begin
        byte unsigned e;
        e = 8'h00;
        if (target.xmode == XMODE_PARITY) foreach (mem[m]) e ^= mem[m].data[SECTOR_DATA_BYTES*i+b];
        else e = target.data[SECTOR_DATA_BYTES*i+b];
        if (p.exp_data[SECTOR_DATA_BYTES*j+b] != e) bad++;
      end
      for (int b = 0; b < SECTOR_META_BYTES; b++) begin
        byte unsigned e;
        e = 8'h00;
        if (target.xmode == XMODE_PARITY) foreach (mem[m]) e ^= mem[m].meta[SECTOR_META_BYTES*i+b];
        else e = target.meta[SECTOR_META_BYTES*i+b];
        if (p.exp_rec[META_REC_BYTES*j+b] != e) bad++;
      end
      if (bad != 0)
        fail($sformatf(
             "model: rebuilt codeword %0d of %s differs from the page in %0d bytes",
             i,
             r.sprint(),
             bad
             ));
    end
  endfunction

  // The model's prediction of rebuild d must be status st with member index idx (a check of the
  // test's own set-up; the scoreboard checks the completion against the prediction).
  function void expect_pred(bnf_desc d, logic [7:0] st, logic [7:0] idx);
    bnf_tlm_pred p;
    p = find_pred(d);
    if (p == null) return;
    if (p.status != st || p.member != idx)
      fail($sformatf(
           "model: rebuild %s predicted %s, expected status %02h with member index %02h",
           d.sprint(),
           p.sprint(),
           st,
           idx
           ));
  endfunction

  // Waits for every command, then drops the decode records nobody takes (those of member
  // reads), which is safe with nothing outstanding.
  task settle(int unsigned max_cycles, string what);
    wait_all(max_cycles);
    if (failed()) return;
    if (env.sb.pend.size() == 0) env.sb.trk.clear();
    bnf_report::info(1, name, $sformatf("%s: settled at core cycle %0d", what, env.ctl_vif.cycle));
  endtask

  // The dies of one stripe across all channels: n dies, channel first from die index first.
  function void stripe_dies(int first, int n, ref int dies[$]);
    dies.delete();
    for (int i = 0; i < n; i++) dies.push_back(die_striped((first + i) % NUM_DIES));
  endfunction

endclass
