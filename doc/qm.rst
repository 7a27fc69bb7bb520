Queue manager (bnf_qm)
======================

``bnf_qm`` takes commands from the four submission rings in host memory, gives each a tag,
validates it, hands valid commands to the die scheduler (``qm_cmd_*``) and program staging to
the DMA (``qm_h2s_*``), collects the pieces of every command, and writes completions out of
order into the completion ring. It also aborts commands by id and feeds the error log, the
per-die counters and the error and completion events of the register file. Interfaces and
formats: the Interfaces page (sections Descriptor, Completion entry, Status codes and
Unit-to-unit interfaces); registers: the Registers page.

The RTL is in ``rtl/qm/``, one submodule per function, each with a bound checker
``dv/checkers/bnf_qm*_chk.sv``:

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bnf_qm``
     - top: wiring only
   * - ``bnf_qm_fetch``
     - ring pointers, descriptor bursts on ``qf``, prefetch buffer
   * - ``bnf_qm_wrr``
     - weighted round robin over the rings (fetch and tag allocation)
   * - ``bnf_qm_intake``
     - free-tag list, per-ring tag reserve, descriptor read, decode and validation
   * - ``bnf_qm_ttab``
     - tag-table storage: completion fields and host addresses (two-port RAMs), flops
   * - ``bnf_qm_disp``
     - command and staging queues, output register, drop of aborted commands
   * - ``bnf_qm_piece``
     - per-tag piece tracking, status precedence, read summary, completion queue, events
   * - ``bnf_qm_abort``
     - command-id compare, abort marks, broadcast
   * - ``bnf_qm_cpl``
     - completion writer on ``qc``, ring tail and phase, lost entries, error-log records

Parameters: ``NUM_CH``, ``DIES_PER_CH``, ``NUM_TAGS`` (power of two, 4 to 256), ``PREFETCH``
(power of two, 2 to 16), ``AXI_DW`` (64 or 128), ``AXI_IDW`` (4), ``AXI_AW``, ``NUM_CODES``.

Block diagram
-------------

::

   cfg_sq_* --> bnf_qm_fetch --qf AR/R--> AXI master
                  | prefetch RAM (4 rings x PREFETCH x 256 bits), per-entry error/reserved flags
                  v
   free list --> bnf_qm_intake (grant: WRR + reserve rule, read 256/AXI_DW beats, decode)
                  | tw_* (tag-table write)                    | dp_* (valid commands)
                  v                                           v
            bnf_qm_ttab   bnf_qm_abort   bnf_qm_piece <--fc-- bnf_qm_disp --> qm_cmd_*, qm_h2s_*
            (RAMs, flops) (cid flops)    (records)
                  ^            |   marks    ^   ^  sd_done_*, rc_cw_*
     ds_tt_tag ---+            v            |   completion queue (tags)
                          qm_abort_*        v
                                       bnf_qm_cpl --qc AW/W/B--> AXI master
                                            |--> free tag (to the intake), qm_log_*, ev_cmpl

Ring fetch
----------

Each ring has its base (64-byte aligned; the low six bits are ignored), size, tail level
(SQ_TAIL), a fetch pointer (next slot to request), a head (next slot whose data has not
arrived; SQ_HEAD) and a consumer slot (the oldest prefetched descriptor). A ring is active
while ``cfg_enable`` is set, its size is at least 2, and tail and fetch pointer are below the
size; a size of 0 resets its slot pointers to 0 (SQ_TAIL keeps its value: write it 0 as well;
reconfigure a ring only while it is idle).

Stage 1 registers per ring the burst limit: the descriptors before the tail (or, when the tail
has wrapped, before the ring end), the free prefetch entries, and the largest burst (16 beats:
4 descriptors at 128 bits, 2 at 64 bits); and the descriptor address ``base + 64 * fetch
pointer`` (one adder per ring). Stage 2 arbitrates (``bnf_qm_wrr``), applies the 4 KiB limit
(``64 - address[11:6]`` descriptors), and loads the AR register: ID = ring, length = the
descriptors times ``512 / AXI_DW`` beats. The prefetch entries are reserved at issue, so R beats
are always accepted (``qf_r_ready = 1``). A ring just issued sits out one cycle while its
stage-1 values catch up with the new fetch pointer, and a new burst is issued only after the
previous AR was accepted.

R beats are registered, then the first ``256 / AXI_DW`` beats of each descriptor (words 0-7)
are written to the prefetch RAM (``bnf_ram_2p``, ``4 * PREFETCH * 256 / AXI_DW`` words of
``AXI_DW`` bits) at ``{ring, entry, beat}``; of the remaining beats (words 8-15), word 8's
bits [16:0] (XOR mode, stripe context, member count, sweep apply) go to flops per entry, a
nonzero word 10 or 11 (the member-list address) sets the entry's list-address flag, the list
address bits ``[AXI_AW-1:8]`` go to flops per entry with a flag for an address that is not
256-byte aligned or has bits set above ``AXI_AW``, and every
other nonzero bit (word 8 [31:17], word 9, words 12-15) sets its reserved-nonzero flag; a
SLVERR/DECERR on any beat sets its fetch-error flag; and word 0's opcode, taken from the first
beat, sets its program flag (``pf_prog``: opcode ``DOP_PROGRAM``), which the intake's grant
uses for the staging window (see Tag allocation and decode). The intake takes these flags and
word 8's bits with the grant, so it reads only words 0-7 from the RAM. Beats of different
rings may interleave; each ring counts its own beats and entries. The last beat of a
descriptor advances the head. An entry is read only after it has arrived and
written only after it was released, so the RAM ports never meet on one address.

Weighted round robin: a round gives ring ``r`` up to ``sq_weight[r]`` descriptors (a weight of
0 counts as 1); the lowest requesting ring with credit left is served (host reads first); when
no requesting ring has credit the round ends and all credits refill in the same cycle.

Tag allocation and decode
-------------------------

The free list (``bnf_fifo_sync`` of ``NUM_TAGS`` tags) is filled with every tag after reset.
The intake counts the tags held per ring and, separately, those held by member reads of the XOR
rebuild engine; the rebuild reads themselves count on their rings. The unused reserve of a ring
is ``max(sq_tag_resv - held, 0)``; the engine has a reserve of one tag while a rebuild read is
in the intake (from its grant), the engine or its job register, unused while no member read
holds a tag. The rings' reserves must add up to less than ``NUM_TAGS``.

- Ring ``r`` may take a tag only while the free tags outnumber the other rings' unused reserves
  plus the engine's; when its oldest descriptor is a rebuild read and no rebuild read is in the
  intake, the engine or its job register, only while they outnumber the other rings' unused
  reserves by two (the rebuild read's tag and the engine's reserve).
- A member read may take a tag when no other member read holds one (any free tag), and
  otherwise only while the free tags outnumber the four rings' unused reserves.

Under these rules the free tags cover all unused reserves, the engine's included (they add up
to at most ``NUM_TAGS``), apart from the two cases below, so a ring below its reserve and an
engine without a member read find a tag at once; without rebuild reads the rule is the rings'
alone. This is why no rebuild can
deadlock on tags: a rebuild read holds its tag while it waits for its member reads, but its
first member read never waits for a tag, and a member read ends without needing another tag
(it is a read through the scheduler, the recovery ladder and the DMA), so the member reads run
one after another at least. Two cases leave the free tags one below the reserves while a first
member read holds its tag: a rebuild read taken within its ring's reserve with two or more of
it unused (the member read then holds a tag of that ring's reserve), and a reserve raised while
tags are held. The first member read still takes any free tag, and every tag but those of the
two rebuild reads in the engine and its job register belongs to a command that ends without
the engine.

Stage 1 registers the unused reserves (from the held counts) and, alongside them, the free
count; stage 2 compares the two and registers the permissions. Both operands of the compare
therefore describe the same cycle: a free of a tag of a reserving ring raises the free count
and that ring's unused reserve together, and seeing only the raised free count would let
another ring take that reserve. An older but consistent snapshot is safe, and the intake's
next grant comes at least five cycles after the last one, when the stages hold the effect of
that grant. Among the rings that hold a descriptor, pass the rule and are not held back by
their oldest descriptor (below), ``bnf_qm_wrr`` with the ring weights picks one.

A ring is held back by its oldest descriptor, from the fetch's per-entry flags: one with XOR
mode 3 (a rebuild read) while the rebuild engine's job register is full (``rj_full``), and a
program (``pf_prog``) while the dispatch's staging window is full (``dp_stg_full``, see
Dispatch). The other rings are granted meanwhile, so a host read with a reserved tag is taken
in and dispatched at once whatever the programs' staging does, and a ring held back keeps its
descriptors in order (a descriptor behind a held program waits with it). The window drains
as the DMA takes staging jobs, which waits for write-pool slots, host data and the encoder,
never for a descriptor that the intake has not taken: a parity program waits only for member
programs ahead of it in staging order, which have been taken in before it.

Member reads of the XOR rebuild engine (the Cross-die XOR parity page, "Tags of member reads"):
in IDLE a request of the engine (``mr_valid``) is granted before the rings when a tag is free
and the rule above lets the engine take one; it reads no prefetch entry but passes through READ
and LAST all the same (so grants stay five cycles apart), and DEC writes the tag table and the
dispatch push from the request: a read of the rebuild's ring with the entry's die, row and code,
command id FFFFh, no host addresses. Its free comes from the completion writer marked as a
member read's (``fr_member``), so it counts off the engine's tags.

The free list is checked by ``bnf_qm_intake_chk`` with a shadow bit per held tag (set by the
tag-table write that hands the tag out, cleared by its free) and proved by SymbiYosys
(``dv/formal/bnf_qm_intake.sby``; Test plan page, "Formal proofs"): no tag is handed out or in
flight while held, and free, in-flight and held tags always add up to ``NUM_TAGS``.

Every descriptor takes a tag, invalid ones included, so that every completion goes the same
way. The intake reads the granted descriptor beat by beat (``pf_rd_*``, one cycle latency),
releases the entry with the last read, decodes it in one registered stage and writes the tag
table (``tw_valid``, one pulse) in the first cycle of WRITE, together with the dispatch push
for a valid command. States: ``IN_INIT`` (fill the free list), ``IN_IDLE``, ``IN_READ``,
``IN_LAST``, ``IN_DEC``, ``IN_WRITE``; a descriptor takes ``3 + 256 / AXI_DW`` cycles (5 at
enterprise-8ch, 7 at boot-2ch).

Validation follows the Interfaces page, section Descriptor: unknown opcode; die not below
``NUM_CH * DIES_PER_CH``; a read with ``cw_count = 0`` or ``cw_start + cw_count >
cw_per_page``; a program with ``cw_start != 0`` or ``cw_count != cw_per_page``; for reads and
programs a code not below ``NUM_CODES`` or not loaded (``rg_code_loaded``), a data address not
aligned to ``AXI_DW / 8`` bytes, a metadata address not aligned to 32 bytes, or an address with
bits above ``AXI_AW``; a nonzero reserved field (word 0 [15:10], word 1 [23:20], word 2 [3],
[15:10], [31:24], word 8 [31:17], words 9 and 12-15); word 8 and the list address against the
rules of the Cross-die XOR parity page, section "Descriptor and completion fields" (word 8 [16],
apply, is allowed on read-level sweeps only); for a sweep (09h) the rules of the Read-level
tracking page, "Sweep command" (the erase/maintenance ring, ``cw_count = 1``, ``cw_start`` below
``cw_per_page``, a loaded code, a result address aligned to 32 bytes within ``AXI_AW`` or 0,
word 2 [23:16], word 3 and words 6-7 zero); a sweep goes to the scheduler as ``OPK_SWEEP`` with
apply in ``qm_cmd_fdata[0]`` and its result address in the tag table's data address. A valid
rebuild read (XOR mode 3) is written to the tag table as a read but goes to the XOR rebuild
engine's job register (``rj_*``) instead of the dispatch (a ring whose oldest descriptor has
XOR mode 3 is held back while that register is full, see above). The staging queue carries a
program's XOR mode, context and count to the DMA (``qm_h2s_xmode``, ``xctx``, ``xcnt``). The
code and the addresses of other commands are not checked. An invalid descriptor completes with
INVALID; one with a fetch error completes with FETCH_ERR and command id FFFFh, row and die 0,
naming its ring and slot.

Tag table
---------

``bnf_qm_ttab`` holds, per tag: command id, ring, slot, ring head after the descriptor, row and
die (78 bits, ``bnf_ram_2p`` read by the completion writer); the data and metadata host
addresses (``2 * AXI_AW`` bits, ``bnf_ram_2p`` read by the DMA lookup); cw_start and the die
index in flops (for the piece tracker and the lookup). The lookup (``ds_tt_tag`` every cycle,
``qm_tt_*`` one cycle later) does not read the RAM when the same tag is being written; it
returns the written addresses instead. ``qm_tt_aborted`` is the tag's abort mark.

Dispatch
--------

A valid command goes to the command queue (2 entries) and, for a program, its staging job to
the staging queue; both leave in allocation order. The staging queue holds tags, ``NUM_TAGS``
entries (``bnf_fifo_sync``), and the jobs' fields (host addresses, ``cw_cnt``, code, XOR mode,
context and count) sit in a ``bnf_ram_2p`` of ``NUM_TAGS`` words indexed by tag, written with
the push. A queued program holds its tag until its staging has settled (Die scheduler, rule
7), so the queue has room for every push: the dispatch takes a command whenever the command
queue has room, and no descriptor waits in the intake for a program's host data or buffer
slots.

The staging window bounds how far programs run ahead of their staging: ``dp_stg_full`` is set
while 8 jobs (``NUM_TAGS`` if fewer) wait for the DMA in the staging queue and the head
register, and the intake then grants no ring whose oldest descriptor is a program, only the
other rings (see Tag allocation and decode). A program therefore enters the scheduler's queues
with at most 7 jobs ahead of it in the window and the DMA's two job records (the DMA stages in
allocation order), not as soon as a tag is free. The flag is decoded from registers: a queue
count of 8 or more, or of 7 with the head register valid. The intake pushes at most one
command per descriptor; its next grant comes at the earliest in the cycle after the push, when
the count holds that push, and between a grant and its push the window can only drain. So a
program is never pushed into a full window (``bnf_qm_disp_chk`` asserts it) and the window
never holds more than 8 jobs. The command queue feeds the ``qm_cmd_*`` register;
``qm_h2s_*`` comes from the staging head register (the popped tag) and the RAM word read with
the pop, held until the DMA takes the job: a program pushed in cycle ``t`` is offered on
``qm_h2s_*`` from ``t + 2``. A non-program command whose tag is
aborted while it waits in the command queue is not sent: it goes to the piece tracker as a
forced completion and completes with ABORTED. A program is always sent, because its staging job
may already be with the DMA and the scheduler reports the staging result.

Pieces and status
-----------------

``bnf_qm_piece`` keeps per tag: open flag, array-result flag, codeword reports received and
expected (``cw_cnt`` for a valid read, 0 otherwise), status, word 1 (read summary or the
``sd_done`` data), failed-codeword mask. A command completes once its ``sd_done_*`` and all its
``rc_cw_*`` reports are in, or at once for an invalid or fetch-error descriptor, or on a forced
completion.

A read whose ``sd_done`` status is not OK (TIMEOUT or DIE_OFFLINE from the sequencer, or the
ABORTED or DIE_OFFLINE of an entry that left the scheduler without an operation) completes on
that ``sd_done`` alone: every codeword counts as failed (mask bits ``0 .. cw_cnt - 1`` set), and
word 1 holds no decode summary (zero). No ``rc_cw_*`` report can follow for such a read, because
none of its codewords reached the recovery controller: a read's data-out follows its last busy
wait, a time-out ends the operation before any data-out (the die reset and the retries start
again from the read command), an offline die or a scheduler leave issues no operation at all,
and an abort does not touch an operation already on the die (its ``sd_done`` then carries the
die's status, OK, and the recovery controller reports every codeword with ABORTED). The
checker asserts that a failing ``sd_done`` never follows a codeword report of the same command.
A multi-plane read keeps this per plane: each tag's ``sd_done`` status is
that of its own plane.

- The status keeps the report whose code ranks highest in the precedence of the Interfaces
  page, section Status codes (ABORTED, FETCH_ERR, INVALID, DIE_OFFLINE, TIMEOUT, INT_DATA_ERR,
  PROG_FAIL, ERASE_FAIL, HOST_RD_ERR, HOST_WR_ERR, UNCORR, then OK; an unknown code ranks with
  UNCORR).
- The read summary: most iterations, highest tier (TIER_NONE, a codeword not decoded, does not
  count), most retry steps, OR of the CRC-mismatch flags, OR of the "corrected by BCH" flags
  (word 1 ``[13]``, error log record ``[87]``), flips summed and saturated at 65,535.
  Bit ``i`` of the mask is set for a codeword report whose status is not OK, with
  ``i = cw - cw_start``.

The XOR rebuild engine's reports of its rebuild tag (``xd_*`` as an array result, ``xc_*`` as
codeword reports) share the ``sd_done`` and ``rc_cw`` inputs with the scheduler and the recovery
controller, ahead of them; they raise the error events of their statuses but no per-die counter
event (the member reads' own reports count on the members' dies). An array result INVALID (an
invalid member-list entry) completes the rebuild with an empty failed mask, as for an invalid
descriptor; its other failing array results (HOST_RD_ERR, ABORTED) fail every codeword as any
read's.

Pipeline: P0 arbitrates one event per cycle, fixed priority: allocation (always granted),
forced completion, array result, codeword report (``sd_done_ready`` and ``rc_cw_ready`` are the
grants); P1 reads the tag's record through the per-tag multiplexers, or takes P2's new record
when P2 holds the same tag (back-to-back reports of one command); P2 computes and writes the
record, and a completing tag is pushed into the completion queue (``NUM_TAGS`` entries: it
never fills). An event of a tag that is not open changes nothing (the checker reports it).

Events: each applied report raises the ERR_STATUS event of its status (FETCH_ERR,
INVALID, HOST_RD_ERR, HOST_WR_ERR, UNCORR, PROG_FAIL or ERASE_FAIL, TIMEOUT, DIE_OFFLINE,
INT_DATA_ERR) and, for PROG_FAIL, ERASE_FAIL, UNCORR (per codeword) and TIMEOUT, a per-die
counter event ``qm_cnt_*``; all are registered pulses, at most one per cycle.

Abort
-----

Member reads of the XOR rebuild engine are left out of the command-id compare; the engine
aborts them by tag (``xa_*``), which enters S2 in a cycle when no command-id request is there,
and is marked and broadcast like any abort without changing ``sts_abort_found``.

An abort request compares ``cfg_abort_cid`` with the command id of every tag in parallel
(``NUM_TAGS`` 16-bit compares, registered), then picks the lowest open, unmarked tag that
matches (priority encoder, registered), then marks it unless it completes in that same cycle,
and broadcasts ``qm_abort_valid`` / ``qm_abort_tag`` from a register: three cycles after the
request. ``sts_abort_found`` tells whether the last request found a tag, ``sts_abort_busy`` is
high while one is in the pipeline. A command is found only while it is open: not yet allocated
(still in a ring or the prefetch buffer) or already fully reported, it is not. The completion of
a marked tag carries ABORTED; the units drop their work and still report (with ABORTED), so
the command completes exactly once. A command aborted before it left the dispatch is dropped
there (see Dispatch). A command that was offered to the scheduler but not yet taken when the
broadcast passes runs normally and completes with ABORTED.

Completion writer
-----------------

A member read of the XOR rebuild engine (``xr_member_vec``) writes no entry and no log record:
in READ its tag is freed and its status and word 1 go to the engine (``mc_*``). The rebuild
read's own tag (``xr_rb_vec``) completes REBUILT where its record holds OK, with the engine's
failing member index in word 3 ``[23:16]`` and record ``[95:88]`` (FFh when ABORTED), and its
issue is signalled to the engine (``rc_taken``). Every other command has 00h there.

``bnf_qm_cpl`` takes tags from the completion queue in completion order: IDLE (pop, read the
tag table and the record), READ (build the 16-byte entry and the 96-bit log record), ISSUE
(wait for ring space, an outstanding slot and, for a failed command, log room), SEND (AW and
W). The entry goes to ``cq_base + 16 * tail`` (the base's low four bits and bits above
``AXI_AW`` ignored) with ID 4. The phase starts at 1 and inverts when the tail wraps to 0. The
ring is full while ``tail + 1 = head`` (CQ_HEAD): the entry waits. A ring size below 2 holds
every entry (from the cycle the size drops; an entry issues at the earliest in the third cycle
of a raised size); a size of 0 resets tail and phase; CQ_HEAD keeps its value. Ring state is
taken when the entry issues, not when it is built: its address from the tail and its phase bit
from the phase of that cycle, so an entry held across a reset is written at the new tail with
the new phase. Every other field comes from the command (the tag table and its record). An
entry that has issued before a reset is written at its old place (at 64 bits both writes).

The phase bit is made visible last, so a host that sees a new phase in word 0 finds the whole
entry written, whatever the interconnect does with the beats of a burst:

- 128-bit port: the entry is one single-beat write (``awlen = 0``) of a 16-byte aligned,
  full-width beat; the host sees it whole where the interconnect and memory give a bus-width
  beat single-copy atomicity (an integration requirement, see below).
- 64-bit port: two single-beat writes. SEND writes words 2-3 at ``entry + 8``; WAIT holds the
  writer until that write's response (the youngest write in flight, so every earlier entry has
  its response by then); on OKAY the writer sends words 0-1, with the phase bit, at the entry
  address (SEND again), in the same cycle as the response. An error response on words 2-3
  drops the second write: the entry is lost (counted, logged and signalled as below) and its
  phase bit is never written. Only the response of the phase-carrying write raises
  ``ev_cmpl``. The cost is one AXI write latency per entry at boot-2ch, where the command rate
  is far lower.

When the entry issues, its tag is freed (back to the intake's free list and reserve count) and
its log record enters the outstanding queue (8 entries, one per write in flight, each with a
flag telling whether it carries the phase bit). A failed command (status not OK) writes its
record to the log queue (4 entries, ``qm_log_*``). The write response pops the outstanding
queue: OKAY of a phase-carrying write raises ``ev_cmpl`` (the completion-written event of the
coalescing); SLVERR/DECERR on either write of an entry counts the entry as lost
(``sts_cq_lost``, saturating), raises ``ev_cpl_wr_err`` and logs the record again with bit 86
(lost) set. ``qc_b_ready`` is the log queue's room, so a lost entry's record is never dropped.

Entries are not gathered into multi-entry bursts: completions leave one per write, in
completion order, which keeps each entry's phase ordering independent of its neighbours'. At
128 bits the writer issues an entry every 4 to 5 cycles with up to 8 in flight, far above the
command rate (one per several hundred cycles at queue depth 64), so gathering would only save
AXI transactions, not completion latency.

Log record (``qm_log_data``): ``[15:0]`` command id, ``[23:16]`` status, ``[31:24]`` tag,
``[51:32]`` row, ``[59:52]`` die, ``[61:60]`` ring, ``[71:64]`` failed codeword mask,
``[74:72]`` highest tier, ``[78:75]`` retry steps, ``[84:79]`` most iterations (the last four
zero for commands other than reads), ``[85]`` CRC mismatch, ``[86]`` lost completion,
``[127:96]`` zero (the register file inserts the time stamp).

Latency and throughput
----------------------

- Doorbell to AR: 3 cycles (tail level into stage 1, stage 2, AR register), plus 1 in the AXI
  master.
- Last beat of a descriptor to ``qm_cmd_valid``: about ``9 + 256 / AXI_DW`` cycles (R register,
  grant, read, decode, write, command queue, output register).
- Last piece report to the completion's AW on the AXI port: 7 cycles (P1, P2, queue, IDLE,
  READ, ISSUE, the AXI master's slice), measured by the smoke test from the ``sd_done``
  handshake to the entry's first AW handshake with ``awready`` high; to ``ev_cmpl`` add the AXI
  write latency (at 64 bits twice, plus about 3 cycles).
- Intake: one descriptor per ``3 + 256 / AXI_DW`` cycles (5 at enterprise-8ch, 7 at
  boot-2ch); completion writer: one entry per 4 to
  5 cycles with up to 8 writes in flight at 128 bits, one entry per AXI write latency plus about
  6 cycles at 64 bits; piece tracker: one report per cycle. At queue depth
  64 over 32 dies the command rate is one per several hundred cycles.
- Staging window: a program is taken in while fewer than 8 staging jobs wait for the DMA;
  otherwise its ring waits at the grant and the intake serves the other rings at the rate
  above. Measured at enterprise-8ch: sequential multi-plane programs (``program_throughput``)
  keep 93.4% of the PHY data cycles busy on every channel, with 726 PHY cycles on average from
  a plane-one program's submission to its DMA job; a host read of an idle die submitted behind
  64 programs whose host data the memory holds back (``read_behind_staging``) has its page
  read on the bus 60 core cycles after its descriptor's fetch, as with no other traffic.

Timing
------

Every stage is one adder or one wide multiplexer: the per-ring address adder (48 bits) and
burst limits are registered before the arbitration; the reserve sum is two registered stages;
the per-tag record multiplexers (64 to 1) are one stage (P1) and the record update (a 16-bit
saturating add and small compares) the next (P2); the abort compare and its priority pick are
separate stages; the completion address adder is registered every cycle. The staging
window's flag is a compare of the staging queue's count register (and the head's valid bit)
with constants, and the program flag a per-entry multiplexer like that of word 8's XOR mode;
both meet the ring request in one gate beside the rebuild-read condition, so the grant path
(request, round robin, prefetch RAM address) is no deeper than that condition makes it.

Not implemented, weaknesses
---------------------------

- A command offered to the scheduler before an abort broadcast but accepted after it still
  executes (it completes with ABORTED).
- At a 128-bit AXI the phase ordering relies on a 16-byte beat being written as one
  single-copy atomic access by the interconnect and memory; a system that splits it must use
  the two-write order of the 64-bit port, which is not selectable at 128 bits.
- The 64-bit two-write order is checked by the completion writer's bound checker
  (``a_phase_last``, from the port handshakes) and by the smoke test's memory model, not by a
  top-level test.
- A ring reconfigured while it holds prefetched descriptors keeps them with their old slots.
- An abort marks only the lowest open tag with the id; duplicate ids are the firmware's.
