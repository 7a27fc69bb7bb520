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
class bnf_scoreboard;

  bnf_axi_mem   mem;
  bnf_nand_die  dies              [];
  bnf_firmware  fw;
  bnf_cov       cov;
  bnf_tlm_model model;

  bnf_tlm_pred  pend              [$ ];
  bnf_tlm_pred  done_q            [$ ];  // completed, in completion order
  bnf_cpl       done_cpl          [$ ];
  int unsigned  n_cpl;
  int unsigned  n_sectors_checked;
  int unsigned  n_pages_checked;
  int unsigned  n_mismatch;
  event         cpl_ev;

  function new(bnf_axi_mem mem, bnf_firmware fw, bnf_cov cov);
    this.mem = mem;
    this.fw  = fw;
    this.cov = cov;
  endfunction

  function void expect_cpl(bnf_tlm_pred p);
    pend.push_back(p);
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
               "status %02h, expected %02h (entry %s; prediction %s)",
               c.status(),
               p.status,
               c.sprint(),
               p.sprint()
               ));
    if (c.ring() != d.ring) mismatch(p, $sformatf("ring %0d, expected %0d", c.ring(), d.ring));
    if (c.slot() != d.slot) mismatch(p, $sformatf("slot %0d, expected %0d", c.slot(), d.slot));
    if (c.head() != (d.slot + 1) % fw.sq_size[d.ring])
      mismatch(p, $sformatf(
               "ring head %0d, expected %0d", c.head(), (d.slot + 1) % fw.sq_size[d.ring]));
    if (p.status != ST_FETCH_ERR && c.tag() >= NUM_TAGS)
      mismatch(p, $sformatf("tag %0d out of range", c.tag()));
    if (p.chk_info && c.status() == p.status && ((c.info() ^ p.info) & p.info_mask) != 0)
      mismatch(p, $sformatf(
               "word 1 %08h, expected %08h under mask %08h (prediction %s)",
               c.info(),
               p.info,
               p.info_mask,
               p.sprint()
               ));
    if (d.opc == DOP_READ && p.status != ST_FETCH_ERR && p.status != ST_INVALID) begin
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
    end
    if (d.opc == DOP_PROGRAM && p.status == ST_OK && c.status() == ST_OK) check_page(p);
    if (d.opc == DOP_ERASE && p.status == ST_OK && c.status() == ST_OK) check_erased(p);
    done_q.push_back(p);
    done_cpl.push_back(c);
    ->cpl_ev;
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

  // Commands dropped by a reset of the block complete never.
  function void drop_pending(ref bnf_tlm_pred dropped[$]);
    dropped = pend;
    pend.delete();
  endfunction

  function void final_check();
    foreach (pend[i]) begin
      n_mismatch++;
      bnf_report::error("scoreboard", $sformatf("no completion for %s", pend[i].d.sprint()));
    end
  endfunction

endclass
