// bnf_scoreboard: end-to-end checks of every completion against the reference model.
//
// Each submitted command leaves its prediction here; each completion entry is matched to it
// (by command id, or by ring and slot for a fetch error, whose command id reads FFFFh) and
// compared: status, ring, slot, ring head, word 1 where predicted, the failed-codeword mask,
// the tag range. For a read, every codeword predicted to reach the host is compared byte by
// byte with host memory (sector data and the 32-byte record: metadata and CRC-32). For a
// program that completes OK the die must hold the predicted page image; for an erase, the
// block must read erased. A completion nobody waits for, a second one for a command, and a
// command left without completion at the end are errors.
//
// Per-codeword checks (chk_cw, on in every test; they take the bound decode monitor's events,
// keyed by the command's tag and the codeword, and each event of a codeword by its read
// attempt): for each codeword of a read whose completion matched its predicted status, its
// decoder runs in order (bit-flip, hard min-sum, soft min-sum: ok, iterations, flips), its
// read attempts (the first read, one per re-read, three for a soft read), its re-read requests
// (offset set, soft) and its rc_cw report (status, tier, most iterations, flips, retry steps,
// CRC flag) against the model's decode history; the host data of a codeword whose CRC did not
// match (the decoder's wrong output, which the DMA wrote before its check). The die's array
// reads of the page during the command (read offsets and the read-offset feature bytes, each
// change preceded by its set features on the bus) are the page's, not the command's: they are
// checked for a read that had its page to itself from submission to completion (no other read
// of the die and row outstanding meanwhile), and counted as not checked otherwise.
//
// Cross-die XOR parity (its page): completion word 3 [23:16] against the predicted member index
// (the failing member of a rebuild read, FFh when none, 00h for every other command); a parity
// program's page on the die against the model's parity image (as any program); a rebuild read's
// rebuilt sectors in host memory against the model's XOR of its members (also the sector of a
// rebuilt CRC mismatch, which reaches the host). A rebuild's member reads carry tags of their
// own and write no completion: their decoder runs are not checked per codeword (the rebuild's
// word 1, their decode summary, is), and each member page counts as a page read while the
// rebuild is outstanding, so the array reads of another read of it are not checked then.
class bnf_scoreboard;

  bnf_axi_mem mem;
  bnf_nand_die dies[];
  bnf_firmware fw;
  bnf_cov cov;
  bnf_tlm_model model;

  bnf_tlm_pred pend[$];
  bnf_tlm_pred done_q[$];  // completed, in completion order
  bnf_cpl done_cpl[$];
  int unsigned n_cpl;
  int unsigned n_sectors_checked;
  int unsigned n_pages_checked;
  int unsigned n_mismatch;
  event cpl_ev;

  // Per-codeword checks
  bnf_dec_track trk;
  bit chk_cw;
  int unsigned n_cw_checked;
  int unsigned n_reads_checked;
  int unsigned n_page_shared;  // reads whose array reads were not checked (page shared)
  int rd_open[longint];  // outstanding reads per page (die << 20 | row)
  bit rd_shared[int];  // command id -> another read of its page overlapped it
  // Repeats of a read command's own array read (its first expected read) that check_reads
  // accepts per command: a first read that gives its die back reads its page again (Die
  // scheduler page, "Reads in recovery", R8). Zero unless a test expects such reads.
  int unsigned max_first_repeats;
  int unsigned n_first_repeats;  // repeats seen
  int unsigned n_rebuilt_checked;  // rebuild reads completed REBUILT as predicted
  // Rebuild reads' own pages (rebuild_expect, rebuild_check): the index into their die's read
  // log at submission, and whether another read of that page overlapped them.
  int rb_rd_start[int];
  bit rb_shared[int];
  int unsigned n_rb_quiet_checked;  // failed rebuild reads whose host buffers were checked

  function new(bnf_axi_mem mem, bnf_firmware fw, bnf_cov cov);
    this.mem = mem;
    this.fw  = fw;
    this.cov = cov;
    chk_cw   = 1'b1;
  endfunction

  function longint page_key(bnf_desc d);
    return (longint'(d.die) << 20) | longint'(d.row);
  endfunction

  function void expect_cpl(bnf_tlm_pred p);
    rebuild_expect(p);
    pend.push_back(p);
    // (an invalid descriptor may name a die that does not exist: nothing is read for it)
    if (p.is_rebuild) begin
      foreach (p.mem_die[e]) page_open((longint'(p.mem_die[e]) << 20) | longint'(p.mem_row[e]));
    end else if (p.d.opc == DOP_READ && p.d.die >= 0 && p.d.die < dies.size()) begin
      longint k;
      k = page_key(p.d);
      trk.rd_start[int'(p.d.cid)] = dies[p.d.die].read_log.size();
      rd_shared[int'(p.d.cid)] = 1'b0;
      if (rd_open.exists(k) && rd_open[k] > 0) begin
        rd_shared[int'(p.d.cid)] = 1'b1;
        foreach (pend[i])
        if (pend[i].d.opc == DOP_READ && page_key(pend[i].d) == k)
          rd_shared[int'(pend[i].d.cid)] = 1'b1;
        rd_open[k]++;
      end else begin
        rd_open[k] = 1;
      end
    end
  endfunction

  // A rebuild's member page k is read while the rebuild is outstanding: every read of it
  // outstanding meanwhile shares its page.
  function void page_open(longint k);
    foreach (pend[i])
    if (pend[i].d.opc == DOP_READ && !pend[i].is_rebuild && page_key(pend[i].d) == k)
      rd_shared[int'(pend[i].d.cid)] = 1'b1;
    if (rd_open.exists(k)) rd_open[k]++;
    else rd_open[k] = 1;
  endfunction

  function void page_closed(longint k);
    if (rd_open.exists(k) && rd_open[k] > 0) rd_open[k]--;
  endfunction

  // A read left the outstanding set (completed or dropped).
  function void read_closed(bnf_desc d);
    longint k;
    k = page_key(d);
    if (rd_open.exists(k) && rd_open[k] > 0) rd_open[k]--;
  endfunction

  function void mismatch(bnf_tlm_pred p, string what);
    n_mismatch++;
    bnf_report::error("scoreboard", $sformatf("%s: %s", p.d.sprint(), what));
  endfunction

  function int find(bnf_cpl c);
    foreach (pend[i]) begin
      if (c.cid() == CID_NONE && c.status() == ST_FETCH_ERR) begin
        if (pend[i].status == ST_FETCH_ERR && pend[i].d.ring == c.ring() &&
            pend[i].d.slot == c.slot())
          return i;
      end else if (pend[i].d.cid == c.cid() && pend[i].status != ST_FETCH_ERR) begin
        return i;
      end
    end
    return -1;
  endfunction

  function void check(bnf_cpl c);
    int idx;
    bnf_tlm_pred p;
    bnf_desc d;
    n_cpl++;
    if (cov != null) cov.cg_cpl.sample(int'(c.status()));
    idx = find(c);
    if (idx < 0) begin
      n_mismatch++;
      bnf_report::error("scoreboard", $sformatf(
                        "completion for no outstanding command: %s", c.sprint()));
      return;
    end
    p = pend[idx];
    pend.delete(idx);
    d = p.d;
    bnf_report::info(2, "scoreboard", $sformatf("%s -> %s", d.sprint(), c.sprint()));
    if (c.status() != p.status)
      mismatch(p, $sformatf(
               "status %02h, expected %02h (entry %s; prediction %s)%s",
               c.status(),
               p.status,
               c.sprint(),
               p.sprint(),
               rebuild_hint(
                   p, c
               )
               ));
    if (c.ring() != d.ring) mismatch(p, $sformatf("ring %0d, expected %0d", c.ring(), d.ring));
    if (c.slot() != d.slot) mismatch(p, $sformatf("slot %0d, expected %0d", c.slot(), d.slot));
    if (c.head() != (d.slot + 1) % fw.sq_size[d.ring])
      mismatch(p, $sformatf(
               "ring head %0d, expected %0d", c.head(), (d.slot + 1) % fw.sq_size[d.ring]));
    if (p.status != ST_FETCH_ERR && c.tag() >= NUM_TAGS)
      mismatch(p, $sformatf("tag %0d out of range", c.tag()));
    if (c.member() != p.member)
      mismatch(p, $sformatf(
               "member index %02h, expected %02h (prediction %s)", c.member(), p.member, p.sprint()
               ));
    if (p.chk_info && c.status() == p.status && ((c.info() ^ p.info) & p.info_mask) != 0)
      mismatch(p, $sformatf(
               "word 1 %08h, expected %08h under mask %08h (prediction %s)",
               c.info(),
               p.info,
               p.info_mask,
               p.sprint()
               ));
    // (a rebuild read refused for an invalid list entry is a valid read whose codewords all
    // failed: its mask is checked)
    if (d.opc == DOP_READ && p.status != ST_FETCH_ERR && (p.status != ST_INVALID || p.is_rebuild))
    begin
      if (p.predictable && c.fail_mask() != p.fail_mask)
        mismatch(p, $sformatf(
                 "failed-codeword mask %02h, expected %02h (prediction %s)",
                 c.fail_mask(),
                 p.fail_mask,
                 p.sprint()
                 ));
      for (int i = 0; i < p.n_cw; i++) begin
        if (p.predictable && p.cw_status[i] == ST_OK) begin
          check_sector(p, i);
          if (cov != null) cov.cg_dec.sample(p.cw_tier[i], p.cw_iter[i]);
        end
      end
      if (p.is_rebuild) begin
        // The rebuilt sector of a CRC mismatch went to the host before the check.
        for (int i = 0; i < p.n_cw; i++)
        if (p.predictable && p.cw_crc[i] && p.status == c.status()) check_sector(p, i);
        for (int i = 0; i < p.n_cw; i++) void'(trk.take(c.tag(), p.d.cw_start + i));
        if (p.status == ST_REBUILT && c.status() == ST_REBUILT) n_rebuilt_checked++;
      end else if (chk_cw && p.predictable && p.status == c.status()) begin
        check_cw(p, c);
      end else begin
        // Not checked: its records are dropped so that a later command with its tag starts clean.
        for (int i = 0; i < p.n_cw; i++) void'(trk.take(c.tag(), p.d.cw_start + i));
        if (trk.rd_start.exists(int'(d.cid))) trk.rd_start.delete(int'(d.cid));
      end
    end
    if (p.is_rebuild) begin
      rebuild_check(p, c);
      foreach (p.mem_die[e]) page_closed((longint'(p.mem_die[e]) << 20) | longint'(p.mem_row[e]));
    end else if (d.opc == DOP_READ) begin
      read_closed(d);
      if (rd_shared.exists(int'(d.cid))) rd_shared.delete(int'(d.cid));
    end
    if (d.opc == DOP_PROGRAM && p.status == ST_OK && c.status() == ST_OK) check_page(p);
    if (d.opc == DOP_ERASE && p.status == ST_OK && c.status() == ST_OK) check_erased(p);
    done_q.push_back(p);
    done_cpl.push_back(c);
    ->cpl_ev;
  endfunction

  // The per-codeword checks of a read whose completion matched its predicted status.
  function void check_cw(bnf_tlm_pred p, bnf_cpl c);
    for (int i = 0; i < p.n_cw; i++) begin
      bnf_dec_track::rec_t r;
      int unsigned exp_dec[$];
      int unsigned exp_rrd[$];
      int exp_arrive;
      bit exp_seen;
      string sx;
      string sg;
      r = trk.take(c.tag(), p.d.cw_start + i);
      foreach (p.dec_hist[j]) if ((p.dec_hist[j] >> 28) == i) exp_dec.push_back(p.dec_hist[j]);
      foreach (p.rrd_hist[j]) if ((p.rrd_hist[j] >> 28) == i) exp_rrd.push_back(p.rrd_hist[j]);
      // read attempts: the first read, one per retry re-read, three for the soft read; none,
      // and no report, for a codeword that the model sends to no decoder (the read failed as a
      // whole: a die failure, an abort before its array operation)
      exp_seen   = exp_dec.size() != 0;
      exp_arrive = exp_seen ? 1 : 0;
      foreach (exp_rrd[j]) exp_arrive += exp_rrd[j][8] ? 3 : 1;
      // The records come from the bound monitor: none in the gate-level run (MON_BOUND).
      if (bnf_dec_track::MON_BOUND) begin
        if (r.n_arrive != exp_arrive)
          mismatch(
              p, $sformatf(
              "codeword %0d: %0d arrivals of read data, expected %0d", i, r.n_arrive, exp_arrive));
        sx = "";
        sg = "";
        foreach (exp_dec[j]) sx = {sx, " ", bnf_dec_track::sdec(exp_dec[j] & 32'h0FFF_FFFF)};
        foreach (r.dec[j]) sg = {sg, " ", bnf_dec_track::sdec(r.dec[j])};
        if (sx != sg)
          mismatch(p, $sformatf("codeword %0d: decoder runs [%s ], expected [%s ]", i, sg, sx));
        if (r.rrd.size() != exp_rrd.size()) begin
          mismatch(
              p, $sformatf(
              "codeword %0d: %0d re-read requests, expected %0d", i, r.rrd.size(), exp_rrd.size()));
        end else begin
          foreach (r.rrd[j]) begin
            bit is_soft;
            is_soft = exp_rrd[j][8];
            if (r.rrd[j][8] != is_soft || (!is_soft && r.rrd[j][3:0] != exp_rrd[j][3:0]))
              mismatch(p, $sformatf(
                       "codeword %0d: re-read %0d soft %0d set %0d, expected soft %0d set %0d",
                       i,
                       j,
                       r.rrd[j][8],
                       r.rrd[j][3:0],
                       is_soft,
                       exp_rrd[j][3:0]
                       ));
          end
        end
        if (r.n_rpt != (exp_seen ? 1 : 0)) begin
          mismatch(p, $sformatf(
                   "codeword %0d: %0d reports on rc_cw, expected %0d", i, r.n_rpt, exp_seen ? 1 : 0
                   ));
        end else if (exp_seen && (r.rpt.status != int'(p.cw_status[i]) ||
                     r.rpt.tier != p.cw_tier[i] || r.rpt.iter != p.cw_iter[i] ||
                     r.rpt.flips != p.cw_flips[i] || r.rpt.retry != p.cw_retry[i] ||
                     r.rpt.crc != p.cw_crc[i])) begin
          mismatch(p, $sformatf(
                   "codeword %0d: report status %02h tier %0d iter %0d flips %0d retry %0d %s%s",
                   i,
                   r.rpt.status,
                   r.rpt.tier,
                   r.rpt.iter,
                   r.rpt.flips,
                   r.rpt.retry,
                   $sformatf(
                       "crc %0d, ", r.rpt.crc
                   ),
                   $sformatf(
                       "expected %02h tier %0d iter %0d flips %0d retry %0d crc %0d",
                       p.cw_status[i],
                       p.cw_tier[i],
                       p.cw_iter[i],
                       p.cw_flips[i],
                       p.cw_retry[i],
                       p.cw_crc[i]
                   )
                   ));
        end
      end
      // A CRC mismatch: the decoder's (wrong) output went to the host before the check.
      if (p.cw_crc[i]) check_sector(p, i);
      if (cov != null) begin
        cov.cg_rcv.sample(p.cw_tier[i], p.cw_crc[i] ? 2 : (p.cw_status[i] == ST_OK) ? 0 : 1);
        if (p.cw_retry[i] > 0) cov.cg_ladder.sample(p.cw_retry[i], p.cw_tier[i] == TIER_RETRY);
        cov.cg_tier_code.sample(p.cw_tier[i], p.d.code);
      end
      n_cw_checked++;
    end
    if (cov != null) foreach (p.soft_t[t]) if (p.soft_t[t] != 0) cov.cg_soft_llr.sample(t);
    if (rd_shared.exists(int'(p.d.cid)) && rd_shared[int'(p.d.cid)]) begin
      n_page_shared++;
      if (trk.rd_start.exists(int'(p.d.cid))) trk.rd_start.delete(int'(p.d.cid));
    end else begin
      check_reads(p);
    end
  endfunction

  // The die's array reads of the command's page since its submission against the predicted
  // ones (as multisets: the codewords of a command escalate independently), and a set features
  // of the read-offset feature address before every read whose feature bytes changed.
  function void check_reads(bnf_tlm_pred p);
    bnf_nand_die die;
    int start;
    string got[$];
    string exp[$];
    die = dies[p.d.die];
    if (!trk.rd_start.exists(int'(p.d.cid))) begin
      mismatch(p, "no read-log mark for the command");
      return;
    end
    start = trk.rd_start[int'(p.d.cid)];
    trk.rd_start.delete(int'(p.d.cid));
    for (int j = start; j < die.read_log.size(); j++) begin
      logic [31:0] prev_feat;
      longint unsigned prev_cycle;
      bit seen;
      if (die.read_log[j].row != int'(p.d.row)) continue;
      got.push_back($sformatf("%0d/%08h", die.read_log[j].offset, die.read_log[j].feat));
      prev_feat  = (j == 0) ? 32'h0 : die.read_log[j-1].feat;
      prev_cycle = (j == 0) ? 0 : die.read_log[j-1].cycle;
      if (die.read_log[j].feat != prev_feat) begin
        seen = 1'b0;
        foreach (die.feat_log[f])
        if (die.feat_log[f].addr == die.feat_read_offset &&
            die.feat_log[f].data == die.read_log[j].feat && die.feat_log[f].cycle > prev_cycle &&
            die.feat_log[f].cycle <= die.read_log[j].cycle)
          seen = 1'b1;
        if (!seen)
          mismatch(p, $sformatf(
                   "read at offset feature %08h (before: %08h) without its set features",
                   die.read_log[j].feat,
                   prev_feat
                   ));
      end
      n_reads_checked++;
    end
    foreach (p.rd_off[j]) exp.push_back($sformatf("%0d/%08h", p.rd_off[j], p.rd_feat[j]));
    // Repeats of the command's own read, up to max_first_repeats, are taken out of what was got
    // (each once more than expected).
    if (max_first_repeats > 0 && exp.size() > 0) begin
      int n_exp_first;
      int n_got_first;
      int n_extra;
      n_exp_first = 0;
      n_got_first = 0;
      foreach (exp[j]) if (exp[j] == exp[0]) n_exp_first++;
      foreach (got[j]) if (got[j] == exp[0]) n_got_first++;
      n_extra = n_got_first - n_exp_first;
      if (n_extra > int'(max_first_repeats)) n_extra = int'(max_first_repeats);
      for (int j = got.size() - 1; j >= 0 && n_extra > 0; j--) begin
        if (got[j] == exp[0]) begin
          got.delete(j);
          n_extra--;
          n_first_repeats++;
        end
      end
    end
    got.sort();
    exp.sort();
    if (got != exp) begin
      string sg;
      string sx;
      sg = "";
      sx = "";
      foreach (got[j]) sg = {sg, " ", got[j]};
      foreach (exp[j]) sx = {sx, " ", exp[j]};
      mismatch(p, $sformatf("array reads (offset/feature) [%s ], expected [%s ]", sg, sx));
    end
  endfunction

  function void check_sector(bnf_tlm_pred p, int i);
    byte unsigned got[];
    int bad;
    int first;
    bad   = 0;
    first = -1;
    mem.read_bytes(p.d.daddr + SECTOR_DATA_BYTES * i, SECTOR_DATA_BYTES, got);
    foreach (got[b]) begin
      if (got[b] != p.exp_data[SECTOR_DATA_BYTES*i+b]) begin
        bad++;
        if (first < 0) first = b;
      end
    end
    if (bad != 0)
      mismatch(p, {
               $sformatf("codeword %0d: %0d data bytes differ in host memory, ", i, bad),
               $sformatf(
                   "first at byte %0d (%02h, expected %02h)",
                   first,
                   got[first],
                   p.exp_data[SECTOR_DATA_BYTES*i+first]
               )
               });
    mem.read_bytes(p.d.maddr + META_REC_BYTES * i, META_REC_BYTES, got);
    bad   = 0;
    first = -1;
    foreach (got[b]) begin
      if (got[b] != p.exp_rec[META_REC_BYTES*i+b]) begin
        bad++;
        if (first < 0) first = b;
      end
    end
    if (bad != 0)
      mismatch(p, {
               $sformatf("codeword %0d: %0d metadata record bytes differ, ", i, bad),
               $sformatf(
                   "first at byte %0d (%02h, expected %02h)",
                   first,
                   got[first],
                   p.exp_rec[META_REC_BYTES*i+first]
               )
               });
    n_sectors_checked++;
  endfunction

  function void check_page(bnf_tlm_pred p);
    byte unsigned got[];
    int bad;
    int first;
    bnf_nand_die die;
    die = dies[p.d.die];
    if (!die.is_programmed(int'(p.d.row))) begin
      mismatch(p, "program completed OK but the die holds no data for the page");
      return;
    end
    die.page_bytes(int'(p.d.row), 0, PAGE_BYTES, got);
    bad   = 0;
    first = -1;
    foreach (got[b]) begin
      if (got[b] != p.page_img[b]) begin
        bad++;
        if (first < 0) first = b;
      end
    end
    if (bad != 0)
      mismatch(p, {
               $sformatf("page on the die differs from the predicted image in %0d bytes, ", bad),
               $sformatf(
                   "first at %0d (%02h, expected %02h):", first, got[first], p.page_img[first]
               ),
               (model != null) ? model.diagnose_page(p.d, got, p.page_img) : ""
               });
    n_pages_checked++;
  endfunction

  function void check_erased(bnf_tlm_pred p);
    bnf_nand_die die;
    die = dies[p.d.die];
    foreach (die.pages[r]) begin
      if ((r >> 8) == (int'(p.d.row) >> 8))
        mismatch(p, $sformatf("erase completed OK but row %05h still holds data", r));
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Rebuild reads (Cross-die XOR parity, "Rebuild read")
  // ------------------------------------------------------------------------------------------
  // At the submission of any command: a rebuild read records where its die's read log stands;
  // a read of a page, or a rebuild whose list names it, marks every outstanding rebuild of that
  // page (and a new rebuild finds an outstanding read of its page) as shared.
  function void rebuild_expect(bnf_tlm_pred p);
    longint k;
    if (p.d.opc != DOP_READ) return;
    if (p.is_rebuild && p.d.die >= 0 && p.d.die < dies.size()) begin
      k = page_key(p.d);
      rb_rd_start[int'(p.d.cid)] = dies[p.d.die].read_log.size();
      rb_shared[int'(p.d.cid)] = rd_open.exists(k) && rd_open[k] > 0;
      foreach (p.mem_die[e])
      if (((longint'(p.mem_die[e]) << 20) | longint'(p.mem_row[e])) == k)
        rb_shared[int'(p.d.cid)] = 1'b1;
    end
    foreach (pend[i]) begin
      if (!pend[i].is_rebuild || !rb_shared.exists(int'(pend[i].d.cid))) continue;
      k = page_key(pend[i].d);
      if (!p.is_rebuild && page_key(p.d) == k) rb_shared[int'(pend[i].d.cid)] = 1'b1;
      foreach (p.mem_die[e])
      if (((longint'(p.mem_die[e]) << 20) | longint'(p.mem_row[e])) == k)
        rb_shared[int'(pend[i].d.cid)] = 1'b1;
    end
  endfunction

  // What a rebuild read that the block refused as an invalid descriptor means.
  function string rebuild_hint(bnf_tlm_pred p, bnf_cpl c);
    if (!p.is_rebuild || c.status() != ST_INVALID || c.member() != 8'h00) return "";
    return {
      ": INVALID with member index 00h for a valid rebuild read (XOR mode 3) is the ",
      "answer of an RTL without the rebuild engine (Cross-die XOR parity, section Not ",
      "implemented)"
    };
  endfunction

  // At a rebuild read's completion: (1) it did not read its own page (step 1: the page being
  // rebuilt, whose die is not read), checked when no other read of that page overlapped it;
  // (2) a rebuild that completed as predicted with a failing member (UNCORR with an index other
  // than FFh), an invalid list entry (INVALID) or a list fetch error (HOST_RD_ERR) wrote
  // nothing to the host (steps 1 and 4): its data and metadata buffers still hold the fill
  // they were given when the descriptor was made (A5h, 5Ah).
  function void rebuild_check(bnf_tlm_pred p, bnf_cpl c);
    int cid;
    cid = int'(p.d.cid);
    if (rb_rd_start.exists(cid)) begin
      if (!rb_shared[cid]) begin
        bnf_nand_die die;
        int n;
        die = dies[p.d.die];
        n   = 0;
        for (int i = rb_rd_start[cid]; i < die.read_log.size(); i++)
        if (die.read_log[i].row == int'(p.d.row)) n++;
        if (n != 0)
          mismatch(p, $sformatf(
                   "%0d array reads of the rebuilt page itself (die %0d row %05h) while it ran",
                   n,
                   p.d.die,
                   p.d.row
                   ));
      end
      rb_rd_start.delete(cid);
      rb_shared.delete(cid);
    end
    if (c.status() != p.status || !p.predictable) return;
    if ((p.status == ST_UNCORR && p.member != 8'hFF) || p.status == ST_INVALID ||
        p.status == ST_HOST_RD_ERR) begin
      int bad;
      bad = 0;
      for (int b = 0; b < SECTOR_DATA_BYTES * p.d.cw_count; b++)
      if (mem.rd8(p.d.daddr + b) != 8'hA5) bad++;
      for (int b = 0; b < META_REC_BYTES * p.d.cw_count; b++)
      if (mem.rd8(p.d.maddr + b) != 8'h5A) bad++;
      if (bad != 0)
        mismatch(
            p, $sformatf(
            "%0d bytes of its host buffers written, expected none (completion %s)", bad, c.sprint()
            ));
      n_rb_quiet_checked++;
    end
  endfunction

  // Commands dropped by a reset of the block complete never.
  // The decode records of the dropped commands go with them (their tags are reused).
  function void drop_pending(ref bnf_tlm_pred dropped[$]);
    dropped = pend;
    pend.delete();
    rb_rd_start.delete();
    rb_shared.delete();
    rd_open.delete();
    rd_shared.delete();
    trk.clear();
  endfunction

  function void final_check();
    string mon_note;
    mon_note = "";
    if (!bnf_dec_track::MON_BOUND) mon_note = " (no decoder monitor: reads and data only)";
    bnf_report::info(1, "scoreboard", $sformatf(
                     "%0d codewords checked against the decode history%s, %0d %s, %0d %s",
                     n_cw_checked,
                     mon_note,
                     n_reads_checked,
                     "array reads checked",
                     n_page_shared,
                     "reads whose array reads were not checked (another read of the page overlapped)"
                     ));
    foreach (pend[i]) begin
      n_mismatch++;
      bnf_report::error("scoreboard", $sformatf("no completion for %s", pend[i].d.sprint()));
    end
  endfunction

endclass
