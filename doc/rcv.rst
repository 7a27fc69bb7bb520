Recovery controller (bnf_rcv)
=============================

``bnf_rcv`` owns every read codeword from the moment its data sits in a slot until its report to
the queue manager: it dispatches the decoders, escalates through the tiers, asks the scheduler
for re-reads, hands corrected sectors to the DMA and reports each codeword once. It keeps one
context per codeword in flight; all codewords progress independently. Modules: ``bnf_rcv``
(top: context table, queues), ``bnf_rcv_evt`` (event pipeline, stages B and C),
``bnf_rcv_evt_sel`` (its stage A, the event selection), ``bnf_rcv_jobs`` (the four
dispatchers with the bit-flip decoder selection and the combiner/min-sum pairing),
``bnf_rcv_disp`` (queue dispatcher, four instances in ``bnf_rcv_jobs``), ``bnf_rcv_rpt`` (report)
and ``bnf_rcv_free`` (the free FIFOs FA, FB and the ``rc_free`` register); each has a bound
checker of its name. The event types are in ``bnf_rcv_defs.vh``.

Interfaces
----------

Per "Interfaces", section "Unit-to-unit interfaces": ``ph_cw_*`` from ``NUM_CH`` PHY adapters
(flattened); ``bf_job_*`` / ``bf_res_*`` for ``NUM_BF`` bit-flip decoders (flattened); ``sc_job_*``;
``ms_job_*`` / ``ms_res_*``; ``rc_rd_*`` to the scheduler; ``sd_rd_drop_*`` from the scheduler (a
re-read it removed without executing, because of an abort, a time-out or an offline die, with
its ``status[7:0]``); ``rc_s2h_*`` / ``ds_done_*`` with the
DMA; ``rc_cw_*`` to the queue manager; ``rc_free_*`` to the buffer; ``qm_abort_*``;
``cfg_retry_steps[3:0]``; event pulses ``rc_ev_tier[3:0]``, ``rc_ev_uncorr``. The decoder
results come through the outer BCH result stages with ``bf_res_bch`` / ``ms_res_bch``, and the
correction engine's result is ``bc_res_*`` (``ctx``, ``ok``, ``ms``; section "Outer BCH step").

Read-level tracking (its own block of the controller): the update on retry success
``rc_rlt_upd_valid``, ``rc_rlt_upd_die``, ``rc_rlt_upd_grp[3:0]`` (``row[19:16]``),
``rc_rlt_upd_step[2:0]``, a registered pulse without ready when a bit-flip or hard min-sum result is ok for a context whose
current read is a ladder re-read (``oset`` = step ``k`` in 0 .. 7, not the default and not the
soft read); the channel sequencers turn it into a table write (the Read-level tracking page,
"Use in reads and the retry ladder"). The ladder itself is unchanged: a re-read still carries
``oset = k``, and the sequencer's translation moves it next to the tracked offset. The
controller does not use the ones count of ``ph_cw``.

Contexts
--------

A context is identified by a slot the codeword owns (``CTX_W = SLOT_W``), so there is one
possible context per slot and no allocation: a first read in slot ``s`` opens context ``s``. When
a re-read arrives in a new slot ``n``, the context moves to ``n`` (its record is copied, context
``s`` closes and slot ``s`` is freed): the identifier then stays unique because it is always a
slot that the codeword owns. Until the re-read arrives the codeword keeps slot ``s``, so no other
codeword can open context ``s`` while its re-read is outstanding (the re-read carries
``ctx = s`` and comes back as ``rctx``). For a soft read the three arrivals are collected in
context ``s``; after the third the context moves to the first of the three slots, which is the
min-sum write-back slot.

Per context (the context table in ``bnf_rcv``): a ``live`` bit and an ``aborted`` bit (reset), and,
written when the context opens or moves: tag, codeword index, code, die, row, current slot and two
extra slots with ownership bits, phase (active, waiting for a re-read, waiting for the BCH
correction engine, reporting), retry steps done, re-read kind (hard/soft) and offset set, soft
arrivals, tier reached, most iterations, flips (sum of the bit-flip flips, saturating), CRC flag,
BCH flag and final status. The table is in flops (``BUF_SLOTS`` entries) because an abort marks all
contexts of a tag at once.

A first read for slot ``s`` is accepted only when context ``s`` is not live: a context whose slot
the DMA has already freed may still be waiting for its report, and the new codeword waits for
it instead of overwriting it.

Block diagram
-------------

::

   ph_cw[ch] (rr) --+
   bf_res[i]  (rr) --+
   ms_res, bc_res --+--> stage A: select one event --> stage B: read context --> stage C:
   ds_done ---------+                                                     decide, write context,
   sd_rd_drop ------+                                                     push queues, free slots
   dispatcher drops -+
                         Q_BF   Q_MS   Q_RD   Q_DMA   Q_RPT  (FIFOs of context ids)  FA  FB (slots)
                          |      |      |      |       |                              |   |
                     disp_bf disp_ms disp_rd disp_dma  rpt --> rc_cw, rc_ev_*          |   |
                          |      |      |      |       +-------- rc_free <------------+---+
                     bf_job  sc_job  rc_rd  rc_s2h
                      (any   +ms_job
                      free bf)

Event pipeline (bnf_rcv_evt)
----------------------------

- Stage A selects one event per cycle, fixed priority: dispatcher drops, ``ds_done``, ``ms_res``,
  ``bc_res``, ``bf_res`` (round robin over decoders), ``sd_rd_drop``, ``ph_cw`` (round robin over
  channels). The source's ``ready`` is the selection. An event is not selected while the event in
  stage B touches the same context (its context or, for an arrival, its slot): stage C writes a
  context the cycle after stage B read it, so the next event of that context waits one cycle. A
  ``ph_cw`` is also held until the cycle after its payload appeared, for the registered check that
  its slot's context is not live.
- Stage B registers the event and the context record read by its context id.
- Stage C decides from the event and the record, writes the record (to the context or, when the
  context moves, to the new one and closes the old one), pushes at most one context id into one
  queue and at most two slots into the free FIFOs FA and FB. The ``aborted`` bit used here is read
  again in stage C and ORed with an abort pulse of the same cycle, so an abort between B and C
  is not lost.

The queues are ``bnf_fifo_sync`` of ``BUF_SLOTS`` entries: a context is in at most one queue and
a slot in at most one free FIFO, so they never overflow and stage C never stalls. This is what
keeps the loop decoders -> scheduler -> PHY -> decoders free of deadlock.

Escalation (stage C)
--------------------

.. list-table::
   :header-rows: 1

   * - event
     - condition
     - action
   * - first read (``rctx_vld = 0``)
     -
     - open context ``slot``, tier 0, push Q_BF
   * - hard re-read arrival
     - not aborted
     - move context to ``slot``, free the old slot (FA), tier 2, push Q_BF
   * - soft re-read arrival 1, 2
     - not aborted
     - store the slot as extra slot a, b
   * - soft re-read arrival 3
     - not aborted
     - move context to extra slot a (slots a, b, new), free the old slot, tier 3, push Q_MS
   * - re-read arrival
     - aborted
     - free the arriving slot (FA); after the last arrival report ABORTED
   * - ``bf_res``
     - ok, ``bch`` clear
     - push Q_DMA
   * - ``bf_res``
     - not ok
     - push Q_MS (hard); tier 1 if it was 0
   * - ``bf_res`` or ``ms_res``
     - ``bch`` set, not aborted
     - phase BCH, no queue (the result stage has queued a correction job); the history is
       updated as for any decode; a soft job's extra slots are freed as below
   * - ``bc_res``
     - ok, not aborted
     - set the BCH flag, push Q_DMA
   * - ``bc_res``
     - not ok, not aborted
     - as the failure of the decoder the job came from (``ms`` clear: as ``bf_res`` not ok;
       ``ms`` set: as ``ms_res`` not ok, by the tier and the steps done)
   * - ``bc_res``
     - aborted
     - report ABORTED
   * - ``ms_res``
     - soft job
     - free the two extra slots (FA, FB) first, then as below
   * - ``ms_res``
     - ok, ``bch`` clear
     - push Q_DMA
   * - ``ms_res``
     - not ok, tier < 3, steps < ``cfg_retry_steps``
     - re-read with ``oset = steps``, steps + 1, push Q_RD
   * - ``ms_res``
     - not ok, tier < 3, steps = ``cfg_retry_steps``
     - soft re-read, push Q_RD
   * - ``ms_res``
     - not ok, tier 3
     - report UNCORR
   * - decoder result
     - aborted, or ``bf_res_abort`` / ``ms_res_abort``
     - report ABORTED (the decoders end the job at its next boundary from the ``rc_cx_aborted``
       bit of its context; the result is discarded)
   * - ``ds_done``
     -
     - report the DMA's status (UNCORR from the DMA sets the CRC flag)
   * - ``sd_rd_drop``
     - aborted
     - report ABORTED
   * - ``sd_rd_drop``
     - not aborted
     - report the drop's ``status`` (the scheduler removed the re-read for a time-out or an
       offline die: TIMEOUT or DIE_OFFLINE; a ``status`` of OK, which names no failure, reports
       UNCORR, since the codeword was never corrected)
   * - dispatcher drop
     -
     - report ABORTED (an aborted context was popped from a queue)

Every decode updates the history: most iterations (maximum), flips (sum of the bit-flip
decodes). Tier 2 covers both decoders on re-read data, tier 3 the soft min-sum.

A code that is not loaded when a decoder takes the job (the queue manager validates a read's code
at submission, but software may rewrite the code table while the read's codewords are in
recovery; nothing refuses such a write while no decoder holds a job of the code) gives an
ordinary failed result: the bit-flip decoder ends the job at once with ``ok = 0``, ``iter = 0``,
``flips = 0`` when its copy's ``loaded`` flag is clear; the min-sum decoder, with the combiner in
front of it streaming nothing, ends it at once with ``ok = 0``, ``iter = 0`` when ``n_b`` was zero
at the combiner's acceptance of the pair (the Bit-flip decoder, Layered min-sum decoder and
Soft-read combiner pages). The recovery
controller does not tell these results from failed decodes and escalates as the table says: hard
min-sum, each re-read of the ladder (bit-flip, then hard min-sum), the soft read (combiner and
soft min-sum), then UNCORR, with tier 3 and zero iterations in the history. The re-reads are
still sent to the scheduler; the sequencer sizes their data-out from its own copy of the header
(the Channel sequencer page). A code whose header was written with ``n_b = 0`` (or never) gives such results in
every decoder; a code being rewritten (``loaded`` clear, ``n_b`` still that of the old header)
ends at once only in the bit-flip decoder, and the min-sum decoder decodes with the table as
it is.

Outer BCH step
--------------

With a BCH-enabled code (``bch_t > 0``) and ``BCH_CTRL.en`` set, every decoder result passes the
syndrome check of its decoder before it is an event here (the Outer BCH code page, "Read path"
and "Recovery with BCH"): a result with zero syndromes is taken as in the table above, with
``bch`` clear. A success with nonzero syndromes, or a min-sum stop at the iteration limit with
nonzero syndromes, comes with ``bch`` set: the decoder's result stage queues its correction job
after this result has been taken, so the engine's answer always follows the event. The event
marks the context as waiting for the engine (phase BCH) and pushes no queue; a context in phase
BCH is in no queue, so an abort takes effect at the engine's result. The engine's result
``bc_res`` is an event of its own (stage A, after ``ms_res``): success sets the context's BCH
flag and pushes Q_DMA, so the DMA's CRC check decides as for any other success (a mismatch
reports UNCORR with the CRC flag); failure takes the row of the decoder's failure above
(``bf_res`` not ok: hard min-sum on the slot as it is; ``ms_res`` not ok: the next retry step,
the soft read or UNCORR). An aborted context reports ABORTED at the engine's result. The BCH
flag joins the decode history (``rc_cw_bch``: completion word 1 ``[13]``, the OR over the
command's codewords, and error log record ``[87]``); the tier in the history is the decoder's.
A read-level tracking update follows an engine success on a ladder re-read as it follows a
decoder success. With ``BCH_CTRL.en`` clear no result comes with ``bch`` set and no
``bc_res`` comes.

Dispatchers (bnf_rcv_disp)
--------------------------

A dispatcher pops a context id from its queue, reads the context's fields the next cycle and
holds the job until its handshake completes. If the context is marked aborted it raises a drop
event instead, so an aborted codeword leaves at the next queue boundary.

- Q_BF -> ``bf_job`` (slot, code, ctx). The decoder is chosen when the job is formed, from a
  credit counter per decoder (2 jobs each: the decoder ingests the next codeword while the
  current one decodes): an idle decoder first, round robin, else one with a free credit. The
  valid never depends on a decoder's ready.
- Q_MS -> ``sc_job`` (soft, slot0 = current, slot1/slot2 = extra slots, code) and ``ms_job``
  (soft, ``wb_slot`` = current slot, code, ctx) together; each handshake completes on its own and
  the dispatcher moves on when both have. Both units therefore see the jobs in the same order.
- Q_RD -> ``rc_rd`` (tag, ctx, die, row, cw, code, oset, soft).
- Q_DMA -> ``rc_s2h`` (tag, ctx, slot, cw).

Re-reads and block order
------------------------

A re-read (``rc_rd_*``) reads the page of a read command whose done has already come, so it is
not ordered by the scheduler's same-block chain (the Die scheduler page, rule 2). The codeword's
report on ``rc_cw_*`` is what ends its recovery: every re-read of a codeword is requested, and
either done or answered with ``sd_rd_drop``, before that report. The scheduler observes the
reports and holds every program or erase submitted after the read to the same block until each
codeword of the read has been reported (the Die scheduler page, "Reads in recovery"), whether
the program or erase was queued behind the read before its done or arrived while its codewords
were in recovery. So no re-read reaches a block after a later erase or program of that block,
and a re-read never decodes erased or newer data in place of the page it was asked for. The
recovery controller needs nothing from that program or erase to finish: the scheduler keeps the
re-reads in its read queues, whose heads never wait for a program or erase.

Report and release (bnf_rcv_rpt)
--------------------------------

Pops Q_RPT, reads the context and closes it in the same cycle (the fields are held in the
report register), then frees the slots the context still owns (current and extra slots; one per
cycle on ``rc_free``), then sends ``rc_cw`` and pulses ``rc_ev_tier[tier]`` (status OK or
HOST_WR_ERR: the codeword was decoded) or ``rc_ev_uncorr`` (status UNCORR). Closing before
freeing means that the slot, once free, can open a new context at once. The free FIFOs FA and FB
share ``rc_free`` with the report unit (report first, then FA, then FB).

Abort
-----

``qm_abort_valid`` marks, in one cycle, every live context whose tag matches (a parallel compare
over the tag fields in flops). ``rc_cx_aborted`` (the marks of the live contexts) goes to the
decoders, which end an aborted context's job early: a bit-flip ingest stops its reads and drains
the words already requested, a min-sum load ends at once and the loader drops the rest of the
stream, a bit-flip pass or min-sum iteration runs to its boundary (the decoder pages, "Abort"
and "Codeword contexts"). An aborted min-sum result can therefore come while the combiner still
reads the job's slots; the context then frees them, which is safe because a read does not
change a slot and the combiner's beats of that job go to the decoder's drain. The marked
contexts leave at their next boundary: a queue pop (dispatcher drop), a decoder result
(discarded), a re-read arrival (its slot freed), a re-read
drop from the scheduler, or the DMA's ``ds_done`` (the DMA stops at a burst boundary and
reports ABORTED itself). Each reports ABORTED once and frees its slots. A re-read that the
scheduler removes from its queue is answered with ``sd_rd_drop`` so that a context waiting for
it ends; without that answer the context would wait for data that never comes. A first read
that arrives after the abort pulse is not marked; it is decoded and the DMA, which checks the
tag table's aborted bit at its lookup, reports it ABORTED without a transfer.

Timing
------

All outputs come from registers. The longest paths: the context read in stage B (a
``BUF_SLOTS``:1 multiplexer), stage C's saturating 16-bit flips sum and the record write decode,
the abort compare (one 6-bit compare per context and an OR into the mark bit), the FIFO heads of
the queues (``BUF_SLOTS``:1 multiplexers, registered in the dispatchers before the context read).

Throughput and latency
----------------------

One event per cycle; a clean codeword takes four events (arrival, bit-flip result, DMA done,
report), far below the arrival rate of one codeword per 45 cycles over eight channels. Latency
from the ``ph_cw`` handshake to the ``bf_job`` handshake of an idle decoder: 5 cycles (pipeline,
queue, dispatcher), measured by the smoke test.

Checks
------

``bnf_rcv_chk`` (and one per submodule): handshake stability on every port; a result names a
context that has a job outstanding; an arrival with ``rctx_vld`` names a context waiting for a
re-read; a first read never lands in a live context; never more ``rc_cw`` reports than opened
contexts (the smoke test checks that every codeword is reported exactly once); the decoder
selection of a bit-flip job is one-hot; a dispatcher never offers a job and a drop together;
queue FIFOs never overflow; events for a context are never in stages B and C at once; at most one
queue push and one tier event per cycle.

Not implemented
---------------

- The retry ladder, soft decode, abort and the decode history are in RTL. A re-read that the
  scheduler removes must be answered with ``sd_rd_drop``; a context whose removed re-read is not
  answered stays open.
- Three soft-read arrivals are taken in arrival order as ``b0``, ``b1``, ``b2`` (the sequencer
  performs the three reads of a soft read in the order of ``SOFT_SET``).
