Cross-die XOR parity (bnf_xor)
==============================

The cross-die XOR parity engine protects pages against the loss of a whole die. A *stripe* is a
set of pages on different dies that firmware chooses; its *parity page* is the XOR of their
information parts and is programmed to one more die. When a die fails, firmware rebuilds any of
its pages from the stripe's other pages. This page fixes the three operations (member program,
parity program, rebuild read), their descriptor and completion fields, the member-list format,
ordering and flow control, abort and reset, the registers, the error-log fields, the software
calls, and the units in ``rtl/xor`` with their interfaces. The formats it extends are those of
the Interfaces page (sections "Descriptor", "Completion entry", "Status codes") and of "LDPC
codec: formats and algorithms" (section "Sector and codeword").

Status: section "Not implemented" lists what is not yet in RTL.

Notation
--------

- ``W``: buffer and AXI word width, ``AXI_DW`` (128 at enterprise-8ch, 64 at boot-2ch).
- ``XOR_CTX``: stripe contexts, a ``bnf_top`` parameter (4 at enterprise-8ch, 2 at boot-2ch,
  legal 2, 4, 8 or 16).
- ``CWP``: the ``cw_per_page`` register (PAGE_CFG), codewords per page, 1 to 8.
- Information part of a sector: bytes 0 .. 2,079 of the codeword (2,048 data bytes, 28
  metadata bytes, 4 CRC bytes at 2,076 .. 2,079), ``IW = 2080 / (W/8)`` words (130 at 128 bits,
  260 at 64 bits). Only these bytes take part in the XOR; parity bits of the LDPC code (and of a
  BCH-enabled code, the Outer BCH code page) are computed for the parity page by the encoder as
  for any program.
- ``K0 = 0x3DA5E25C``: the CRC-32 (zlib) of 2,076 zero bytes. CRC-32 is affine over a fixed
  length: for sectors ``x_1 .. x_n`` of equal length,
  ``crc(x_1 ^ .. ^ x_n) = crc(x_1) ^ .. ^ crc(x_n) ^ (n even ? K0 : 0)``.
- "Staging order": the order in which the queue manager hands program staging jobs to the DMA
  (``qm_h2s``), which is its tag allocation order; within one submission ring it is submission
  order.

Function
--------

Stripe context
  ``XOR_CTX`` contexts, each one page of information parts: ``CWP`` sectors of 2,080 bytes, sector
  ``i`` of a context corresponding to codeword ``i`` of a page. A context has a member count
  (0 to 31), a *broken* flag, and per sector an *empty* flag (the sector holds no data and reads
  as zero). A context is *free* when its count is 0, it is not broken, every sector is empty and
  no program of it holds a DMA job record. After reset every context is free.

Member program
  A program descriptor (opcode 02h) with XOR mode 1 and stripe context ``c``. It is an ordinary
  program in every respect (host data, CRC insertion, encode, scheduling, data-in, status). In
  addition, while the DMA writes each information word of sector ``i`` into its slot, the same
  word (with its CRC-32 already inserted) is XORed into word ``w`` of sector ``i`` of context
  ``c`` (written, when the sector is empty; the sector is no longer empty after its last
  word). The context never stalls the staging stream. When the member's last codeword has been
  staged (encoded in its slot, ``dh_stg`` sent), the context's member count increments
  (saturating at 31; a member that finds the count at 31 marks the context broken instead). A
  member program that fails its staging (an AXI error on its host data, an abort before its last
  codeword is staged) is not counted and marks the context broken, whether or not any of its
  words had reached the context. Whatever happens to the member after it is staged (program
  fail, time-out, abort while queued at the scheduler) does not change the context: its data
  is part of the stripe's parity.

Parity program
  A program descriptor with XOR mode 2, stripe context ``c`` and expected member count ``N``
  (1 to 31). Its host addresses (words 4-7) are not read (they are validated as for any
  program). Once its job reaches the DMA, it waits until every member program of context ``c``
  that precedes it in staging order has been staged or has failed staging; member programs of
  ``c`` that follow it in staging order wait in the DMA until the parity has read the context
  out, and belong to the next stripe of ``c``. Then:

  - if the context is broken or its count differs from ``N``: the program completes with status
    STRIPE_INCOMPLETE (0Dh), nothing is sent to the die, its slots are freed, the command is
    logged (section "Error log"), the context is cleared (count 0, not broken, every sector
    empty) and is free;
  - otherwise the DMA stages the context's content instead of host data: for each sector ``i``
    the 2,076 bytes of data and metadata of sector ``i`` of the context, with the CRC-32 of
    those bytes recomputed and inserted at bytes 2,076 .. 2,079 (the CRC bytes the context holds
    are not used). Each sector becomes empty as it is read out. When the last sector has been
    read, the context's count is cleared: the context is free for the next stripe once the
    program is staged. The encoder adds parity and the page is programmed to the parity
    program's die like any program, and completes with the program's status.

  So the parity page's sector ``i`` is, byte for byte over bytes 0 .. 2,075, the XOR of sector
  ``i`` of every counted member, and its CRC field is the CRC-32 of those bytes.

Rebuild read
  A read descriptor (opcode 01h) with XOR mode 3, list length ``L`` (1 to 31) in the member-count
  field and the member-list address in words 10-11. Words 1 (die and row: the page being
  rebuilt, whose die is not read), 2 (``cw_start``, ``cw_count``; the code field is checked as for
  a read but not used), 4-7 (host addresses) are those of a read. The list names every other page
  of the stripe (the surviving members and the parity page, in any order), ``L`` entries of 8
  bytes (section "Member list"). The engine:

  1. fetches the ``L`` entries; an AXI error on the fetch completes the rebuild with
     HOST_RD_ERR (member index FFh); an invalid entry (section "Member list") completes it with
     INVALID and the index of the lowest invalid entry; in both cases nothing is read;
  2. issues one internal read per entry: codewords ``cw_start .. cw_start + cw_count - 1`` of the
     entry's die and row, with the entry's code, in the scheduling class of the rebuild's ring,
     through the die scheduler (same-block order, read priority, suspend, cache chaining and
     multi-plane pairing as for a descriptor read of that class, under the rebuild's word 0
     flags) and the whole recovery ladder of the recovery controller; up to ``RB_PAR`` member
     reads are in flight at once (8 at enterprise-8ch, 2 at boot-2ch), issued in list order as
     earlier ones end, each holding a tag of the tag table (section "Tags of member reads");
  3. XORs the corrected information part (bytes 0 .. 2,079) of each member codeword into the
     rebuild context at that codeword's offset as the recovery controller releases it (in any
     order), then frees its slot;
  4. once every member read has ended: if any member failed (a codeword uncorrectable after the
     whole ladder or with a CRC mismatch after a zero syndrome, a time-out, an offline die), the
     rebuild completes UNCORR (08h) with the index of the lowest failing entry in completion
     word 3 ``[23:16]``, every requested codeword in the failed mask, and no data written to the
     host; otherwise each rebuilt sector gets its CRC field corrected by ``K0`` when ``L`` is
     even (so it equals the CRC-32 of the rebuilt bytes 0 .. 2,075 when every member was
     consistent) and goes to host memory exactly as a read's sector (data at ``daddr + 2048 j``,
     the 32-byte record at ``maddr + 32 j`` for the command's ``j``-th codeword), with the DMA's
     CRC check;
  5. completes REBUILT (0Eh), member index FFh, when every sector reached the host with its CRC
     matching; a CRC mismatch of a rebuilt sector completes it UNCORR with member index FFh and
     that codeword in the failed mask (the data is in host memory, as for a read); an AXI error
     writing to the host completes it HOST_WR_ERR.

  Completion word 1 of a rebuild is the decode summary over every member codeword (most
  iterations, highest tier, most retry steps, the CRC flag, the sum of flips), as a read's is
  over its codewords. Rebuild reads are processed one at a time, in tag allocation order; a
  later one waits with its tag until the earlier one has completed.

Member list
-----------

``L`` entries of 8 bytes at the list address, entry ``m`` at ``+ 8 m``, little-endian 32-bit
words; the list address is 256-byte aligned (a list never crosses a 4 KiB boundary).

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - ``[19:0]`` row ``{block[11:0], page[7:0]}``, ``[31:24]`` die (global index)
     - the page of this member; plane = ``block[0]``
   * - 1
     - ``[1:0]`` code
     - the code the member was programmed with
   * - 0, 1
     - word 0 ``[23:20]``, word 1 ``[31:2]``
     - reserved, zero

An entry is invalid when its die is not below ``NUM_CH * DIES_PER_CH``, its code is not below
``NUM_CODES`` or not loaded, or a reserved field is nonzero. Entries may name dies in any order
and need not differ from the rebuild's own die (firmware's choice; a stripe has one page per
die).

Descriptor and completion fields
--------------------------------

Word 8 (the Interfaces page, "Descriptor"): ``[1:0]`` XOR mode (``XMODE_NONE`` 0,
``XMODE_MEMBER`` 1, ``XMODE_PARITY`` 2, ``XMODE_REBUILD`` 3), ``[7:4]`` stripe context,
``[12:8]`` expected member count (parity) or list length (rebuild). Words 10-11: the member-list
address (rebuild only).

A descriptor is invalid (status INVALID 01h, nothing sent to NAND, in addition to the rules of
the Interfaces page) when:

- the XOR mode is nonzero and XOR_CTRL ``xor_en`` is 0;
- XOR mode 1 or 2 with an opcode other than program, or mode 3 with an opcode other than read;
- mode 1 or 2 with a context not below ``XOR_CTX``;
- mode 1 with a nonzero count field; mode 2 or 3 with a count of 0;
- mode 3 with a nonzero context field;
- mode 3 with a list address not 256-byte aligned or with bits set above ``AXI_AW``; a mode
  other than 3 with a nonzero list address;
- word 8 bits ``[3:2]``, ``[15:13]`` or ``[31:17]`` nonzero, or bit ``[16]`` on any opcode other
  than the read-level sweep (the Read-level tracking page); word 8 nonzero with mode 0 on any
  opcode other than the sweep.

Completion word 3 ``[23:16]``: rebuild reads only, the member index as above (FFh when no member
failed); 00h for every other command. Status STRIPE_INCOMPLETE (0Dh) is a failure (it ranks
between HOST_WR_ERR and UNCORR in the precedence of the Interfaces page; ABORTED wins over it);
status REBUILT (0Eh) is a success: it is not logged and it does not count as a failed command.

Ordering and flow control
-------------------------

- Accumulate: the DMA's host-to-slot write stage hands each information word it writes (``dh_wr``
  handshake) to the context store in the same cycle, as a pulse. The store accepts one word per
  cycle, always. Words of one sector arrive in order (0 .. IW - 1) and the DMA finishes a
  sector before it starts another (its two job records issue their bursts one record after the
  other, and one AXI ID returns them in order); a sector cut short is always one of a failed
  member.
- Parity readout: the parity program's job record issues one context read per sector in place of
  the AXI bursts, through the same burst descriptor FIFO, so the DMA's R stage takes the sector's
  ``IW`` words from the context store where it would take R beats, and the CRC-32 insertion,
  the write to the slot and the encoder run unchanged.
- Wait of a parity program: in the DMA, a parity job record does not start (does not read the
  context, does not compare the count) while the other job record holds an unsettled member
  program of the same context that precedes it in staging order; a member job record does not
  issue its bursts while the other record holds a parity program of the same context that
  precedes it and has not yet read the context out. Members of the context further back in
  staging order are behind the parity in the queue manager's staging queue. The wait holds the
  DMA's host-to-slot path for that job only; the other job record goes on.
- A parity program waits for members, never for a die: member programs need not have been
  programmed, only staged.
- Rebuild: member reads compete with host reads for dies, slots and decoders like reads of the
  rebuild's ring class; they reserve their slots at data-out like any read, so a rebuild never
  holds a die waiting for buffer space. The rebuild context is separate from the stripe contexts.

Tags of member reads
--------------------

A member read holds a tag of the tag table from its issue until its last codeword has been
XORed or its failure reported. Member reads count for the engine, not for a ring: the engine
has a reserve of one tag while a rebuild read is in the queue manager's intake, the engine or
its job register, which the rings may not take while no member read holds a tag (a rebuild
read that brings it in is taken only with that tag free as well); the first member read in
flight takes any free tag, and further ones only tags that no ring's reserve withholds (the
Queue manager page, "Tag allocation and decode"). So a rebuild never deadlocks on tags for
any SQ_ARB setting whose reserves add up to less than ``NUM_TAGS``: the rebuild reads wait with
their tags, but the engine's next member read never waits for one, and each member read ends
without another tag. A member read writes no completion entry and no error-log record of its
own, and its codewords count in the per-die error counters and the decode-tier counters like a
read's.
Aborting the rebuild's command id aborts every member read in flight.

Abort and reset
---------------

- Abort of a member program before its last codeword is staged: the DMA frees its slots and
  reports the staging failure (the DMA page), the context is marked broken, and the command
  completes once, ABORTED. After it is staged: as any program (the DMA ignores the abort), the
  context keeps it counted.
- Abort of a parity program: before it has read its context out (waiting, or reading): the
  context is cleared and free (the stripe is lost; firmware re-stages the members), the slots
  are freed and the command completes once, ABORTED; a member that precedes it in staging order
  and is staged after the abort is not counted; the context stays free. After the readout: as
  any program.
- Abort of a rebuild read: no more member reads are issued; queued member reads are removed by
  the scheduler, those in decoders are dropped at their next boundary, the slots are freed; the
  list fetch and host writes stop at burst boundaries; once every piece has drained, the
  rebuild context is free and the command completes once, ABORTED, member index FFh.
- Reset (``rst_n``) under traffic: every context is free after reset (count 0, not broken, every
  sector empty: the empty flags are reset flops, so no clearing pass over the RAM is needed), and
  the rebuild engine is idle.

Registers
---------

Block 0x0D00 .. 0x0DFF (the Registers page, "Blocks of the next release's units"). Offsets of
the block not listed answer with ``pslverr``.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0xD00
     - XOR_CTRL
     - RW
     - ``[0]`` ``xor_en`` (0): descriptors with a nonzero XOR mode are accepted
   * - 0xD04
     - XOR_INFO
     - RO
     - ``[3:0]`` ``XOR_CTX``; ``[8]`` ``sts_xor_rb_busy``: a rebuild read is in the engine
   * - 0xD10 + 4c
     - XOR_CTX_STATE[c]
     - RO
     - context ``c`` (``c`` = 0 .. 15; zero for ``c`` not below ``XOR_CTX``): ``[1:0]`` state (0
       free, 1 accumulating: not free and no parity program holds it, 2 parity: a parity
       program's job record holds it, waiting or reading out), ``[2]`` broken, ``[12:8]`` member
       count, ``[17:16]`` member programs of the context holding a DMA job record (0 to 2)
   * - 0xD50
     - XOR_ERR_CNT
     - RO
     - ``[15:0]`` parity programs completed STRIPE_INCOMPLETE, ``[31:16]`` member programs that
       failed their staging (each saturating)
   * - 0xD54
     - XOR_REB_CNT
     - RO
     - ``[15:0]`` rebuild reads completed REBUILT, ``[31:16]`` rebuild reads completed with any
       other status (each saturating)

PERF_CTRL ``perf_clear`` clears XOR_ERR_CNT and XOR_REB_CNT. The XOR_ERR_CNT counts are taken in
the DMA when the event happens (the parity's count compare, the member's failure report), so a
failure that is then also aborted is still counted.

Error log
---------

A parity program completed STRIPE_INCOMPLETE and a rebuild read completed with a failure are
logged like any failed command (the Registers page, "Error log"). Record bits ``[95:88]``: the
failing member index of a rebuild read (FFh when none), 00h for every other command. The
record's die and row are the descriptor's; its decode history of a rebuild is the merged one of
completion word 1.

Software
--------

``sw/bnf_regs.h`` defines the block's offsets and fields (``BNF_XOR_*``) and the list entry
layout; ``sw/bnf_drv.h`` adds:

- ``bnf_xor_enable(dev, on)``: sets XOR_CTRL ``xor_en``.
- ``bnf_desc_xor_member(desc, ctx)``, ``bnf_desc_xor_parity(desc, ctx, members)``: mark a
  program descriptor (built by ``bnf_desc_program``) as a stripe member or as the parity page.
- ``bnf_desc_xor_rebuild(desc, list_pa, n)``: mark a read descriptor (built by
  ``bnf_desc_read``) as a rebuild from the ``n``-entry list at bus address ``list_pa``.
- ``bnf_xor_list_entry(entry, die, row, code)``: fill one 8-byte member-list entry.
- ``bnf_xor_ctx_state(dev, ctx)``: read XOR_CTX_STATE.

Units and interfaces
--------------------

::

   qm --qm_h2s (+ xmode, xctx, xcnt)--> bnf_dma_h2s --dh_xa (pulse: word to accumulate)-----+
                                           |  ^                                              |
                                           |  +--xr_dat (context words, valid/ready)--+      v
                                           +--dh_xr_req (sector readout)------------> bnf_xor_store
                                           +--dh_xe (pulses: member staged, member failed,  (banked
                                           |   parity start/clear)--> bnf_xor_state  -->  RAM)
                                           +<-- xs_count, xs_broken (levels, per context)
   bnf_xor_rb (rebuild engine): qm rebuild job, list fetch (AXI), member reads (qm tags, sched),
      rc_s2h of member tags --> rebuild context --> host writes (bnf_dma_s2h path)

``bnf_xor``
  The unit's top for stripes: ``bnf_xor_store`` and ``bnf_xor_state``. The rebuild engine
  ``bnf_xor_rb`` is a second instance of the unit in ``bnf_top``, beside ``bnf_xor``: it shares
  nothing with the stripe contexts, and its ports face the queue manager and the DMA's
  slot-to-host half.

``bnf_xor_store``: context store
  ``XOR_CTX * 8 * IW`` words of ``W`` bits in two banks of one-port SRAM (``bnf_ram_1p``); word
  ``w`` of sector ``i`` of context ``c`` is in bank ``w mod 2`` at bank address
  ``(c * 8 * IW + i * IW + w) / 2`` (``IW`` is even; the multiplies by constants are shifts and
  adds). Accumulate pipeline: the pulse at cycle ``t`` reads the word from its bank at ``t``
  (no read when the sector is empty), and at ``t + 1`` writes ``data ^ rdata`` (or ``data``)
  back to the same bank. Consecutive words of a sector alternate banks, and a sector ends at an
  odd word, so the write at ``t + 1`` never meets the next pulse's read in one bank, and one word
  per cycle is sustained with one access per bank per cycle. The only collision (a sector cut
  short at an even word followed at once by a new sector) gives the bank to the read and drops
  the write, and marks the write's context broken (it is a failed member's in any case).
  Readout: requests of one sector each, in order; the store reads the sector's words in order
  into a 4-entry output FIFO, a word only in a cycle where its bank has no accumulate access,
  and returns zeros for an empty sector; the sector is marked empty when its request is
  accepted. The store holds the empty flags (``8 * XOR_CTX`` flops, reset to empty): a sector
  turns non-empty with its last accumulated word, empty on its readout request or a clear of
  its context (``xc_*``; two clears in one cycle reach it one cycle apart).

``bnf_xor_state``: per-context state
  Count and broken flag per context, updated from the DMA's events (and a dropped write of the
  store, which breaks its context); levels ``xs_count``, ``xs_broken`` to the DMA and
  ``sts_xor_ctx_state`` to the register file, built from these, the store's empty flags and the
  DMA's job-record levels; the XOR_ERR_CNT counts.

``bnf_xor_rb``: rebuild engine
  One rebuild read at a time, with one more waiting in a job register. States: IDLE, FETCH (the
  member list), CHECK (the fetch result), MEMB (member reads), SD (the rebuild's array result to
  the piece tracker), FRPT (the codeword reports of a failed rebuild), OUT (rebuilt sectors
  through the DMA and their reports), CPL (until the completion entry issues).

  - List fetch: ``L`` beats at 64 bits, ``(L + 1) / 2`` at 128 bits, in bursts of at most 16
    beats with AXI ID 6 (``AXID_XOR_LIST``, one of the DMA read IDs that the DMA does not use),
    on the DMA's host-read requester of the AXI master (``bnf_xor_rb_ar``: the list fetch takes
    the port only while the DMA presents no AR and keeps it until its AR is accepted; R beats of
    ID 6 go to the engine). The entries go to flops (31 x 30 bits); each is checked as it
    arrives, the first invalid one giving the index. An aborted rebuild issues no further burst
    and waits for the bursts it has issued.
  - Member reads: while fewer than ``RB_PAR`` are in flight and entries remain, the engine
    offers the next entry to the queue manager's intake (``mr_*``), which grants it ahead of the
    rings under the rule of section "Tags of member reads", takes a tag from the free list,
    writes the tag table (a read with the entry's die, row and code, the rebuild's ``cw_start``,
    ``cw_count``, ring and word 0 flags, command id FFFFh) and sends it through the dispatch to
    the die scheduler. The engine holds ``RB_PAR`` member records (tag, list index) and a
    member-tag vector (``xr_member_vec``, ``NUM_TAGS`` flops).
  - Member codewords: the recovery controller releases them to the DMA as any read's
    (``rc_s2h``); the DMA's slot-to-host half sees the member tag, reads the information words
    from the slot as for a host write, checks the CRC-32, but sends no AW and hands each word to
    the rebuild context (``da_*``, a pulse per word) instead of W; then it frees the slot and
    reports ``ds_done`` (OK or UNCORR) to the recovery controller, which reports the codeword to
    the piece tracker.
  - Member completions: the piece tracker completes a member tag as any read; the completion
    writer writes no entry and no log record for it, frees its tag and hands its status and word
    1 to the engine (``mc_*``). A status other than OK fails the member; the engine keeps the
    lowest failing index and merges the members' word 1 into the rebuild's decode summary.
  - Rebuild context (``bnf_xor_rb_ctx``): ``8 x IW`` words of ``W`` bits in two banks of
    one-port SRAM (``bnf_ram_1p``), word ``w`` of sector ``i`` in bank ``w mod 2`` at
    ``i * IW / 2 + w / 2``, the accumulate pipeline of the context store (read at ``t``,
    write at ``t + 1``) with per-sector empty flags (8 flops, set at the start of every
    rebuild, so nothing clears the RAM). Readout: one request (sector, first word, words - 1) at
    a time into a 4-entry FIFO, zeros for an empty sector, the CRC field of word ``IW - 1``
    XORed with ``K0`` when ``L`` is even.
  - Rebuilt sectors: the engine releases sector ``j`` to the DMA (``xo_*``, ahead of the
    recovery controller's releases) with the rebuild tag and codeword ``cw_start + j``; the DMA
    looks up the rebuild's host addresses, issues its bursts as for any sector, takes the words
    from the rebuild context instead of the buffer, checks the CRC-32 and reports to the engine
    (``xo_done``) instead of the recovery controller, freeing no slot.
  - Reports of the rebuild tag to the piece tracker, ahead of the scheduler's ``sd_done`` and the
    recovery controller's ``rc_cw`` (``xd_*``, ``xc_*``): a failed fetch (HOST_RD_ERR), an
    invalid entry (INVALID) or an abort before the member reads end (ABORTED) is one array
    result with that status (word 1 zero; every codeword in the failed mask, none for INVALID,
    as for an invalid descriptor); otherwise an array result OK
    and one codeword report per requested codeword, the first carrying the members' decode
    summary and the others none (tier TIER_NONE): UNCORR for each after a failed member, the
    DMA's result (OK, UNCORR on a CRC mismatch, HOST_WR_ERR, ABORTED) for each rebuilt sector.
    These reports count on no die (the members' own reports count on theirs). The completion
    writer turns OK into REBUILT for the rebuild tag, writes the engine's member index
    (``xr_midx``; FFh for ABORTED) into word 3 and the log record, and tells the engine when the
    entry issues (``rc_taken``), which counts XOR_REB_CNT and ends the rebuild.
  - Abort: the rebuild's mark (command id compare; member tags are left out of that compare)
    stops new member reads; the engine aborts every open member tag by tag through the abort
    unit (``xa_*``, entering its second stage in a cycle without a command-id request there),
    which marks and broadcasts it as any abort, so the scheduler, the recovery controller and the
    DMA drop the member's work and report it ABORTED.
  - Reset: every flop of the engine is reset or written before use; the job register, the member
    records and vector, the empty flags and the state machine reset to idle.

Interfaces (prefix ``dh`` the DMA host-to-slot half, ``xs`` the XOR unit):

``qm_h2s_*`` additions
  ``xmode[1:0]``, ``xctx[3:0]``, ``xcnt[4:0]``: the descriptor's word 8 fields (zero for a
  program without a stripe).

DMA to context store: accumulate (``dh_xa_*``, pulse)
  ``dh_xa_valid``, ``dh_xa_ctx[3:0]``, ``dh_xa_sec[2:0]``, ``dh_xa_word[WORD_W-1:0]``,
  ``dh_xa_data[W-1:0]``: the word written to a member's slot in this cycle.

DMA to context store: readout (``dh_xr_req_*`` valid/ready, ``xs_xr_*`` valid/ready)
  Request ``dh_xr_req_valid``, ``dh_xr_req_ready``, ``dh_xr_req_ctx``, ``dh_xr_req_sec``: one
  sector; data ``xs_xr_valid``, ``xs_xr_ready``, ``xs_xr_data[W-1:0]``, ``xs_xr_last`` (on word
  ``IW - 1``), in request order.

DMA to context state: events (``dh_xe_*``, pulses, each with its context)
  ``dh_xe_staged`` (a member's last codeword staged), ``dh_xe_mfail`` (a member's staging
  failure report), ``dh_xe_clear[1:0]`` with ``dh_xe_clear_ctx[7:0]`` (one per job record: a
  parity program cleared its context, when its last context read is accepted, or as it fails
  on STRIPE_INCOMPLETE or an abort before that), ``dh_xe_sinc`` (a parity program found the
  stripe incomplete).

DMA to context state: job records (levels)
  ``dh_xrec_live[1:0]``, ``dh_xrec_mode[3:0]``, ``dh_xrec_ctx[7:0]``: per record, held, XOR
  mode and context (for XOR_CTX_STATE).

Context state to DMA (levels)
  ``xs_count[XOR_CTX*5-1:0]``, ``xs_broken[XOR_CTX-1:0]``.

DMA to die scheduler: staging report addition
  ``dh_stg_sinc``: with ``dh_stg_err``, the failure is STRIPE_INCOMPLETE (the scheduler completes
  the program with 0Dh instead of HOST_RD_ERR).

Latency and throughput
----------------------

- Member programs: the accumulate adds nothing to the staging path (no stall, no extra stage
  before the slot write); the program throughput of the requirements is unchanged. Target:
  with every program a stripe member, the PHY data-busy figure of sequential multi-plane
  programs drops by no more than one point against the same run without stripes (a
  ``MEASURE`` line of the test plan's XOR tests).
- Parity program: the readout delivers one word per cycle once started, so a parity sector is
  staged as fast as a host sector with zero AXI latency (``IW`` cycles plus the encode).
- Rebuild: target, a rebuild of one 4 KiB read (two codewords) from a stripe of 8 members on 8
  idle dies completes within ``2 x (tR + one page of data-out) + 2,000`` core cycles of its
  fetch. Budget: the list fetch (one AXI read), eight member reads in parallel over the dies
  (one tR and one data-out each, the data-outs of two dies of one channel in sequence), the XOR
  at one word per cycle as each codeword is released, then two sectors to the host.

Checks
------

``bnf_xor_store_chk``: the readout handshakes held stable until taken, the output FIFO never
overflows, a readout word only after its request and ``xr_last`` on every ``IW``-th, no context
not below ``XOR_CTX``, no two accesses of one bank in a cycle, accumulate words of a sector in
order. ``bnf_xor_state_chk``: no ``dh_xe_staged`` or ``dh_xe_mfail`` for a context without a
member record, a count that only grows by one per staged member or clears.
``bnf_xor_rb_chk``: at most ``RB_PAR`` member reads in flight and the member-tag vector equal
to the member records, a member completion only for a member tag, every member tag returned
before the engine is idle, one completion entry per rebuild, a job only into a free job
register, a member request taken only while offered, the reports and rebuilt-sector releases
held until taken, no unknown control output.
``bnf_dma_h2s_xor_chk`` (the DMA's stripe side): ``dh_xr_req`` held until taken and only from a
parity record past its count check with no older unsettled member of its context in the other
record, no member word accumulated before an older parity of its context has cleared it, the
STRIPE_INCOMPLETE mark only with ``err``.

Verification
------------

A unit testbench (``dv/unit/xor``, ``make test-xor``) drives the store with random member
streams (back-to-back and with gaps, sectors cut short), readouts interleaved with accumulation,
and resets, against its own XOR model of the contexts. The top-level tests of the test plan
(``xor_stripe``, ``xor_double_fail``, ``xor_incomplete``, ``xor_abort``, ``xor_mix``,
``xor_reset``, ``xor_reset_decode``, ``xor_rebuild_tags``, ``xor_rebuild_reserve``,
``xor_rebuild_latency``, ``xor_prog_throughput``) take their expected parity pages, rebuilt data
and statuses from the reference model, which follows this page.

Not implemented
---------------

(Kept current with the RTL.) In RTL: the context store and state, member accumulate, member
counting, the parity program's wait, count check and readout with the CRC-32 recomputed,
STRIPE_INCOMPLETE (scheduler status, error log through the queue manager's failed-command
record), the abort and reset behaviour of member and parity programs, the rebuild engine
``bnf_xor_rb`` (list fetch, entry checks, member reads and their tags, the rebuild context, the
rebuilt sectors through the DMA with the K0 correction and the CRC check, REBUILT, UNCORR with
the failing member index, HOST_RD_ERR, INVALID, HOST_WR_ERR, the abort and reset of a rebuild),
the descriptor checks of word 8 and words 10-11 (modes 0 to 3), XOR_CTRL, XOR_INFO (with
``[8]``), XOR_CTX_STATE, XOR_ERR_CNT, XOR_REB_CNT, completion word 3 ``[23:16]`` and error-log
bits ``[95:88]``, the software calls; all of it wired into ``bnf_top`` at both configurations.
Not yet in RTL, and weaknesses of what is:

- Rebuild reads are processed one at a time with one more in the engine's job register; while
  that register is full, a ring whose oldest descriptor is a further rebuild read is not
  granted, so the descriptors behind it on that ring wait (the other rings go on).
- Member completions go through the completion writer (which writes no entry for them): while
  the completion ring is full, they wait behind the entry that waits for ring space, and the
  rebuild waits with them.
- ``bnf_xor_rb`` has no unit testbench: it runs in the top-level tests (the test plan's XOR
  entries) with its bound checker. The XOR units, the rebuild engine included, meet setup at
  500 MHz before placement in both configurations (``make synth``; Integration page); they are
  not laid out.
- A rebuild's completion word 1 ``[13]`` (corrected by BCH) and its error-log bit ``[87]`` are
  not taken from its members (the engine's reports of the rebuild tag carry no BCH flag).
