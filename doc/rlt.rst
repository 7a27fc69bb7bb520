Read-level tracking (bnf_rlt)
=============================

NAND cells drift: retention, read disturb and wear move the threshold-voltage distributions of a
die, so the read reference that the die uses by default moves away from the valley between
them and raw bit errors grow. Read-level tracking measures where the valley lies and moves the
die's read offset there. It counts the ones of one codeword read at several offset sets (a
sweep), forms the differences of consecutive counts (the cells whose threshold lies between two
reference levels) and takes the offset at the smallest difference as the tracked offset of the
die and block group. Reads then send that offset, and the retry ladder starts next to it.

Status: the units ``bnf_rlt_ones`` (ones counter), ``bnf_rlt_valley`` (valley search) and
``bnf_rlt_table`` (tracked-offset table) are in RTL (``rtl/rlt``) with a unit testbench (section
"Verification"), and so is the sweep controller ``bnf_rlt_sweep``. This page specifies their
use in ``bnf_top``: the ones count of every read codeword, the sweep command, the offset step of
tracked reads, the ladder start next to the tracked offset, the update on retry success and the
registers. Section "Not implemented" lists
what of it is not yet in RTL; the parts that are built say so in their sections.

Notation
--------

- Offset set: the four offset bytes written with the read-offset feature (the Registers page,
  "Flash", ``feat_read_offset``), as a retry set is.
- Sweep list: up to 8 offset sets ``RLT_SET[0..n-1]``, ordered by reference voltage, lowest
  first; ``n`` is ``sweep_num`` (section "Registers").
- ``c_k``: the ones count of the swept codeword read at set ``k``.
- ``CNT_W``: count width, ``$clog2(BC_MAX * Z_MAX + 1)`` = 15 at both configurations (a
  codeword of 144 x 128 or 576 x 32 = 18,432 bits).
- Block group: ``block[11:8]`` of the row address (``row[19:16]``), 16 groups of 256 blocks per
  die.
- Offset set index (``oset``, 4 bits, the Channel sequencer page, "Read offset"): 0 .. 7 name
  ``RETRY_SET[k]``, 8 .. 14 name sweep-list entry ``oset - 8`` (``RLT_SET[0..6]``), 15
  (``OSET_DEFAULT``) the die's default (all four bytes zero). Sweep-list entry 7 has no index of
  its own: a tracked offset is the lower entry of a pair and so never 7 (section "Valley
  search"), and a ladder step that would land on entry 7 uses ``RETRY_SET[k]`` instead (section
  "Use in reads and the retry ladder"). Only the sweep's own reads, which carry the offset bytes
  themselves, read at entry 7.

Ones counter (bnf_rlt_ones)
---------------------------

Place. In each PHY adapter's read path (``bnf_phy_rpath``, core clock), on the raw words that the
read FIFO delivers to a slot data-out, before the de-randomizer's XOR: the count is of the raw
bits as the die returned them. A randomized page has about as many ones as zeros whatever its
data, which is what makes the count a measure of the reference voltage. The counter sees one
16-bit word per core cycle (the read path drains the PHY's 16 bits per PHY clock at up to one word
per core cycle, the PHY adapter page), every word of a slot data-out; its codeword-boundary input
is the last word of the read job (one codeword per data-out). Sequencer-sink words (status, ID,
feature bytes) are not counted.

Why the core side and not the bus engine: the count then needs no entry of its own in the
landing and read FIFOs and no second crossing. The words reach the counter in bus order and
unchanged, so the count is the same as in the PHY clock domain.

Carrying the count. The count is valid 4 cycles after the codeword's last word has been taken.
It goes into a two-entry count FIFO beside the codeword-report FIFO; both are pushed once per
codeword in the same order, and a report leaves on ``ph_cw`` only when the count FIFO also has an
entry: ``ph_cw_ones[CNT_W-1:0]`` is the report's count. The report's push already waits for the
buffer's acceptance of the last buffer word (at least one cycle after the last PHY word), so the
count adds at most three cycles to a codeword's report. The recovery controller receives the
count with every report (it does not use it); a sweep read's report goes to the sweep controller
(section "Sweep command"). Reset clears both FIFOs and the accumulator together.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - word stream (in)
     - ``on_in_valid``, ``on_in_data[15:0]``, ``on_in_last``
     - one PHY word per cycle with ``valid``; ``last`` marks a codeword's last word
   * - count (out)
     - ``on_cnt_valid``, ``on_cnt[CNT_W-1:0]``
     - a one-cycle pulse per codeword: the number of ones of its words

Stages: O1 registers the word; O2 and O3 are ``bnf_popcount`` (16 bits, two 8-bit leaves and one
adder); O4 adds the word's count into the accumulator, and at the last word writes the sum to
the output register and clears the accumulator. Latency 4 cycles from the last word to
``on_cnt_valid``; one word per cycle, any number of words per codeword (at least one). The sum
saturates at ``2^CNT_W - 1`` (unreachable when ``CNT_W`` covers the codeword; the checker flags
it). Reset clears the accumulator: a codeword cut by reset is not counted.

Sweep command
-------------

A maintenance command of the erase/maintenance ring, opcode ``09h`` read-level sweep
(descriptor words as the Interfaces page, "Descriptor"):

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - ``[7:0]`` 09h, ``[31:16]`` command id
   * - 1
     - ``[19:0]`` row, ``[31:24]`` die, as a read
   * - 2
     - ``[2:0]`` codeword of the page (``cw_start``), ``[7:4]`` ``cw_count`` = 1, ``[9:8]`` code
       (for the data-out length only)
   * - 4, 5
     - result host address (32 bytes, aligned to 32), or 0: no result area
   * - 8
     - ``[16]`` apply: write the chosen offset to the tracked-offset table
   * - others
     - reserved (zero)

Validation (queue manager): a sweep on another ring, ``cw_count`` other than 1, a codeword at or
above ``CW_PER_PAGE``, a code that is not loaded, a result address not aligned to 32 or with
bits set above ``AXI_AW``, or a nonzero reserved field (word 2 ``[23:16]``, word 3, words 6-7,
word 8 other than ``[16]``, and the reserved fields of every descriptor) completes with INVALID,
nothing sent to NAND. The queue manager sends a valid sweep to the scheduler as kind
``OPK_SWEEP`` with the apply flag in bit 0 of the command's feature data (``qm_cmd_fdata[0]``,
which a sweep does not otherwise use); the result address stays in the tag table (the data
host address field), where the DMA's result writer looks it up.

Scheduler. The sweep is queued in the die's erase/maintenance class and keeps same-block order
like an erase (it reads the block, so a program or erase of the block submitted after it waits for
it). It is never paired, chained into a cache read or suspended; it does not suspend a program or
erase of its die (it is not a read for the suspend rule): a sweep to a die that holds a suspended
program waits until the program has been resumed and finished, like any erase/maintenance
command. It is issued as one die operation, kind ``OPK_SWEEP`` (``4'd10``), with ``nreads = 1``
(the field is two bits wide); the sequencer takes ``sweep_num`` when its engine loads the
operation, a few cycles after issue (values above 8 act as 8).

Sequencer. The channel's sweeps collect their counts one at a time: the engine that loads a
sweep first takes the channel's sweep token (``CX_SETUP1``; the lowest requesting engine gets a
free token) and keeps it until it is idle again, so a sweep of another die of the channel waits
there. It then runs ``n = sweep_num`` page reads of the one codeword: for ``k = 0 .. n-1`` in that
order, the set-features of ``RLT_SET[k]`` (always sent, whatever the die's current set; the
generator takes the bytes of entry ``k``, entry 7 included), 00h-30h, the wait for ready and the
data-out of codeword ``cw_start`` into the slot, which is reserved (one slot, read pool) before
the first data-out and kept for the following reads. Each sweep read's offset step makes the
die's current offset ``unknown``, so the die's next read sends its own set (the tracked offset
of its block group, or the default). The read job of each data-out carries a sweep flag
(``cs_uop_sweep``, kept with the read job and the codeword report in the PHY adapter,
``ph_cw_sweep``): ``bnf_top`` routes that report, with its count, to the sweep controller
instead of the recovery controller, and the report is always taken. The slot is rewritten by
the next read of the sweep and freed by the engine (``cs_free``) after the last read. The
engine then asks the sweep controller for the result (``cs_sw_go`` with die, block group,
``n``, apply and tag; the collection was started at the first read, ``cs_sw_start``) and waits
in ``CX_SWRES`` until the result comes back; its done carries the result's status and word 1.
``sweep_num = 0`` asks for the result without a read. A busy time-out is answered as for a read
(die reset, retry of the whole sweep from ``k = 0`` up to the retry count, the collection
restarted, then TIMEOUT with the die offline); the busy limit is ``cfg_to_read``. A sweep to an
offline die completes with DIE_OFFLINE without a bus cycle (the scheduler's offline rule, or the
engine's at load).

Sweep controller (``bnf_rlt_sweep``, in ``bnf_top``). One sweep at a time per channel is in
flight (a channel's sweeps are serialized by the sequencer's sweep token; the controller holds
one collection register per channel): it collects the ``n`` counts in order (count ``k`` at
position ``k``), then, on the channel's go, hands them to ``bnf_rlt_valley`` with the tie rule
(``tie_hi``, the register's value at the go) and the channel as tag. The channels' collections
reach the one valley unit through a round-robin arbiter and an input register. One valley
result at a time then goes through the output stage: the result area goes to the DMA's result
writer (``bnf_dma_res``), which looks the tag up in the tag table and, with a nonzero address
and no abort mark on the tag, writes the 32 bytes as one burst (ID 10, ``AXID_RLT_RES``) through
the DMA's write port, shared with the slot-to-host writes (the result burst waits until the
slot-to-host bursts before it have sent their W beats, and holds new ones off), and reports after the response (OK, also for address 0; ABORTED when the
tag was marked, nothing written; HOST_WR_ERR on SLVERR or DECERR). Then, unless the report is
ABORTED, when apply is set and ``none = 0``, the controller writes ``{1, idx}`` to the die's and
block group's table entry (through the channel's table write port, after register writes of
RLT_TRK and before updates on retry success), and sends the result to the channel's sequencer,
whose done then becomes the completion. The table write lands a cycle or two after the result
leaves the controller, many cycles before the completion is written. Only a sweep whose reads
all ended reaches the controller, so its status there is OK.

Completion of a sweep: status OK, or the status of a failed read (TIMEOUT, DIE_OFFLINE, ABORTED;
nothing is applied and no result area is written then), or HOST_WR_ERR when the result-area
write got SLVERR or DECERR (the entry is applied then, as word 1 says). Word 1: ``[2:0]`` chosen
index, ``[3]`` none, ``[4]`` applied, ``[11:8]`` ``n``, ``[31:16]`` smallest difference
(saturated to 16 bits); zero for a sweep that failed.
Result area (32 bytes, little-endian): bytes 0 .. 15 ``c_0 .. c_7`` as 16-bit values (zero above
``n - 1``), byte 16 the index, byte 17 ``{applied, none}`` in bits 1 and 0, byte 18 ``n``, byte 19
zero, bytes 20 .. 21 the smallest difference, bytes 22 .. 31 zero; it is written before the
completion.

Abort. An aborted sweep stops at the next read boundary: its remaining reads are not issued, the
counts collected so far are dropped, nothing is applied, no result area is written, and it
completes with ABORTED once its read in progress (if any) has drained. The engine that holds
the sweep marks it when the queue manager's abort broadcast names its tag, and checks the mark
before its first read and after each read's data-out (the read boundaries); the slot is freed
then. An abort that comes after the last read's boundary finds the sweep in the sweep
controller: the result writer's lookup of the tag's abort mark skips the result area and the
apply (the completion is ABORTED, the queue manager's rule for a marked tag). Not covered: an
abort broadcast in the few cycles while the sweep sits in the sequencer's operation register
(before an engine holds it) is not seen by the engine, and one that comes after the result
writer's lookup does not stop the apply; in both cases the completion still carries ABORTED.
Reset under traffic clears the collections, the valley pipeline, the output stage, the result
writer and the sweep tokens with everything else; the table is cleared by reset.

Valley search (bnf_rlt_valley)
------------------------------

With counts ``c_0 .. c_(n-1)`` at sets ordered by reference voltage, the difference
``d_i = |c_(i+1) - c_i|`` for ``i = 0 .. n-2`` is the number of cells whose threshold lies
between references ``i`` and ``i+1`` (the ones count rises with the reference, but noise and a
non-monotonic list can make a difference negative, hence the absolute value). The valley is the
pair with the smallest difference; the chosen offset index is ``i``, the lower set of that pair.
Tie rule (``tie_hi``, registered with each sweep at its input): 0, the lowest ``i`` among the
equal smallest differences wins; 1, the highest wins. With ``n < 2`` there is no difference:
``none`` is set, the index is 0 and nothing may be applied. ``n > 8`` is taken as 8.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - sweep (in)
     - ``vl_in_valid``, ``vl_in_ready``, ``vl_in_cnt[8*CNT_W-1:0]``, ``vl_in_num[3:0]``,
       ``vl_in_tie_hi``, ``vl_in_tag[TAG_W-1:0]``
     - count ``k`` in ``cnt[k*CNT_W +: CNT_W]``; counts at ``k >= num`` are ignored
   * - valley (out)
     - ``vl_out_valid``, ``vl_out_ready``, ``vl_out_none``, ``vl_out_idx[2:0]``,
       ``vl_out_diff[CNT_W-1:0]``, ``vl_out_cnt[8*CNT_W-1:0]``, ``vl_out_num[3:0]``,
       ``vl_out_tag``
     - the chosen index, its difference, the counts and ``num`` as given (for the report)

Stages (no division, no search loop): V0 registers the sweep and its tie rule; V1 forms the
seven differences, each by two subtractions in parallel and a select on the borrow (one
``CNT_W``-bit subtraction per stage), with a valid bit (``i < n - 1``); V2, V3, V4 are a binary
tree of compare-selects over eight leaves (leaf 7 never valid), each node registered, keyed by
``{not valid, d}`` so that an invalid difference never wins; the left input always holds the
lower indices, so the tie rule is the choice between ``<=`` and ``<``. V4 is the output
register. Latency: 5 cycles from the ``vl_in`` transfer to ``vl_out_valid``; one sweep per
cycle; the whole pipeline holds while the output is not taken (``vl_in_ready`` is
``!vl_out_valid || vl_out_ready``).

Tracked-offset table (bnf_rlt_table)
------------------------------------

One entry per die and block group: ``{trk, idx[2:0]}``, ``trk = 0`` meaning "no tracked
offset" (the read uses the die's default, as today) and ``idx`` a sweep-list index. Reset and
``tb_clr`` set every entry to ``{0, 0}``, the default offset. Size: ``NUM_DIES x 16`` entries of
4 bits, 2,048 flops at enterprise-8ch (32 dies) and 256 at boot-2ch (4 dies); flops, because
reset and clear must set every entry at once and the size is far below a RAM macro (a
``bnf_ram_2p`` behind the wrapper with a valid bit per entry in flops is the alternative if a
later release grows the table).

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - clear (in)
     - ``tb_clr``
     - every entry to ``{0, 0}`` (a write of the same cycle still lands)
   * - write (in)
     - ``tb_wr_valid``, ``tb_wr_die[DIE_W-1:0]``, ``tb_wr_grp[3:0]``, ``tb_wr_trk``,
       ``tb_wr_idx[2:0]``
     - always accepted; a sweep with apply and ``none = 0`` writes ``{1, idx}``
   * - read (in)
     - ``tb_rd_valid``, ``tb_rd_die``, ``tb_rd_grp``
     - always accepted
   * - read response (out)
     - ``tb_rsp_valid``, ``tb_rsp_trk``, ``tb_rsp_idx[2:0]``
     - the cycle after the read

``DIE_W = $clog2(NUM_DIES)``. Ordering: a read in the cycle of a write to the same
entry returns the written value, and a read in the cycle of a clear returns the default unless
that cycle's write names the entry, so a response is always the entry as it is after that
cycle. A die index not below ``NUM_DIES`` is ignored by a write and reads as the default (the
checker flags it). The read multiplexer (512 to 1 at enterprise-8ch, nine levels) sits between
the registered address and the response register.

Use in reads and the retry ladder
---------------------------------

Place of the table. The table is split by channel: each channel sequencer holds a
``bnf_rlt_table`` of its own dies (``NUM_DIES = DIES_PER_CH``, die index = the chip-enable index),
so that every channel looks up its operations in the cycle it takes them without a shared read
port. A write names a global die; the top level sends it to the channel ``die / DIES_PER_CH``.
The table's single read port in each channel serves, in priority order: the operation register's
lookup, the update on retry success, the register read of ``RLT_TRK``.

Reads. When the operation register of a channel sequencer takes a read (``OPK_READ``, first read
or re-read), it reads the entry of the read's die and block group; the response arrives the next
cycle, with the operation in the operation register, and the operation's offset set is then
translated (``t`` the entry's index, ``n`` = ``sweep_num``):

.. list-table::
   :header-rows: 1

   * - operation's ``oset``
     - entry
     - offset set sent to the engine
   * - 15 (default: a first read, the soft read's operation)
     - ``trk_en`` and ``trk``
     - ``8 + t`` (``RLT_SET[t]``)
   * - ``k`` in 0 .. 7 (retry step ``k`` of the ladder)
     - ``trk_en`` and ``trk``
     - ``8 + j``, ``j = t + s_k``, ``s = -1, +1, -2, +2, -3, +3, -4, +4``, when ``0 <= j < n``
       and ``j <= 6``; otherwise ``k`` (``RETRY_SET[k]``, as today)
   * - any
     - otherwise (``trk_en`` clear, no tracked offset, not a read)
     - unchanged

The entry is read when the operation is taken; a table write between that cycle and the
operation's dispatch is not seen by that operation. Multi-plane reads use the first plane's
row (both planes are in one block pair, so in one block group). Soft reads keep
``cfg_soft_set``. A chained cache read (``CACHE_NEXT``, ``CACHE_LAST``) keeps the die's set as it
is, as it does today: a chain of first reads that crosses block groups reads every page at the
set of its first read (the scheduler does not look at tracked offsets; such a page may need the
ladder). The engine sends
the set-features of the translated set only when the die's current set differs (section "Offset
step" of the Channel sequencer page, "Read offset"); the data bytes of sets 8 .. 14 are
``RLT_SET[oset - 8]``.

Ladder start. By the translation above, with a tracked index ``t`` the ladder's steps read at the
neighbours of the tracked offset, nearest first; without a tracked offset the ladder is
unchanged. The recovery controller is unchanged in this: it still sends step ``k`` as ``oset = k``.

Update on retry success (``retry_update``). When a re-read's codeword decodes in the ladder
(bit-flip or hard min-sum on retry step ``k``), the recovery controller pulses an update (global die, row,
step ``k``) to the table. The channel holds it in a one-entry register, reads the entry of the
die and block group through the read port when the operation register does not need it, and
computes ``j`` as above: when ``retry_update`` and ``trk_en`` are set, the entry is tracked and
``j`` is valid, it writes ``{1, j}``. A step that used ``RETRY_SET[k]`` (no tracked offset, or
``j`` out of range) updates nothing. An update that arrives while one is held replaces it (the
older is lost; the two are at least one decode apart, so this takes two retry successes of one
channel within the few cycles of the read, which the recovery controller's one-report-per-cycle
pipeline allows only in principle). Because ``j`` is computed from the entry at the update, an
entry changed between the re-read and its success gives ``j`` relative to the new entry.

Registers (0x0E00)
------------------

The register block of the read-level tracking (the Registers page, "Blocks of the next
release's units"); the other offsets of 0x0E00 .. 0x0EFF answer PSLVERR.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0xE00
     - RLT_CTRL
     - RW
     - ``[3:0]`` ``sweep_num`` (8; values above 8 act as 8), ``[4]`` ``tie_hi`` (0), ``[5]``
       ``trk_en`` (0), ``[6]`` ``retry_update`` (0)
   * - 0xE04
     - RLT_CLEAR
     - WO
     - a write pulses ``tb_clr`` of every channel's table (reads as zero)
   * - 0xE08
     - RLT_TRK_SEL
     - RW
     - ``[7:0]`` die, ``[11:8]`` block group: the entry that RLT_TRK reads and writes
   * - 0xE0C
     - RLT_TRK
     - RW
     - ``[2:0]`` idx, ``[3]`` trk of the selected entry. A write sets the entry (firmware restores
       saved tracked offsets after power-up, or removes one with ``trk = 0``). A read returns the
       entry as the channel's table last gave it for the selection: three cycles after a
       RLT_TRK_SEL write at the earliest, later when operation lookups or updates take the
       table's read port in those cycles (each takes one cycle): software lets two other APB
       transfers pass between the RLT_TRK_SEL write and the RLT_TRK read, on an idle channel. A
       die not below ``NUM_DIES`` reads zero and its writes are ignored. An entry of index 7
       (which only software can write; the valley never chooses it) reads at the default set,
       since ``8 + 7`` is ``OSET_DEFAULT``; its ladder steps start at entry 6.
   * - 0xE20 + 4k
     - RLT_SET[k]
     - RW
     - ``rlt_set[k][31:0]``, k = 0 .. 7, ordered by reference voltage; reset: a signed offset
       in the first byte, -4, -3, -2, -1, 0, +1, +2, +3, the other bytes 0

The software header (``sw/bnf_regs.h``) gives the offsets and fields; the driver
(``sw/bnf_drv.h``) has ``bnf_rlt_setup`` (sweep list, tie rule, enables), ``bnf_rlt_get`` and
``bnf_rlt_set`` (one entry through RLT_TRK_SEL and RLT_TRK), ``bnf_rlt_clear`` and
``bnf_desc_sweep`` (a sweep descriptor: die, row, codeword, code, apply, result area; the header
gives word 1's and the result area's fields). The sweep has no counters of its own in the
register file (sweep_num and tie_hi are RLT_CTRL fields).

Die model for the tests
-----------------------

Unit generator: cell ``j`` of a codeword has the threshold
``v = (bit ? -V0 : +V0) + noise(die, row, j) + drift(die, group)``, ``noise`` a deterministic
hash of die, row and bit index mapped to ``-N .. +N``; a read at an offset set whose first byte is
``o`` reads 1 when ``v < o * STEP``, with ``V0 = 64``, ``N = 63``, ``STEP = 8`` and drifts from -24
to +24 (section "Verification").

Top-level NAND model (``bnf_nand_err``, mode ``ERR_RELIAB``): cell ``n`` of a page holds
``V = (1 - 2b) + sigma * g(die, row, n) + drift(die, group)``, ``b`` the stored (randomized) bit,
``g`` a standard normal value from a hash of the seed, die, row and bit, ``drift`` a voltage per
die and block group that the test sets (default 0, which reproduces the model without drift bit
for bit); a read at offset ``o`` (the signed first byte of the read-offset feature) returns 1
when ``V < (o - opt) * step``. A drift of ``D * step`` moves the valley, and so the offset with
the fewest errors, to ``opt + D``: the test's optimum is that offset, and the ones count of a
read at ``o`` counts the cells of both distributions below the reference. The other modes
(``ERR_FIXED``, ``ERR_ZERO``) ignore the drift.

Parameters and checks
---------------------

``bnf_rlt_ones``: ``CNT_W`` (5 to 24). ``bnf_rlt_valley``: ``CNT_W`` (5 to 24), ``TAG_W``
(at least 1). ``bnf_rlt_table``: ``NUM_DIES`` (2 to 256; in ``bnf_top`` it is ``DIES_PER_CH``),
``OSET_W`` (3: eight sets). Checked at elaboration. Bound checkers
``dv/checkers/bnf_rlt_*_chk.sv`` (file list ``dv/checkers/rlt_chk.f``): the valley output is held
stable until taken, the input side's hold rule, the output index names a valid difference and
is the smallest, no count saturation, no table access with a die out of range, known control
outputs after reset.

Verification
------------

Unit testbench ``dv/unit/rlt`` (``make test-rlt``; tests ``rlt-<cfg>-<test>-<seed>`` in ``make
test``), built per configuration (``NUM_DIES`` 32 or 4). Expected values come from
``dv/unit/rlt/gen_rlt_vectors.py``, written from this page without the RTL: it reads the swept
codewords of the die model above at each set of a sweep list, writes their 16-bit words and
ones counts, and the valley of each sweep (the differences, the absolute value, the tie rule)
into ``dv/tests/cases/rlt_vectors.txt``; directed sweeps add ties (both rules), monotonic and
all-equal counts, counts that fall, ``n`` from 0 to 8, and the largest count. The table is
checked against a reference array in the testbench written from section "Tracked-offset
table" (write, clear, bypass ordering, out-of-range dies are not driven). Tests: ``rlt_units``
(every vector, random gaps on the streams, random backpressure on the valley output, random
table traffic) and ``rlt_reset`` (reset in the middle of a codeword's words and with sweeps in
the valley pipeline, then every vector again). ``make lint-rlt`` runs Verilator ``-Wall`` per
unit and slang with the checkers at both configurations; ``make elab-rlt`` the elaboration
checks of ``make elab`` on each unit.

Top level (``dv/tests``, both configurations). The NAND die model's drift (section "Die model for
the tests") and the reference model's tracked-offset table (``bnf_tlm_model``: the first read's
set, each ladder step's set, the update on retry success, the ones count of a read's raw bits)
are written from this page; the scoreboard checks every array read's offset and feature bytes
against the model, and that each change of them was preceded by its set features. A monitor
bound to ``bnf_top`` (``bnf_ones_mon``) records every ``ph_cw`` report with its ones count, which
the tests compare with the model's count at the read's offset. Tests:

- ``read_level_track``: four dies, each with one block group of its own drift (-3, -2, +2, -1
  offset steps) and one page of two codewords; every page read with no tracked offset, then
  with each group's entry set through RLT_TRK to the model's optimum; no read-offset set
  features in the first round (the dies are at the default) and exactly one per die in the
  second; the share of codewords that bit-flip decoding corrects at tier 0 printed before and
  after (``MEASURE``; it must rise); RLT_CLEAR, then every entry reads back empty; the decode
  counters.
- ``read_level_retry``: a group tracked at entry 4 with a drift that the model finds to need the
  ladder; with ``retry_update`` the entry read back through RLT_TRK after the read is the step's
  entry the model predicts, and a later read of another page of the group starts there; a second
  group through the ladder with ``retry_update`` clear keeps its entry.

- ``read_level_sweep_smoke`` (boot-2ch and enterprise-8ch): one sweep of codeword 1 of one page
  in a block group drifted by -2 offset steps, eight sets, apply and a result area; the
  expected counts are the reference model's ones counts of the codeword at the eight offsets
  (from the die model's cells), the valley, word 1 and the result area are computed by the test
  from this page's rules; it also checks the eight array reads' offsets and feature bytes in
  the die's log, the eight reports' counts, and the entry read back through RLT_TRK; the test
  builds its expectation of the completion itself, from this page's rules.
- ``read_level_sweep``: five block groups with different drifts, one sweep each with apply and a
  result area, against the reference model's prediction of the sweep (``bnf_tlm_rlt``: the ones
  counts from the die model's cells at each set, the differences, the valley with the tie rule,
  word 1, the 32 result bytes, the table entry); each tracked offset within one step of the
  offset with the fewest raw errors of the cells (computed without the valley search); the
  first-tier bit-flip share of the groups' reads before and after (``MEASURE``; it must rise);
  a sweep without apply over five sets with the tie rule high; a sweep of one set (none).
- ``read_level_sweep_err`` (five parts): invalid sweeps (INVALID, no bus cycle), abort once the
  first array read is on the die and while queued behind an erase (ABORTED once, nothing
  applied, no result area), a sweep to an offline die (DIE_OFFLINE, no bus cycle), a sweep
  behind a program suspended for a read (its first array read after the program's end), and a
  reset with sweeps in flight (no stale completion or result area, every entry empty).

Not tested at the top level: time-outs of a sweep, ``sweep_num`` of 0 or above 8, an abort after
the last read, ties in the top-level counts, result-area write errors, several channels at once, a tracked offset with cache-read chains across block
groups, multi-plane reads with a tracked offset, abort and reset with an update held in a
channel.

Measured
--------

``make test-rlt`` (both configurations, every test of section "Verification" on its seeds; the
RTL of this page, 19 December 2026): every run passes. From the ``MEASURE`` lines (the same at
both configurations): the ones count 4 cycles after the cycle of a codeword's last word; the
valley 5 cycles after its sweep's transfer when the output is taken at once; each run checks
85 codewords (24 full codewords of the die model, 18,432 bits each), 213 sweeps and about 18,000
table reads. ``make lint-rlt`` and ``make elab-rlt`` pass at both configurations (they also run
within ``make lint`` and ``make elab`` until the units are wired).

Top level (RTL of 20 December 2026, fixed seeds, from random initial state with assertions on;
CPU seconds on a loaded shared machine): ``make test-top-read_level_track-<cfg>`` passes at
both configurations: tier-0 bit-flip share 6 of 8 codewords before tracking and 8 of 8 with
the tracked offsets, 16 ones counts and 8 array reads' offset sets checked (152 s of CPU at
enterprise-8ch, 41 s at boot-2ch); ``make test-top-read_level_retry-<cfg>`` passes at both:
the ladder decodes at step 0 (entry 3, next to the tracked entry 4) and the update writes entry
3, the next read of the group starts there, the group with the update off keeps entry 4 (120 s
and 75 s of CPU). The ones count adds up to three cycles to each codeword report; boot-2ch
``recovery_tiers`` passes on this RTL in 3,024,094 core cycles (the Test plan page gives
3,015,220 for an earlier tree; the difference has not been broken down). No fault has been inserted by hand
into the wiring yet.

Sweep (RTL of 20 December 2026, the same conditions): ``make
test-top-read_level_sweep_smoke-boot`` passes (seed 53): the eight ones counts of codeword 1
(18,432 bits) at offsets -4 .. +3 are 9,249, 9,274, 9,284, 9,296, 9,319, 9,370, 9,482 and
9,690, as the reference model computes them; the sweep chose entry 1 (offset -3, smallest
difference 10) for a drift of -2 steps, wrote it to the table and the result area, and
completed 41,955 core cycles after its submission (eight reads at a die-model tR of 600 PHY
cycles). ``make test-top-read_level_sweep_smoke-enterprise`` passes (seed 53): counts 9,255,
9,276, 9,285, 9,298, 9,319, 9,373, 9,514 and 9,753 (codeword of 144 x 128 bits), entry 1
(smallest difference 9), completion 41,955 core cycles after submission (59 s of CPU).
``read_level_track``, ``read_level_retry``, ``program_read`` and ``multiplane_erase`` pass at
boot-2ch on this RTL (the last two and ``read_level_retry`` on the RTL before the DMA's final
write-port merge), and ``read_latency`` measures 354 core cycles at enterprise-8ch and 2,546 at
boot-2ch (``make test-top-read_latency-<cfg>``). Not run on this RTL: the other top-level tests at enterprise-8ch, and the
sweep paths other than the smoke test's (section "Verification").

Faults inserted by hand into a copy of the RTL, each run against test ``rlt_units`` seed 1 at
enterprise-8ch (not in ``make mutants``): the tie rule inverted, the absolute value dropped,
difference ``n - 1`` taken as valid, the valley search's faults; the table's write forwarding
removed, its clear forwarding removed; the ones accumulator not cleared at a codeword's last
word. Each fails the test: the valley and accumulator faults stop the run at a bound checker,
the table faults fail the testbench's comparison with the table reference.

Not implemented
---------------

Built and wired at both configurations: the ones counter in each PHY adapter's read path with
``ph_cw_ones`` on every codeword report; the per-channel tables with the lookup at operation
take, the offset-set translation (tracked first reads, ladder steps next to the tracked
offset) and the sequencer's offset step with the sweep-list bytes; the update on retry success
from the recovery controller; the registers of section "Registers (0x0E00)" and the software
header and driver calls; the sweep command of section "Sweep command" (the queue manager's
decode and validation of 09h, the scheduler's ``OPK_SWEEP`` in the erase/maintenance class,
the sequencer's sweep token, reads and result wait, the sweep flag through the PHY adapter,
the sweep controller ``bnf_rlt_sweep`` with the valley search, the apply and the DMA's result
writer), and the driver call ``bnf_desc_sweep``. Not built or not run:

- The recovery controller does not take ``ph_cw_ones`` (it has no use for it; the port stops at
  ``bnf_top``).
- No bound checker for ``bnf_rlt_sweep``, ``bnf_dma_res`` or the sequencer's sweep token (the
  engine's checker knows the new state and the sweep's slot release only).
- No sweep counters in the register file.
- A cache-read chain across block groups reads at its first read's set (section "Use in reads
  and the retry ladder").
- A layout of ``bnf_chseq`` with the tracked-offset table (``bnf_rlt_sweep`` is laid out; its
  synthesis and that of the sequencer and the PHY adapter meet setup before placement, ``make
  synth``).
