Layered min-sum decoder (bnf_ldpc_ms)
=====================================

``bnf_ldpc_ms`` decodes one codeword per job with the layered offset min-sum rule of "LDPC codec:
formats and algorithms", section "Offset min-sum decoding", bit-exact with the reference model in
decoded bits and iteration count. It processes ``CPC`` circulants per cycle (two at enterprise-8ch,
one at boot-2ch) in a five-stage node pipeline and keeps two codewords in flight, alternating their
layers so that one codeword's write phase drains while the other one reads ("Design of an
Area-Efficient High-Throughput Shift-Based LDPC Decoder", section 4). Check messages are stored
compactly as two minima, an index and one sign per edge ("Design of the Low-Density Parity-Check
CODEC for Non-Volatile Memories", section 4.5.3).

Modules: ``bnf_ldpc_ms`` (top) and its submodules ``bnf_ldpc_ms_*`` in the LDPC RTL folder; bound
checkers ``bnf_ldpc_ms*_chk``; smoke test ``make test-ms_smoke``.

Parameters and derived widths
-----------------------------

.. list-table::
   :header-rows: 1

   * - name
     - meaning
     - enterprise-8ch
     - boot-2ch
   * - ``Z_MAX``
     - largest circulant size (power of two, at most ``AXI_DW``)
     - 128
     - 32
   * - ``BC_MAX``, ``BR_MAX``
     - largest number of block columns, block rows
     - 144, 14
     - 576, 56
   * - ``NUM_CODES``
     - resident codes
     - 4
     - 2
   * - ``CPC``
     - circulants per cycle = lanes (1 or 2)
     - 2
     - 1
   * - ``AXI_DW``
     - buffer word width ``W``
     - 128
     - 64
   * - ``BUF_SLOTS``
     - slots; ``SLOT_W = CTX_W = $clog2(BUF_SLOTS)``
     - 128
     - 16
   * - ``NPAIR``
     - lane-entry groups ("pairs") per code, ``(4 BC_MAX + 2 BR_MAX) / CPC``
     - 302
     - 2,416
   * - ``BANK_D``
     - words per posterior bank, ``BC_MAX / CPC``
     - 72
     - 576

A "pair" is the group of ``CPC`` row-major entries read in one cycle (a single entry at
``CPC = 1``). The parameters are checked at elaboration: ``CPC`` is 1 or 2, ``BC_MAX`` is a
multiple of ``CPC``, ``Z_MAX`` is a power of two that divides ``AXI_DW``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - notes
   * - clock, reset
     - ``clk``, ``rst_n``
     - active-low asynchronous reset of all control state
   * - code-table broadcast
     - ``ctab_wr_valid``, ``ctab_wr_code[1:0]``, ``ctab_wr_addr[12:0]``,
       ``ctab_wr_data[31:0]``; ``ms_code_busy[NUM_CODES-1:0]``,
       ``ms_code_reject[NUM_CODES-1:0]``
     - ``ms_code_busy[k]`` is high from the cycle after a job on code ``k`` is accepted through
       its result transfer; ``ms_code_reject[k]``: code ``k`` fails the code-table checks
       (section "Code-table checks"), for the register file's ``CTAB_STATUS``; ``ctab_hold[k]``
       (in): a code-table write of code ``k`` is in flight, no job of it is accepted
   * - job
     - ``ms_job_valid``, ``ms_job_ready``, ``ms_job_soft``, ``ms_job_wb_slot[SLOT_W-1:0]``,
       ``ms_job_code[1:0]``, ``ms_job_ctx[CTX_W-1:0]``
     - accepted when the LLR loader is idle (no load and no drain, section "Codeword
       contexts"), a codeword context is free and the combiner holds the pair's record
   * - pair record
     - ``sc_pair_valid``, ``sc_pair_n_b[9:0]`` in; ``ms_pair_take`` out
     - the combiner's decision for the pair offered with the job: its column count, 0 for a
       code never loaded ("Soft-read combiner (bnf_ldpc_soft)", section "Pair record");
       ``ms_pair_take`` is the job's acceptance, which clears the record
   * - LLR stream
     - ``sc_llr_valid``, ``sc_llr_ready``, ``sc_llr_data[Z_MAX*3-1:0]``, ``sc_llr_last``
     - the accepted job's ``sc_pair_n_b`` block columns in order, one per beat; ``ready`` is
       high while loading (the loader never stalls)
   * - abort
     - ``ms_abort_map[BUF_SLOTS-1:0]``
     - level, from the recovery controller (``rc_cx_aborted``): bit ``c`` set while context
       ``c`` is aborted; the job of that context ends during its load or at its next iteration
       decision (section "Codeword contexts")
   * - result
     - ``ms_res_valid``, ``ms_res_ready``, ``ms_res_ctx``, ``ms_res_ok``, ``ms_res_iter[5:0]``,
       ``ms_res_abort``, ``ms_res_lim``
     - in completion order, not job order: a short decode may overtake a long one; match by
       ``ctx``; ``ms_res_abort`` marks a job ended by abort (then ``ok = 0``); ``ms_res_lim``
       a stop at the iteration limit (``ok = 0``, hard decisions written back)
   * - buffer write
     - ``ms_wr_valid``, ``ms_wr_ready``, ``ms_wr_slot``, ``ms_wr_word[WORD_W-1:0]``,
       ``ms_wr_data[AXI_DW-1:0]``
     - on success, and on a stop at the iteration limit, the ``K_b Z / W`` information words
       (the hard decisions) to ``wb_slot``, before the result (the outer BCH check reads them:
       the Outer BCH code page, "Read path"); a job that is not decoded or is aborted writes
       nothing
   * - configuration
     - ``cfg_ms_max_iter[5:0]``, ``cfg_ms_offset[2:0]``, ``cfg_ms_hard_mag[6:0]``,
       ``cfg_ms_soft_mag[27:0]``
     - sampled when a job is accepted: a register write reaches only later jobs (an iteration
       limit of 0 acts as 1)
   * - performance
     - ``perf_clear``, ``ms_edges_used[31:0]``, ``ms_edges_offered[31:0]``
     - each cycle in which a codeword context is decoding, ``offered += CPC * Z_MAX`` and
       ``used += Z`` per posterior write of that cycle; both stop together before ``offered``
       would wrap; ``perf_clear`` zeroes them

Structure
---------

::

   ctab broadcast -> ms_ctab (row-major entries, 1p RAM per lane; header flops per code)
                        |
                     ms_fetch (per context: entry pointer, 4-deep entry FIFO)
                        |
   job, LLR -> ms_load -+-> ms_issue  I0 layer select, edge index | I1 hazard check, RAM reads
                        |      | pending-write bits per context and block column
                        |      v
                     ms_post (posterior banks: context x lane, bnf_ram_2p, Z_MAX x 8 bits)
                        |  S1 read data, forward mux
                     ms_node   S2 rotate, expand old R | S3 Q = P - R | S4 compare-select
                        |      sign store, compact store (bnf_ram_2p)  | F finalize
                     ms_wr     Q store, finalize buffer | W0 Q read | W1 P = Q + R
                        |      W2 inverse rotate, pending clear | W3 posterior write
                     ms_ctx (context states, termination decision, result) -> ms_out (write-back)

Submodules: ``bnf_ldpc_ms_ctab``, ``bnf_ldpc_ms_fetch``, ``bnf_ldpc_ms_issue``,
``bnf_ldpc_ms_post``, ``bnf_ldpc_ms_node``, ``bnf_ldpc_ms_wr``, ``bnf_ldpc_ms_ctx``,
``bnf_ldpc_ms_load``, ``bnf_ldpc_ms_out``.

Memories
--------

.. list-table::
   :header-rows: 1

   * - store
     - organisation
     - written
     - read
   * - row-major code table
     - one ``bnf_ram_1p`` per lane, ``NUM_CODES * NPAIR`` words of ``{last, valid, column,
       shift}``; entry ``q`` of a code goes to lane ``q mod CPC`` at ``code * NPAIR + q / CPC``
     - broadcast (priority: a broadcast write blocks that cycle's fetch)
     - fetch
   * - posteriors
     - ``2 x CPC`` ``bnf_ram_2p`` banks (context x lane), ``BANK_D`` words of ``Z_MAX`` 8-bit
       posteriors; block column ``j`` in lane ``j mod CPC`` at address ``j / CPC``
     - load, W3
     - I1, write-back
   * - sign store
     - ``bnf_ram_2p``, ``2 * NPAIR`` words of ``CPC * Z_MAX`` bits: the sign ``sq_e`` of each
       edge's ``Q`` per check row, at ``ctx * NPAIR + pair``
     - S4
     - I1
   * - compact store
     - ``bnf_ram_2p``, ``2 * BR_MAX`` words of ``Z_MAX x {r1[4:0], r2[4:0], idx[5:0], par}``
       at ``ctx * BR_MAX + layer``
     - F
     - I1 (first pair of a layer)
   * - Q store
     - one ``bnf_ram_2p`` per lane, 128 words of ``Z_MAX x {Q[7:0], hard bit}``; a sideband
       ``bnf_ram_2p`` with each pair's lane valid, edge index, column and shift
     - S4 (in issue order)
     - W0 (same order)
   * - finalize buffer
     - ``bnf_ram_2p`` slices of at most 4,096 bits (so they stay flops: three at
       enterprise-8ch), 4 words, the compact message of each finalized layer waiting for its
       write phase, with a 4-entry descriptor FIFO in flops (context, iteration, last layer of the
       iteration, pair count)
     - F
     - W0 (first pair of a write phase)

``r1 = max(min1 - MS_OFFSET, 0)`` and ``r2 = max(min2 - MS_OFFSET, 0)`` are stored instead of the
raw minima; the decoded message ``R_e = (rs_e ? -1 : +1) * (e == idx ? r2 : r1)`` is the same.
The per-edge sign ``rs_e = sq_e XOR par`` with ``par`` the XOR of all ``sq_e`` of the check row,
so the sign store holds ``sq_e`` and the compact store ``par``.

Code-table checks
-----------------

The node pipeline relies on two properties of a code: no layer names a block column twice (the
second read of the column would wait at I1 for the pending write of the first, which comes only
after the layer's reads: a stall forever), and an iteration has more than four pairs (the
finalize buffer of four layers and the one-iteration lookahead assume it). ``bnf_ldpc_ms_ctab``
checks both while the image is written and rejects a code that fails:

- header word 2 whose ``n_row`` fails the row-major part of the code-table rule (the LDPC codec
  page, "Code structure": four pairs or fewer, ``n_row`` not a multiple of ``CPC``, or more than
  ``CTAB_ROW_MAX`` entries; ``f_ctab_nrow_ok`` of ``bnf_ctab_rule.vh``, as the register file
  evaluates it) sets the code's reject flag; any other write of header word 2 clears it (word 2
  precedes the entries in the image order, so a reload starts from a clear flag);
- a valid row-major entry whose block column already appeared among the valid entries of the same
  layer, or whose block column is at or above ``BC_MAX``, sets the flag. Stage 1 registers the
  entry write; stage 2 looks the column up in a ``BC_MAX``-bit set of the columns seen in the
  layer (a ``BC_MAX``:1 select, 144:1 at enterprise-8ch and 576:1 at boot-2ch, like the
  pending-bit select at I1), sets the flag and adds the column. The set is cleared after the last
  entry of a layer, by an entry of another code than the previous one, and by a header word 2
  write. The flag is effective two cycles after the entry's broadcast.

A rejected code is not usable (``hd_usable`` low); ``ms_code_reject[k]`` shows the flag. The
register file takes it into the code-table rule, so a code whose entries the copy rejects is not
loaded and its commands complete INVALID (software sees the reason in ``CTAB_STATUS``). A job on
it (possible only when the table is rewritten under queued work) ends without a decode (section
"Codeword contexts"), so the recovery controller goes on up its ladder and the codeword ends
UNCORR.

Codeword contexts
-----------------

Two contexts (0, 1), each with its own posterior banks, states ``IDLE``, ``LOAD``, ``DEC``,
``DRAIN``, ``OUTW``, ``OUT``, ``RES``:

- ``IDLE -> LOAD``: a job is accepted into the lowest-numbered idle context while the loader is
  idle and the combiner holds the pair's record (``sc_pair_valid``); the code's header fields,
  ``MS_MAX_ITER`` and ``MS_OFFSET`` are latched for the context, and the loader latches the
  record's column count ``sc_pair_n_b`` (the number of beats the combiner streams) and the
  job's magnitude table (the four ``MS_SOFT_MAG`` values, or ``MS_HARD_MAG`` four times for a
  hard job). The loader converts each LLR beat (hard: ``+/- MS_HARD_MAG`` from the sign bit;
  soft: ``+/- MS_SOFT_MAG[mag]``), registers it and writes it into the context's bank of the
  column's lane.
- ``LOAD -> DEC`` after the last column's write; the context's read pointers, iteration flags and
  counters restart. A job whose code was not usable at acceptance (rejected, section "Code-table
  checks") goes ``LOAD -> RES`` instead, with ``ok = 0`` and ``iter = 0``: its LLR stream is
  taken as usual (the combiner must finish its job), nothing is decoded or written.
- ``IDLE -> RES``: a job whose pair record has ``sc_pair_n_b = 0`` (the combiner found, at its
  own acceptance of the pair, the code never loaded: ``n_b = 0``, the state after reset) takes
  no LLR stream (the loader is not started) and ends at once with ``ok = 0`` and ``iter = 0``:
  its result is presented within two cycles of the acceptance (or the cycle after the result
  register is freed of the other context's result); nothing is written. The combiner streams
  nothing for such a job ("Soft-read combiner (bnf_ldpc_soft)", section "Code never loaded").
  The decision is the combiner's alone, so a header word 0 of the code written between the two
  acceptances (while this job waits for a free context) does not reach the job: both units see
  one decision, and the decoder's own header copy, loaded or not, is not consulted for it. The
  other header fields come from the decoder's copy, as for any job. Tests ``ms_unloaded`` (LLR
  stream and pair record from the testbench), ``ms_sc_unloaded`` (through the combiner) and
  ``ms_sc_window`` (the header written in the window, through the register file, with both
  contexts decoding).
- Abort: each context registers the bit of ``ms_abort_map`` that its job's context selects (a
  ``BUF_SLOTS``:1 select and a flop). A job whose bit is set ends as follows:

  - during its load: the context goes ``LOAD -> RES`` in the cycle after the registered bit is
    set, with ``iter = 0``, without waiting for the rest of the LLR stream. The loader drops the
    rest of that job's stream: it keeps ``sc_llr_ready`` high and takes every remaining beat up
    to column ``N_b - 1`` (the beats that the combiner has already read from the buffer or will
    read for that job), writes no bank, and accepts no new job until that last beat (the
    "drain"), so no other job sees a beat of the aborted one. The stream's reads belong to the
    combiner, which has no abort input and streams its job to the end at one column per cycle;
    the recovery controller may free the job's slots once the result is taken, while the
    combiner still reads them: a read does not change a slot, and the beats are dropped;
  - at its next iteration decision (``DEC -> DRAIN`` as for the limit, ``iter`` the iterations
    decided, no write-back).

  The result has ``ms_res_abort = 1`` and ``ok = 0``. A write-back that has started completes;
  none starts after the abort took effect. From the cycle the abort bit is set to the cycle the
  result is presented on ``ms_res_*``: at most 4 cycles during a load (the registered bit, the
  state change, the result register), or when the result register holds the other context's
  result, the cycle after that result is taken; in ``DEC``, the next iteration decision, then
  ``DRAIN`` until the layers in flight have passed W3. Test ``ms_abort``.
- ``DEC -> DRAIN`` on the termination decision (success, or the iteration limit).
- ``DRAIN -> OUTW`` (success, or a stop at the iteration limit) or ``RES`` (abort) once every
  layer the context has started has left the write pipeline (squashed layers included, see
  "Early termination"). A stop at the limit writes back the hard decisions the banks hold after
  the last iteration; no later tier reads that slot (hard min-sum is followed by a re-read into a
  new slot, soft min-sum by the end of the ladder).
- ``OUTW -> OUT`` when the write-back engine is idle (context 0 first when both wait).
- ``OUT -> RES`` after the write-back's last word is accepted; ``RES -> IDLE`` when the result
  enters the result register. Only one context uses the write-back engine at a time.

``ms_code_busy[k]`` is set while a non-idle context or the result register holds a job on code
``k``.

Node pipeline
-------------

One pair enters per cycle. Stage names and what each register holds:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - I0
     - pick the context whose layer reads next; pop its entry FIFO into I1; edge indices
       ``e`` (running count of valid entries in the layer)
   * - I1
     - hazard check (below); posterior bank read per valid lane; sign store read; compact store
       read on a layer's first pair; set the pending-write bits
   * - S1
     - bank read data, or the W3 write data when forwarded; registered (no path from a RAM read
       into a rotator)
   * - S2
     - ``bnf_rotator`` per lane (``ELEM_W = 8``, shift ``s_e``): ``P_e[r] = P[j_e][(r + s_e) mod
       Z]``; expand the old message ``R_e`` (zero in iteration 0)
   * - S3
     - ``d = P_e - R_e`` (9 bits), ``Q_e = sat(d)``, ``m_e = min(|d|, 31)``, hard bit
       ``P_e < 0``
   * - S4
     - compare-select of both lanes and the running ``min1``, ``min2``, ``idx``, ``par`` and the
       hard-decision parity, in one stage: the lane compare, then the compares of the pair's
       minimum and maximum against the running ``min1`` and ``min2`` (5-bit each) and the
       selects; ``Q`` and hard bits into the Q store; ``sq_e`` into the sign store
   * - F
     - the cycle after a layer's last pair: apply the context's ``MS_OFFSET``; write the compact
       store and the finalize buffer; layer parity check (an OR over the ``Z`` check rows)
   * - W0
     - write phase, in finalize order, one pair per cycle: Q store and sideband read; finalize
       buffer read on the first pair
   * - W1
     - ``R_e`` of the new message, ``P_new = sat(Q_e + R_e)``, sign change ``(P_new < 0) !=
       (P_e < 0)``; inverse shift ``(Z - s_e) mod Z``
   * - W2
     - inverse ``bnf_rotator`` per lane; OR of the sign changes; clear the pending-write bits
   * - W3
     - posterior bank write (suppressed for a squashed layer); sign-change and termination
       bookkeeping

The ``idx`` tie rule (smallest edge index among equal minima) follows from the order: lane 0's
entry precedes lane 1's in a pair, and the running minimum wins a tie against a later pair. The
running state starts each layer at ``min1 = min2 = 31``, ``idx = 0``; because every ``m_e`` is at
most 31 this gives the specification's result for any layer with two or more edges.

Latency: a pair issued at I1 in cycle ``t`` is at S4 in ``t + 4``; a layer whose last pair issues
in ``t_l`` is finalized in ``t_l + 5``; its first write phase pair is at W0 no earlier than
``t_l + 6``, and pair ``k`` of the write phase reaches W2 no earlier than ``t_l + 8 + k``.

Scheduling and throughput
-------------------------

A layer of ``n`` pairs occupies I1 for ``n`` cycles; its write phase occupies W0..W3 for ``n``
cycles after it is finalized. Layers are issued alternately from the two decoding contexts: when
a layer's last pair leaves I0, the other context's next layer starts in the next cycle if it may
(context decoding, not terminated, entry FIFO not empty, a finalize-buffer slot, iteration rule
below), otherwise the same context continues. The write phase of a context's layer therefore runs
while the other context reads, and the read of its next layer starts ``n`` cycles after its
previous layer's last read, which covers the eight-cycle read-to-W2 latency.

Iterations overlap: a context may start the layers of iteration ``k + 1`` before the decision of
iteration ``k`` is known (one iteration ahead at most), so a context never waits for its own
decision. Credits: the Q store (128 pairs, two layers of the largest allowed size) is reserved per
pair at I1 and released at W0; the finalize buffer (4 layers) is reserved per layer at I0 and
released at the first pair of its write phase. The write pipeline never stalls.

Each context has an entry FIFO (4 pairs) filled by a prefetcher that walks the context's code
from pair 0 to ``n_row / CPC - 1`` and wraps; the shared code-table read port goes to the context
with fewer queued plus in-flight entries.

Edge-update counters: each cycle in which a context is in ``DEC`` offers ``CPC * Z_MAX`` edge
updates; each valid lane written at W3 (not squashed) uses ``Z``. The requirement is 230 of 256
per cycle averaged over an iteration with two codewords in flight on the enterprise rate-0.903
code; the sign-off testbench and the smoke test measure it (see "Measured").

Read-after-write hazard and forwarding
--------------------------------------

A layer reads the posteriors that the previous layers of the same codeword wrote. A pending-write
bit per context, lane and bank address (that is, per block column) is set when I1 issues a read
of the column (the layer will write it) and cleared when that write passes W2. At I1, for each
valid lane of the pair:

- bit clear and no write of the column at W3: read the bank;
- bit set and the column's write is at W2 of the same context: read proceeds, and S1 takes the
  data from W3 in the next cycle (forwarding);
- bit set otherwise (the write has not been computed), or the column's write is at W3 in this
  cycle (the bank cannot read and write one address in a cycle): the pair stalls at I1.

The set of a new read wins over the clear of the older write in the same cycle. Only one write of
a column per context can be between I1 and W2, because a later read of that column waits for the
earlier write to reach W2. Layered order is therefore exact whatever the interleaving: a layer
always sees every write of the earlier layers of its codeword. The hazard arises when the other
context is absent, loading, draining or writing back, because the next layer of the same codeword
then follows at once; the code generator orders each layer's entries so that columns shared with
the next layer come first and those shared with the previous layer last, which keeps the stalls
short.

Early termination
-----------------

For each layer the F stage checks that the hard decisions of the posteriors as read (S3's hard
bits) satisfy all ``Z`` check rows of the layer; a failing layer sets the context's parity-fail
flag of that iteration (two flags per context, by iteration parity, since the next iteration may
have started). W1 compares the sign of every written posterior with the sign it was read with;
W3 accumulates any change into the context's change flag. At W3 of the last pair of the last
layer of iteration ``k`` (every write of the iteration is then known) the context decides:

- no parity failure and no sign change: success with ``iter = k + 1``;
- otherwise, ``k + 1 = MS_MAX_ITER``: failure with ``iter = MS_MAX_ITER``;
- otherwise continue (the decided-iteration count, which gates the one-iteration lookahead,
  becomes ``k + 1``).

After a decision, every later write of the context is squashed at W3 (the layers of iteration
``k + 1`` already in flight pass through the pipeline without writing, and still clear their
pending bits), the context starts no new layer, and it leaves ``DRAIN`` when its last started
layer has passed W3. The banks then hold the posteriors after iteration ``k``.

Write-back
----------

The write-back engine reads the context's banks column by column (``0 .. K_b - 1``), registers
the data, takes the sign bit of each of the ``Z`` posteriors (``P < 0`` is 1) and packs ``W / Z``
columns per word; words go through a 4-deep ``bnf_fifo_sync`` to the ``ms_wr_*`` port (word
``w`` of ``wb_slot``). Reads are issued only with space for their word in the FIFO. The other
context meanwhile decodes or loads.

Timing
------

Stages hold at most: a 7-level rotator (S2, W2); a 9-bit subtract, an absolute value and a
compare (S3); a 5-bit lane compare followed by 5-bit compares against the running minima and the
selects (S4); a 6-bit compare, a select and a 9-bit add with saturation after a RAM read (W1); a
72:1 (576:1 at boot-2ch) pending-bit select, an address compare and the stall fan-out (I1).
The RAM read at I1 does not depend on the hazard result (a stalled pair reads again), so the
stall never reaches a RAM enable except through the W3 address compare.

Checkers
--------

Bound checkers, one per module with handshakes, FIFOs, credits or selects:

- ``bnf_ldpc_ms_chk``: valid/ready rules of the job, LLR, result and write ports (valid and
  payload held until ready); no unknown control output after reset; a job is accepted only
  while the pair record is held, ``ms_pair_take`` exactly on acceptance; a record count of 0
  starts no load, any other starts one of that many columns; ``sc_llr_last`` exactly on column
  ``N_b - 1``; no job accepted while the loader takes a stream
  (an aborted job's rest included); ``ms_code_busy`` covers every context in use; a
  context leaves ``DRAIN`` with none of its pending-write bits set; writes to the buffer only
  while a context writes back (an aborted or undecoded job writes nothing);
  ``used <= offered``.
- ``bnf_ldpc_ms_issue_chk``: a reference set of pending writes (set at I1, cleared at W2): the
  design's pending-write bits equal it in every cycle; no issued read of a column with a pending
  write unless it is forwarded from that write at W2, no forward without one; no issued read of the
  column being written at W3; a context starts with no pending column; one-hot-or-zero FIFO pops,
  only from a non-empty FIFO; credit bounds; a stalled pair holds still.
- ``bnf_ldpc_ms_post_chk``: decode and write-back reads never on one bank, load and decode
  writes never on one bank, no read and write of one posterior word in a cycle (every
  ``bnf_ram_2p`` also carries its own collision checker).
- ``bnf_ldpc_ms_wr_chk``: Q store and finalize buffer never overflow or underflow; each write
  phase reads exactly the Q-store pairs of its layer.
- ``bnf_ldpc_ms_fetch_chk``: entry FIFO bounds, no table read while the broadcast owns the port,
  a stopped context holds no entries.
- ``bnf_ldpc_ms_ctx_chk``: defined states, one loading and one writing-back context at most, a
  job only into an idle context, decisions only while decoding, result iteration count in range.
- ``bnf_ldpc_ms_out_chk``: no push into a full FIFO, words numbered in order, ``ceil(K_b Z / W)``
  words per write-back, ``out_done`` only after the last word.

Verification
------------

The smoke test (``make test-ms_smoke``, both configurations, all checkers bound) compares every
result (ok, iter) and every written-back word with the reference model (a stop at the iteration
limit against the model's final hard decisions, as the unit tests of ``make test-ms`` do): clean,
sparse, heavy (iteration limit) and soft codewords, every resident code, a clean codeword beside a
noisy one, a low iteration limit, code-table writes to an idle code while two codewords decode, and
a code with half the circulant size (``Z < Z_MAX``, two columns per buffer word at enterprise-8ch).
The LLR stream has random idle cycles, the result and write ports random stalls; the combiner's pair
record is formed by the testbench from its own copy of each code's ``n_b``. The sign-off bit-exact
testbench is ``make test-ms``.

Measured
--------

How the figure is counted. The requirement is edge updates per cycle out of 256, averaged over an
iteration with two codewords in flight. An edge update is the new check message and posterior of
one edge (one check row of one circulant), so the decoder can do at most ``CPC * Z_MAX`` = 2 x 128
= 256 per cycle. The counters (see "Ports") add ``CPC * Z_MAX`` to ``ms_edges_offered`` in every
cycle in which a context decodes and ``Z`` to ``ms_edges_used`` for every circulant whose
posteriors are written at W3 in that cycle (squashed writes after a decision do not count). One
iteration of both codewords is ``2 n_row / CPC`` cycles of stage I1 (``n_row`` row-major entries
per iteration, bubbles included), and the window is that long, with both contexts in ``DEC``
throughout and no result in it. The figure is ``used`` over the window's cycles: the possible
updates are ``CPC * Z`` per cycle of a window sized from the code, not the decoder's
``ms_edges_offered`` (which the test checks against the window). ``ms_edge_rate`` fails below
230 of 256 at enterprise-8ch and prints the boot-2ch figure without a target. Writes trail issues by the
pipeline latency; in a window past the pipeline fill the two counts agree, which the smoke test
shows by also counting the cycles in which I1 holds a stalled pair or none.

Enterprise-8ch code 0 (rate 0.903) has 549 circulants in 550 row-major entries (one bubble), so
the ceiling is 549 / 550 x 256 = 255.5. Results (Verilator 5.052, seed 1, heavy codewords running
to the iteration limit so that no decision falls in the window):

.. list-table::
   :header-rows: 1

   * - run
     - window
     - result
   * - ``make test-ms-enterprise``, test ``ms_edge_rate`` (sign-off testbench)
     - 550 cycles, from 20 cycles after the second codeword's last LLR beat
     - 254.6 of 256 (target 230; boot-2ch, run by hand: 32.0 of 32)
   * - ``make test-ms_smoke``, enterprise-8ch, two codewords
     - 550 cycles, from 275 cycles after both contexts decode
     - 255.5 of 256: 1,098 circulants written of 1,100 lane slots (the two bubbles); no I1
       stall, no empty I1 cycle
   * - ``make test-ms_smoke``, enterprise-8ch, one codeword
     - 275 cycles, from 275 cycles after it decodes
     - 228.5 of 256: I1 stalled 31 cycles
   * - ``make test-ms_smoke``, boot-2ch, two codewords
     - 4,386 cycles, from 2,193 cycles after both decode
     - 32.0 of 32: no stall, no empty cycle
   * - ``make test-ms_smoke``, boot-2ch, one codeword
     - 2,193 cycles, from 2,193 cycles after it decodes
     - 31.9 of 32: I1 stalled 7 cycles

The sign-off window starts while the second codeword's first layers are still filling the
pipeline, which costs it about two cycles in 550 against the later window. With two codewords the
other codeword's layer sits between two layers of one codeword, so a shared column's write has
passed W2 before it is read again: no pair stalls in the later window and the only loss is the
code's bubble. With one
codeword the next layer of the same codeword follows at once and waits for the shared columns'
writes (the forward window is W2); the generator's ordering keeps that to about a ninth of the
cycles at enterprise-8ch.

Timing estimate, not sign-off: Yosys (``synth -flatten``, ``dfflibmap``, ``abc -D 2000``) to the
ASAP7 RVT slow-corner libraries with ``BNF_ASAP7`` (RAMs as fakeram/fakeregfile macros), then
OpenSTA in OpenROAD after ``repair_design -pre_placement -buffer_gain 4`` (maximum fanout 16), at
a 2 ns clock with ideal clock, zero input/output delays and no placement or wire parasitics. The
worst register-to-register path is 1.35 ns at enterprise-8ch (205,000 cells before mapping; 38
``fakeram7_64x21``, 121 ``fakeregfile_128x64``, 48 ``fakeregfile_32x46``) and 1.25 ns at
boot-2ch (59,000 cells; 19 ``fakeram7_256x32``, 92 ``fakeregfile_128x64``): both are control
paths into reset flops through a carry chain (at boot-2ch the ``ms_edges_used`` add after the
W3 context's circulant-size select), with about 0.6 ns and 0.7 ns left for wires. The project
flow (``make synth``, ``make pnr``) has not been run on the decoder.

Not implemented
---------------

Codes whose layer holds one block column twice, or whose iteration has four pairs or fewer, are
not supported: the code-table copy rejects them (section "Code-table checks") and jobs on them
end with ``ok = 0`` without a decode. A job for a code whose header was never written (``n_b =
0``) is not decoded either: it ends at once with ``ok = 0`` (section "Codeword contexts").

An abort does not cut an iteration short: a decoding job ends at its next iteration decision.
An abort during a load ends the job at once, but the combiner still reads and streams the rest
of that job's codeword, which the loader drops (section "Codeword contexts"): the next job waits
for it.
