DMA (bnf_dma)
=============

``bnf_dma`` moves sectors between host memory and codeword buffer slots. Host-to-slot
(``bnf_dma_h2s``) stages program data, inserts the CRC-32 and starts the encoder; slot-to-host
(``bnf_dma_s2h``) checks the CRC-32 of each corrected sector and writes it to the host. The two
halves share the abort broadcast and the tag-table lookup port, which ``bnf_dma`` gives to the
slot-to-host half in the cycle after it accepts a sector and to the host-to-slot half otherwise.
Formats: "LDPC codec: formats and algorithms", section "Sector and codeword"; ports:
"Interfaces", section "Unit-to-unit interfaces".

Host to slot (bnf_dma_h2s)
--------------------------

Ports: job ``qm_h2s_*``; buffer agent ``dh`` (``wr``, ``alloc``/``agnt``, ``free``); AXI read
requester ``dh_ar_*``/``dh_r_*``; encoder ``enc_job_*``/``enc_done_*``; report ``dh_stg_*``;
abort ``qm_abort_*``; tag-table lookup ``dh_tt_*`` (the abort mark, through the lookup port that
``bnf_dma`` shares with the slot-to-host half).

::

   qm_h2s --> job records (2) --> alloc (write pool, cw_cnt slots) --> slot list per job
                    |
                    +--> AR generator --(dh_ar, ID 5)--> AXI
                    |        \--> burst descriptor FIFO (16) + outstanding credits (16)
                    |
   AXI dh_r --> R stage: descriptor -> slot/word, CRC-32 (bnf_crc32) --> write stage
                                                         (CRC merged) --> dh_wr
                    last word of a sector written --> encoder job FIFO (4) --> enc_job
   enc_done --> outstanding-encode table (4, match by slot) --> dh_stg register --> dh_stg

The encoder job FIFO, the job register, the outstanding-encode table and the ``dh_stg`` report
register are the module ``bnf_dma_h2s_enc``; the job records, the allocation, the AR generator,
the R and write stages and the slot release of failed jobs stay in ``bnf_dma_h2s``.

- Job records: two, filled in tag order from ``qm_h2s`` (``qm_h2s_ready`` while a record is
  free). Each holds tag, addresses, ``cw_cnt``, code, the slot list, and counters: slots granted,
  sectors whose reads are issued, bursts in flight, sectors at the encoder, sectors staged.
- Allocation: the oldest record without slots requests ``cw_cnt`` slots from the write pool at once
  (all or none, "Buffer manager", section "Slot credits") and stores the granted slots in order
  (sector ``i`` in ``slot[i]``).
- AR generator: the oldest record with all slots and unissued sectors. Data of sector ``i`` is
  at ``daddr + 2048 i`` and records at ``maddr + 32 i``, so one running data address and one
  running metadata address per job. Per sector: data bursts of ``min(16, beats left in the
  sector, beats to the next 4 KiB boundary)`` beats, then one metadata burst of
  ``32 / (W/8)`` beats (a 32-byte aligned record never crosses 4 KiB). The burst length is
  computed from registered state, so the AR payload is stable while valid.
- IDs: every read uses ID 5 (``AXID_DMA_RD0``). One ID keeps the R data of all bursts in AR
  order, so one CRC engine and one descriptor FIFO suffice, while up to 16 bursts are in flight
  (a credit counter; the AXI master may bound them lower). IDs 6-10 of the range stay unused.
- R stage: the head of the burst descriptor FIFO gives (record, sector, first word); the beat
  goes to word ``first + beat`` of ``slot[sector]``. The CRC engine absorbs every beat of a
  sector from word 0 (``init`` there) up to byte 2,075: all bytes of a beat except in the last
  information word (``INFO_WORDS - 1``), which contributes ``2076 mod (W/8)`` bytes (12 at 128
  bits, 4 at 64 bits). The beat is registered into the write stage; the CRC output is final one
  cycle after its last absorption, which is when the last word sits in the write stage, so the
  CRC replaces bytes 2,076 .. 2,079 of that word there. ``dh_r_ready`` is high while the write
  stage is empty or draining.
- Outer BCH parity (module ``bnf_dma_h2s_bch``, the Outer BCH code page, "Write path"): the
  BCH encoder sees every word written, with the strength ``t`` of the record's code (from
  ``cfg_bch_t``, taken when the record is filled). For a code with ``t > 0`` the CRC word no
  longer ends the sector: the parity write stage writes the BCH parity word (slot word
  ``2080 / (W/8)``) and the zero padding words up to word ``2096 / (W/8) - 1`` before the write
  stage's next word (those writes take the buffer port first), and the last of them ends the
  sector. Sectors of ``t = 0`` codes are staged exactly as before.
- Encoder: when a sector's last information word is written (``dh_wr`` handshake; for a
  BCH-enabled code the last parity or padding word), the sector goes into a 4-entry encoder job
  FIFO (the write stage holds the last word until that FIFO has
  room). ``enc_job`` carries slot, code and tag; the buffer's barrier makes the encoder's reads
  see every word written. Up to 4 encoder jobs are outstanding; ``enc_done`` is matched by slot
  in a 4-entry table (no ordering assumed of the encoder), which gives the record and sector.
- Report: ``dh_stg`` (tag, cw = sector, slot, err = 0) from a register; ``enc_done_ready`` while
  that register is empty or draining.

Errors and abort (host to slot)
  An R beat with SLVERR or DECERR marks its record failed; a ``qm_abort`` pulse for the tag of a
  record that has not yet staged every sector marks it aborted. A job can also be aborted while it
  still waits in the queue manager's staging queue, before any record holds it: its pulse then
  matches nothing. So every record, once filled, looks up its tag's abort mark in the tag table
  (``dh_tt_req``/``dh_tt_tag``, answered by ``qm_tt_aborted`` one cycle after ``dh_tt_gnt``). The
  mark is set in the cycle of the pulse and cleared only when the tag is allocated again, which
  cannot happen before this job's staging has settled; pulses from the fill cycle on are matched
  by tag. The lookup port belongs to the slot-to-host half in the one cycle after it accepts a
  sector (its capture cycle is fixed) and to the host-to-slot half otherwise, so the lookup waits
  at most two cycles, long before the record can have staged a sector. A set mark fails the
  record like a pulse. Either way the AR generator
  issues no more bursts for it, R beats of its bursts in flight are drained and discarded (never
  written), encoder jobs still in the FIFO are dropped, and encoder jobs already started are
  waited for (their ``enc_done`` gives no report). When no burst and no encode of the record is
  left, its granted slots are freed one per cycle on ``dh_free``, then one ``dh_stg`` with
  ``err = 1`` reports the tag, and the record is released. A record aborted before its
  allocation still allocates (a valid request is never withdrawn) and frees at once. An abort
  after the last ``dh_stg`` is ignored: the scheduler owns the staged slots then.

Stripe members and parity programs (host to slot)
  The job carries the descriptor's XOR mode, context and count (``qm_h2s_xmode``, ``xctx``,
  ``xcnt``); the behaviour is the Cross-die XOR parity page's, section "Ordering and flow
  control". Member record: every ``dh_wr`` write of its information words also drives the
  accumulate pulse ``dh_xa_*`` in the same cycle (no ready, no stall); its last ``dh_stg`` sends
  ``dh_xe_staged``, its error report ``dh_xe_mfail``. Each record notes at its fill whether the
  other record holds an older job. Parity record: after its slots are granted, it waits while the
  other record is an older member of the same context that has not settled (state not empty);
  then it compares ``xs_count`` with ``xcnt`` and reads ``xs_broken``: on a mismatch it fails
  like an errored record (slots freed, one ``dh_stg`` with ``err = 1`` and ``sinc = 1``) and
  pulses ``dh_xe_sinc`` and ``dh_xe_clear``; otherwise its AR generator issues, per sector, one
  context read (``dh_xr_req``, sector ``i``, ``IW`` words) instead of the data and metadata
  bursts, pushing a burst descriptor marked "context" into the same FIFO. The R stage takes the
  words of a context descriptor from ``xs_xr_*`` instead of ``dh_r_*`` (never both in a cycle:
  the head descriptor names the source), so the CRC-32 of bytes 0 .. 2,075 is recomputed and
  inserted as for host data. ``dh_xe_clear`` goes out when its last context read is accepted,
  or when it fails (abort) before that. A younger member record of the same context issues no
  burst until that clear. An abort of a parity record drains the words of its context reads in
  flight like R beats of a failed record.

Throughput: one beat per cycle on R (write stage and CRC in one cycle each); the running
addresses need one 48-bit add per burst. With 16 bursts (256 beats, 4 KiB) in flight the
staging rate covers an AXI read latency of 640 cycles at the 3.2 GB/s that eight channels of
programs need (6.4 B per cycle). Measured by the smoke test (AXI read latency 3 cycles, no
backpressure): four sectors staged, encoded and reported in 751 cycles at enterprise-8ch
(11.1 B per cycle, 5.5 GB/s at 500 MHz) and in 1,458 cycles at boot-2ch (5.7 B per cycle); the
encoder in that test is a model that takes one job at a time, reads the information words and
writes parity words through the buffer.

Slot to host (bnf_dma_s2h)
--------------------------

Ports: sector release ``rc_s2h_*``; tag-table lookup ``ds_tt_tag`` / ``qm_tt_*``; buffer agent
``ds`` (``rreq``/``rdat``, ``free``); AXI write requester ``ds_aw_*``/``ds_w_*``/``ds_b_*``;
report ``ds_done_*``; abort ``qm_abort_*``.

::

   rc_s2h --> lookup register (ds_tt_tag; qm_tt_* one cycle later) --> sector context (5)
                                                                          |
        context order FIFO --> burst engine: AW (ID 11 + context) + ds_rreq per burst
                                    |
        ds_rdat --> W stream (wlast = rdat_last) --> ds_w;  CRC-32 over bytes 0..2075
                                                         compared with bytes 2076..2079
        ds_b (by ID) --> context burst counters --> finish: ds_free, then ds_done

The W stream with its burst descriptor FIFO and the CRC check are the module
``bnf_dma_s2h_wstr``, the finish step the module ``bnf_dma_s2h_fin``; the lookup, the contexts,
the burst engine and the B responses stay in ``bnf_dma_s2h``.

- Contexts: five, one per AXI ID 11-15, so each sector in flight has its own ID and its B
  responses are counted per context. A context is taken by a lookup: ``rc_s2h`` is accepted into
  the lookup register when a context is free; ``ds_tt_tag`` shows its tag in the next cycle and
  the ``qm_tt_*`` fields are captured the cycle after (``daddr``, ``maddr``, ``cw_start``,
  ``aborted``). A tag already aborted in the tag table takes no transfer.
- Burst engine, one context at a time in lookup order: the sector's data address
  ``daddr + ((cw - cw_start) << 11)`` and record address ``maddr + ((cw - cw_start) << 5)``
  are formed in its first cycle; then data bursts (at most 16 beats, split at 4 KiB) cover slot
  words ``0 .. 2048/(W/8) - 1`` and one burst of ``32/(W/8)`` beats writes the record, which is
  slot bytes 2,048 .. 2,079 verbatim (28 metadata bytes and the stored CRC). For every burst
  the AW (``awlen``, address, ID) and a buffer read request of the same words are issued
  together. Bursts stop at a burst boundary when the context's tag is aborted.
- W stream: the buffer returns the words in request order with ``last`` on the final word of
  each request, which is the burst's ``wlast``. ``ds_rdat_ready = ds_w_ready``. The W beats of
  an accepted AW depend only on the buffer, never on the AXI side. At most 4 bursts are issued
  ahead of their W beats.
- CRC check: the CRC engine absorbs the W beats of a sector (``init`` at word 0; 12 or 4 bytes
  of the last word); the cycle after the last word its result is compared with the stored CRC,
  captured from bytes 2,076 .. 2,079 of that word. A mismatch marks the context.
- Finish: a context whose bursts are all issued, streamed and answered frees its slot
  (``ds_free``), then reports ``ds_done`` (ctx, status); status by precedence ABORTED (abort
  seen at lookup or during the transfer), HOST_WR_ERR (an SLVERR/DECERR B response), UNCORR
  (CRC mismatch: the data may already be in host memory; the completion's failed-codeword mask
  tells the host), else OK.

Rebuild reads (the Cross-die XOR parity page, "Units and interfaces"):

- A sector of a member read of the XOR rebuild engine (its tag set in ``xr_member_vec`` at the
  lookup) runs as any sector, but its bursts issue no AW: the W stream hands each word to the
  rebuild context (``da_valid``, ``da_sec`` = codeword - ``cw_start``, ``da_word``, ``da_data``;
  one pulse per word, always taken) instead of W, and a burst counts as answered when its last
  word has passed (in place of its B response). The CRC check, the slot free and ``ds_done`` to
  the recovery controller are unchanged.
- A rebuilt sector (``xo_valid``, accepted before ``rc_s2h``, with the rebuild tag, codeword and
  sector index) looks up the rebuild's host addresses and issues its bursts as any sector; its
  read requests go to the rebuild context (``xo_rreq_*``) and the W stream takes the words from
  it (``xo_rdat_*``) in place of the buffer. It holds no slot: the finish step frees nothing and
  reports to the engine (``xo_done``) instead of ``ds_done``.

Result areas of sweeps (bnf_dma_res)
------------------------------------

The result area of a read-level sweep (the Read-level tracking page, "Sweep command") leaves
through the DMA's write port. ``bnf_dma_res`` takes one job at a time from the sweep controller
(``rs_valid``/``rs_ready``, tag, 32 bytes), looks the tag up (the lowest-priority user of the
tag-table lookup, after the slot-to-host and host-to-slot halves; ``qm_tt_daddr`` and
``qm_tt_aborted`` one cycle after its grant), and with a nonzero data address and no abort mark
writes one INCR burst of ``256 / W`` beats with full strobes and ID 10 (``AXID_RLT_RES``; write
IDs 5-10 are otherwise unused) to that address (32-byte aligned, so within 4 KiB); it reports
``rs_done`` (a pulse) after the B response: OK (also with address 0, nothing written), ABORTED
(the mark was set, nothing written) or HOST_WR_ERR (SLVERR or DECERR). The module also merges
its writes with the slot-to-host half's on ``ds_aw``/``ds_w``/``ds_b``. The slot-to-host bursts
pass straight through (a mux with a select from registers, no added cycle). A result burst takes
the port in a cycle without a presented slot-to-host AW (a presented AW is never changed) and
keeps it until its last W beat: no slot-to-host AW is accepted meanwhile, the result AW is
presented once the slot-to-host bursts accepted before it have sent their last W beats (a
count of accepted AWs less last W beats; the AXI master takes a requester's W beats only after
its AW, so the count never goes negative), then its W beats follow. So W follows AW order on
the port. B goes by ID (10 here, every other ID to the slot-to-host half). Not run at the top
level beyond the sweep smoke test; no bound checker of its own (the AXI master's checker sees
the merged port).

Throughput: one W beat per cycle within a sector; the burst engine issues the next sector's
first burst right after the last one of the current sector. Five contexts cover a B latency of
about 5 x 130 beats. Latency of a clean sector: lookup 2 cycles, address 1 cycle, then the
buffer read (4 cycles) and 130 W beats, then the last B response. Measured by the smoke test:
the 130 W beats of a sector stream in 130 consecutive cycles (260 in 260 at boot-2ch), and a
clean sector takes 157 cycles from its bit-flip result to its codeword report at enterprise-8ch
(287 at boot-2ch), AXI write latency 3 cycles.

Checks
------

``bnf_dma_h2s_chk``: handshake stability on every port it drives and on ``qm_h2s``, legal AR
bursts (at most 16 beats, no 4 KiB crossing, ID 5), R data only for an issued burst, the
write-pool allocation, ``dh_stg`` exactly once per sector or once with ``err`` per failed record
(after at most ``cw_cnt - 1`` good ones), the error report for a job whose abort pulse came while
it waited at the queue manager's output, and the lookup request held until granted. The burst
descriptor FIFO and the encoder job FIFO are
``bnf_fifo_sync`` instances whose own checker fails on an overflow or underflow.

``bnf_dma_s2h_chk``: handshake stability, legal AW bursts with IDs 11-15, W beat count
per burst equals ``awlen + 1`` (bursts of member sectors, which have no AW, left out), one
``ds_free`` and one ``ds_done`` per accepted ``rc_s2h``.

``bnf_dma_h2s_bch_chk``: a parity write only for a recorded sector, the recorded sector
written before the next one's CRC word, the encoder's parity taken in the cycle it is offered
(never dropped). ``bnf_dma_h2s_enc_chk``: no push into a full encoder job FIFO, a job loaded only with a free
outstanding entry, each ``enc_done`` matching exactly one outstanding encode, ``enc_job`` and
``dh_stg`` held with their payload until taken. ``bnf_dma_s2h_wstr_chk``: no push into a full
descriptor FIFO, a W beat only with a descriptor and a word of its source (never for a member
sector), a buffer word taken only with its W beat or for a member sector, a held W beat stable, a CRC
mismatch only with its verdict. ``bnf_dma_s2h_fin_chk``: free and report one at a time, each
held until taken, the report right after the free, a step only for a context that asked.

Not implemented
---------------

- An abort does not cut a burst already issued (only at burst boundaries, as specified).
