Channel sequencer (bnf_chseq)
=============================

One ``bnf_chseq`` per channel turns the die operations of the scheduler into micro-ops for the
channel's PHY adapter (page "PHY adapter"). It keeps two operation contexts ("engines") per
die, interleaves the dies on the bus segment by segment, meets the register-held timing
parameters with wait micro-ops, watches ready/busy or polls status, supervises busy times,
resets and retries a die whose ready/busy is stuck, reserves buffer slots before every
data-out, and reports one done per operation. Ports follow the page "Interfaces", section
"Unit-to-unit interfaces"; operation kinds, micro-op types and status codes are the shared
encodings named there.

The modules and their functions are listed in "Implementation" below.

Parameters
----------

``DIES_PER_CH``, ``NUM_TAGS``, ``BUF_SLOTS``, ``NUM_CODES`` (as ``bnf_top``). Derived:
``CE_W = max(1, $clog2(DIES_PER_CH))``, ``TAG_W``, ``SLOT_W = CTX_W = $clog2(BUF_SLOTS)``,
``NENG = 2 * DIES_PER_CH`` engines, ``EW = $clog2(NENG)``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - signals
   * - clock, reset
     - ``clk``, ``rst_n``
   * - die operation in
     - ``sd_op_*`` as in "Interfaces" (``sd_op_nrow[19:0]``, ``sd_op_nrow_vld``: see "Cache
       reads"); ``cs_ctx_busy[DIES_PER_CH-1:0]`` out; ``sd_rr_wait[DIES_PER_CH-1:0]`` in (a
       re-read of the die waits at the scheduler, registered here: see "Arbitration and
       interleaving")
   * - done out
     - ``cs_done_*`` as in "Interfaces"
   * - micro-ops out
     - ``cs_uop_*`` as in "Interfaces"
   * - slot release out
     - ``cs_free_valid``, ``cs_free_ready``, ``cs_free_slot``: slots reserved for a soft read
       that will not be filled (the die went offline part-way), plane two's staged slots of
       a multi-plane program that is not sent (see "Multi-plane commands"), and the staged
       slots of a program that never reached its data-in (its close of a chain left open took
       the die offline, "Cache reads"); the PHY adapter merges them into its buffer ``free``
       port
   * - PHY adapter events in
     - ``ph_st_valid``, ``ph_st_data[15:0]``, ``ph_sync_valid``, ``ph_sync_ce``,
       ``ph_crc_valid``, ``ph_crc_ok``, ``ph_rb_n[DIES_PER_CH-1:0]``
   * - buffer allocation
     - first reads and every other reservation without ``rctx_vld``: ``cs_alloc_valid``,
       ``cs_alloc_ready``, ``cs_alloc_pool`` (always 0), ``cs_alloc_n[3:0]``, ``cs_agnt_valid``;
       the recovery lane, reservations of operations with ``rctx_vld`` (re-reads and soft reads
       of a recovery context, the buffer's progress requests): ``cs_rc_alloc_valid``,
       ``cs_rc_alloc_ready``, ``cs_rc_alloc_n[3:0]``, ``cs_rc_agnt_valid``; the granted slot
       of either lane on ``cs_agnt_slot``
   * - die state out
     - ``cs_die_state[DIES_PER_CH*16-1:0]``, see "Die state output"
   * - code table
     - ``ctab_wr_valid``, ``ctab_wr_code[1:0]``, ``ctab_wr_addr[12:0]``, ``ctab_wr_data[31:0]``;
       ``cs_code_busy[NUM_CODES-1:0]`` out (an engine holds a read or program of that code);
       ``ctab_hold[NUM_CODES-1:0]`` in (a code-table write of the code is in flight: the
       operation register is not dispatched to an engine while it marks the operation's code)
   * - configuration
     - ``cfg_t_wb``, ``cfg_t_whr``, ``cfg_t_adl``, ``cfg_t_ccs``, ``cfg_t_rhw``, ``cfg_t_rr``
       (8 bits), ``cfg_t_feat``, ``cfg_t_rst``, ``cfg_t_susp`` (16 bits), ``cfg_poll_mode``,
       ``cfg_poll_interval[15:0]`` (this channel's fields); ``cfg_to_read``, ``cfg_to_prog``,
       ``cfg_to_erase``, ``cfg_to_other`` (16 bits), ``cfg_retry_max[3:0]``,
       ``cfg_opc_suspend[7:0]``, ``cfg_opc_resume[7:0]``, ``cfg_feat_read_offset[7:0]``,
       ``cfg_stat_susp_bit[2:0]``, ``cfg_retry_set[255:0]`` (set ``k`` in ``[32k +: 32]``),
       ``cfg_soft_set[11:0]``

Block diagram
-------------

::

   sd_op --> [op register] --dispatch--> engine 2d / 2d+1 of die d (bnf_chseq_ctx x NENG)
                                            |  seg request (high / low class)
                                            v
                           [bus arbiter: bnf_arb_prio over classes, bnf_arb_rr per class]
                                            |  grant (registered), owner fields copied
                                            v
                           [bnf_chseq_gen: micro-program table, step counter] --> [uop FIFO 4]
                                 |  route entries                                  --> cs_uop
                                 v
          [read-return route FIFO 8] <-- ph_st, ph_sync      [CRC route FIFO 8] <-- ph_crc
                                 |  per-engine events                 |
                                 +---------------> engines <----------+
   engines --> [done arbiter rr] --> cs_done register
   engines --> [alloc arbiter rr, first reads] --> cs_alloc
           --> [alloc arbiter rr, rctx_vld]   --> cs_rc_alloc
   ctab_wr (addr 0) --> [per-code CW_BYTES registers]      1024-cycle prescaler --> busy timers

Engines and die state
---------------------

Each die ``d`` has two engines, ``2d`` and ``2d + 1``, and an active-engine bit. The active engine
takes the die's new operations; the other one is free, or holds a suspended program or erase.
``OPK_SUSPEND`` flips the active bit, so the reads served while suspended run in the free engine
while the suspended one keeps its state; ``OPK_RESUME`` flips it back once the reads have
finished, and a withdrawn suspend (see "Suspend and resume") flips it back at once. Die state held here: the current read offset set (or unknown) and the offline flag.

``cs_ctx_busy[d]`` is high while the die's active engine holds an operation, while a resume is
pending or running, or while the op register holds an operation for the die other than a
suspend (a resume included: it leaves the op register for the die's resume-pending bit at the
end of the cycle after its acceptance). It is a register: it is high from the second cycle after
every operation other than a suspend was accepted, the first cycle in which ``sd_op_ready`` can
be high again, so the scheduler never sees a context free that it has just taken. A suspend
does not make the context busy: the reads it serves go to the free engine. The bound checker
``bnf_chseq_die_chk`` checks the second cycle for every operation but a suspend.

Operation intake: ``sd_op_ready`` is the op register being empty; an accepted operation is
dispatched in a later cycle to the die's active engine when that engine is idle (the scheduler
only sends to a free context, except suspend, resume and reads while suspended, which are held in
the op register until the engine is free). ``OPK_SUSPEND`` goes to the engine that holds the
program or erase (if there is none, it completes at once with ``susp_done = 1``; an engine whose
program has ended and that is returning slots, ``CX_FREE``, holds none);
``OPK_RESUME`` sets the die's resume-pending bit.

Engine states
-------------

.. list-table::
   :header-rows: 1

   * - state
     - meaning
   * - ``CX_IDLE``
     - no operation
   * - ``CX_SETUP0``, ``CX_SETUP1``
     - column address ``cw_start * CW_BYTES`` by two shift-and-add steps
   * - ``CX_REQ``
     - requesting the bus for the segment in ``cx_seg``
   * - ``CX_RUN``
     - the generator is emitting the engine's segment
   * - ``CX_SYNC``
     - waiting for the segment's ``UOP_SYNC`` to come back
   * - ``CX_BUSY``
     - the die is busy: watch ``ph_rb_n`` (after the guard) or count down the poll
       interval; the busy timer runs
   * - ``CX_ST``
     - waiting for the segment's status, ID or feature bytes
   * - ``CX_ALLOC``, ``CX_GNT``
     - slot reservation requested (a first read may give its die back from here); receiving
       the granted slots
   * - ``CX_FREE``
     - returning slots that will not be filled or sent: the rest of a soft read, plane two's
       slots of a multi-plane program that ends after plane one, or the staged slots (both
       planes) of a program that never reached its data-in
   * - ``CX_DONE_AUX``, ``CX_DONE``
     - a done is waiting for the output register: a suspend's or resume's (the engine then
       holds its operation, returns to its busy wait, or goes on to the operation's done), or
       the operation's
   * - ``CX_SUSP``
     - holding a suspended program or erase
   * - ``CX_SWRES``
     - a read-level sweep's reads have ended: waiting for its result from the sweep controller

Segments and the micro-program table
------------------------------------

A segment is a run of micro-ops that goes to the PHY adapter without interruption; between
segments the bus goes to another engine. The generator holds a case table indexed by segment
and step. Each step is one micro-op (or a repeated data micro-op, one per codeword); steps marked
"ofs" are emitted only when the read offset must change, "poll" only in poll mode.

.. list-table::
   :header-rows: 1

   * - segment
     - micro-ops
     - class
   * - ``SEG_RDCMD``
     - [ofs: EFh, ``cfg_feat_read_offset``, WAIT tADL, DIN P1..P4 (the offset set), WAIT tFEAT]
       00h, column (2 cycles, low byte first), row (3 cycles, low byte first), 30h (32h in the
       multi-plane form), [poll: WAIT tWB], SYNC
     - high
   * - ``SEG_RDDATA``
     - [poll: 00h], WAIT tRR, DOUT of each codeword (one micro-op per codeword, with its slot),
       WAIT tRHW, SYNC; in the multi-plane form 06h, column (2), row (3), E0h, WAIT tCCS replace
       the [poll: 00h] and WAIT tRR
     - low
   * - ``SEG_PROG``
     - 80h, column 0 (2 cycles), row (3), WAIT tADL, DIN of each codeword from its slot (the PHY
       adapter frees the slot once the codeword has left it), then, once every CRC verdict of the
       page is in: 10h (11h in the multi-plane form), WAIT tWB (all good) or FFh, WAIT tRST (a
       mismatch); SYNC
     - low
   * - ``SEG_ERASE``
     - 60h, row (3), D0h (D1h in the multi-plane form), WAIT tWB, SYNC
     - low
   * - ``SEG_RESET``
     - FFh, WAIT tRST, SYNC
     - low
   * - ``SEG_READID``
     - 90h, ID address, WAIT tWHR, DOUT 4 (sequencer), WAIT tRHW
     - low
   * - ``SEG_STATUS``
     - 70h, WAIT tWHR, DOUT 1 (sequencer), WAIT tRHW
     - low
   * - ``SEG_POLL``
     - 78h, row (3), WAIT tWHR, DOUT 1 (sequencer), WAIT tRHW
     - low
   * - ``SEG_GETFEAT``
     - EEh, feature address, WAIT tWB, SYNC
     - low
   * - ``SEG_FEATDATA``
     - [poll: 00h], WAIT tRR, DOUT 4 (sequencer), WAIT tRHW
     - low
   * - ``SEG_SETFEAT``
     - EFh, feature address, WAIT tADL, DIN P1..P4 (``fdata``, one byte per data-in cycle),
       WAIT tWB, SYNC
     - low
   * - ``SEG_SUSPEND``
     - ``cfg_opc_suspend``, WAIT tSUSP, 70h, WAIT tWHR, DOUT 1 (sequencer), WAIT tRHW
     - high
   * - ``SEG_RESUME``
     - ``cfg_opc_resume``, WAIT tWB, SYNC
     - high
   * - ``SEG_CACHE``
     - [random form: 00h, column (2), row (3): the read's ``row`` to bring its page, or ``nrow``
       to read ahead] 31h, [poll: WAIT tWB], SYNC
     - high
   * - ``SEG_CACHE_END``
     - 3Fh, [poll: WAIT tWB], SYNC (no random form)
     - high
   * - ``SEG_RDDATA_C``
     - [poll: 00h], 05h, column (2), E0h, WAIT tCCS, DOUT of each codeword, WAIT tRHW, SYNC
     - low

A read's confirm (30h, 32h, 31h, 3Fh) is followed by WAIT tWB only in poll mode ("poll: WAIT
tWB"; the first poll must not come before tWB). With ready/busy the segment ends with its SYNC
right after the confirm, so the bus goes to the next segment, of another die, while tWB runs
on this one: tWB is the time before the die's ready/busy is valid, and nothing on the bus is
required of that die meanwhile (ONFI); the die itself gets no strobe before its busy wait ends.
The engine instead hides ``ph_rb_n`` for ``3 * cfg_t_wb`` core cycles more at the start of the
busy wait (section "Busy wait, polling and time-outs"). The program, erase, set-features,
get-features and resume confirms keep their WAIT tWB: their array times are long, and they
are not where the read throughput is measured.

The program confirm waits inside its segment: the generator stalls at the confirm step until the
engine has every verdict. The PHY adapter gives a verdict before the codeword's last word enters
the write FIFO, and the bus engine is still sending that codeword, so the stall costs no bus time
and nothing else can enter between the data and the confirm.

In poll mode the data-out of a read and of get features starts with 00h, which returns the die
from status output to data output (ONFI); data then starts at the column of the read command.
Column addresses are byte addresses; row cycles carry ``row[7:0]``, ``row[15:8]``,
``{4'h0, row[19:16]}``.

Operation sequences
-------------------

.. list-table::
   :header-rows: 1

   * - kind
     - sequence
   * - ``OPK_READ``
     - per sub-read ``k`` (``nreads`` = 1, or 3 for a soft read at ``cfg_soft_set[4k +: 4]``,
       each of one codeword): ``SEG_RDCMD`` (with the offset part when the die's offset set is
       unknown or differs), busy wait, slot reservation before the first data-out (pool 0,
       ``n = cw_cnt``, or 3 for a soft read, all at once), ``SEG_RDDATA``. The final SYNC of the
       data segment comes back only after the adapter has handed every codeword to the recovery
       controller, so done means the codewords are delivered.
   * - ``OPK_PROGRAM``
     - ``SEG_PROG``, busy wait, status (``SEG_STATUS`` with ready/busy; the poll's status byte in
       poll mode), fail bit: ``PROG_FAIL``. A CRC mismatch: the FFh path, busy wait,
       ``INT_DATA_ERR``.
   * - ``OPK_ERASE``
     - ``SEG_ERASE``, busy wait, status, fail bit: ``ERASE_FAIL``
   * - ``OPK_RESET``
     - ``SEG_RESET``, busy wait; clears the offline flag
   * - ``OPK_READ_ID``
     - ``SEG_READID``; the four bytes in ``cs_done_data`` (byte ``i`` in ``[8i +: 8]``)
   * - ``OPK_READ_STATUS``
     - ``SEG_STATUS``; the status byte in ``cs_done_data[7:0]``
   * - ``OPK_GET_FEAT``
     - ``SEG_GETFEAT``, busy wait, ``SEG_FEATDATA``; P1..P4 in ``cs_done_data``
   * - ``OPK_SET_FEAT``
     - ``SEG_SETFEAT``, busy wait
   * - ``OPK_SUSPEND``
     - see "Suspend and resume"
   * - ``OPK_RESUME``
     - see "Suspend and resume"
   * - ``OPK_SWEEP``
     - the channel's sweep token (held in ``CX_SETUP1`` until granted), then per read ``k = 0 ..
       n - 1`` (``n = sweep_num`` taken at load, at most 8): ``SEG_RDCMD`` with the offset part
       always, bytes ``RLT_SET[k]`` (the owner field ``swp`` makes the generator take entry
       ``k`` of the sweep list, entry 7 included; the die's set becomes unknown at the grant),
       busy wait (``cfg_to_read``), one slot reserved before the first data-out and kept,
       ``SEG_RDDATA`` of codeword ``cw_start`` with the sweep flag on its micro-op; an abort of
       the tag is checked before the first read and after each data-out; after the last one the
       slot is released (``CX_FREE``), ``cs_sw_go``, ``CX_SWRES`` until the result, then the done
       with the result's status and word 1 (the Read-level tracking page, "Sweep command")

Multi-plane operations (``mp = 1``) of a program, erase or read are true multi-plane commands:
the two planes (``row`` with ``tag``, ``cw_start``, ``cw_cnt``, ``slots``; ``row2`` with
``tag2``, ...; the scheduler pairs rows of the same die and page on different planes, plane =
``block[0]`` = ``row[8]``, page "Interfaces") share one array time. See "Multi-plane commands".
A read with ``cache != CACHE_NONE`` is a read of a cache-read chain: see "Cache reads".

Multi-plane commands
--------------------

The engine runs plane one with its segment in the multi-plane form (the segment's owner field
``mpf``, copied into the generator with the other fields), waits for the die to take it (the
short tDBSY busy: ready/busy after the guard, or 78h polls in poll mode, under the operation's
time-out limit), then runs plane two with the ordinary segment, whose confirm starts the array
operation of both planes. The multi-plane form changes one table step: the confirm 30h becomes
32h, 10h becomes 11h, D0h becomes D1h; in ``SEG_RDDATA`` it adds the column change.

.. list-table::
   :header-rows: 1

   * - kind
     - sequence
   * - ``OPK_PROGRAM``
     - ``SEG_PROG`` in the multi-plane form (80h, column 0, ``row``, tADL, DIN of plane one's
       codewords, once every verdict is in: 11h, tWB; or FFh, tRST on a mismatch), busy wait
       (tDBSY), then ``SEG_PROG`` for ``row2`` (80h ... 10h), busy wait (tPROG), then the status
       of each plane by read status enhanced: ``SEG_POLL`` for ``row`` (plane one's byte),
       ``SEG_POLL`` for ``row2`` (plane two's byte); each plane's fail bit gives that plane's
       ``PROG_FAIL``. A CRC mismatch in either plane: FFh instead of 11h or 10h, busy wait
       (tRST), and both planes end with ``INT_DATA_ERR`` (after plane one's mismatch plane two
       is not sent and its slots are released, ``CX_FREE``)
   * - ``OPK_ERASE``
     - ``SEG_ERASE`` in the multi-plane form (60h, ``row`` (3), D1h, tWB, SYNC), busy wait
       (tDBSY), ``SEG_ERASE`` for
       ``row2`` (60h, 3 row cycles, D0h), busy wait (tBERS), then the two ``SEG_POLL`` status
       reads as for a program; each plane's fail bit gives that plane's ``ERASE_FAIL``
   * - ``OPK_READ``
     - ``SEG_RDCMD`` in the multi-plane form ([ofs part] 00h, column, ``row``, 32h, SYNC),
       busy wait (tDBSY),
       ``SEG_RDCMD`` for ``row2`` (00h ... 30h; no offset part: the die's set is already right),
       busy wait (tR), one slot reservation of ``cw_cnt + cw_cnt2`` slots (plane one's in list
       entries ``0 .. cw_cnt - 1``, plane two's after them), then per plane ``SEG_RDDATA`` in the
       multi-plane form:
       06h, column (2), row (3), E0h, WAIT tCCS, DOUT of each of the plane's codewords, WAIT
       tRHW, SYNC (plane one, then plane two, each its own data segment). The die is in data
       output after E0h in poll mode as well, so no 00h is sent. ``cw_cnt + cw_cnt2`` is at most 8.

The first-plane confirm bytes (11h, D1h, 32h) and the column change (06h-E0h) are the ONFI
multi-plane and change-read-column-enhanced commands; the plane two segment is the single-plane
one. Errors of a multi-plane operation:

- a CRC mismatch in plane one: FFh instead of 11h, busy wait (tRST); both planes end with
  ``INT_DATA_ERR``; plane two is not sent, and the engine releases its staged slots on
  ``cs_free`` (``CX_FREE``) before the done;
- a CRC mismatch in plane two: FFh instead of 10h, busy wait (tRST); the reset also drops the
  plane-one page the die holds since 11h, and plane one's slots are already free (each freed as
  its codeword left the buffer), so both planes end with ``INT_DATA_ERR``. In either case
  neither page is programmed; the queue manager logs both commands, and firmware sends them
  again from host memory (the Architecture page, "Errors and abort");
- a busy time-out in the tDBSY wait or the array time: the die is reset; a program ends with
  ``TIMEOUT`` in both planes, except in plane one's tDBSY wait, where plane one ends with
  ``TIMEOUT`` and plane two runs as a single-plane program; an erase or read is retried from
  plane one (up to ``cfg_retry_max``), then both planes end with ``TIMEOUT`` and the die is
  offline;
- a die already offline: both planes ``DIE_OFFLINE``.

Slots of a multi-plane program. The PHY adapter frees each program codeword's slot once the
codeword has left it for the die (page "PHY adapter", "Write path"), plane one's as well as
plane two's, so the pool can stage the next pages while the transfer is still on the bus. The
engine releases slots itself on ``cs_free`` (state ``CX_FREE``, one slot per release, round
robin with the other engines' releases) only for a plane two that is not sent: after plane
one's CRC mismatch, or when the die goes offline in plane one, before the done.

Done of a multi-plane operation: one done with ``mp = 1``, ``tag`` and ``tag2``;
``cs_done_data[7:0]`` is plane one's status code (for ``tag``), ``cs_done_data[15:8]`` plane
two's (for ``tag2``), ``cs_done_data[31:16]`` zero; ``cs_done_status`` is the higher-precedence
failure of the two (page "Interfaces", "Status codes"), so a receiver that reads only
``status`` fails both commands. For ``mp = 0`` the data field is as before.

Cache reads
-----------

A read with ``cache != CACHE_NONE`` (and ``mp = 0``, ``nreads = 1``) is a read of a cache-read
chain. The sequencer keeps per die a chain-open flag and the row the array reads ahead
(``bnf_chseq_die``). Status bits: ONFI status bit 6 (``NSTAT_RDY``) is the cache register ready
(data output allowed), bit 5 (``NSTAT_ARDY``) the array ready; ready/busy follows bit 6, and the
busy waits below wait for it (ready/busy after the guard, or 78h polls in poll mode).

The operation's ``nrow`` with ``nrow_vld`` (page "Interfaces", die operation; page "Die
scheduler", rule C8) is, for ``CACHE_FIRST`` and ``CACHE_NEXT``, the row of the read that the
scheduler found as this read's chain successor when it decided it. It is a hint: the chain's next read may still be of another
row (the successor was aborted, or a host read that arrived since went first). The read-ahead
row of a chained read is ``nrow`` when ``nrow_vld = 1``, else ``row + 1`` (without a hint the
sequencer assumes the sequential successor). Its read-ahead command is ``SEG_CACHE``: 31h alone
when the read-ahead row is ``row + 1``, else the random form with the address of ``nrow`` (00h,
column, ``nrow``, 31h: the ONFI read cache random). Either way the page in the die's data
register (this read's page) goes to the cache register and the array starts reading the
read-ahead row into the data register.

.. list-table::
   :header-rows: 1

   * - ``cache``, chain
     - sequence
   * - ``CACHE_FIRST`` or ``CACHE_NEXT``, chain closed
     - ``SEG_RDCMD`` (00h-30h), busy wait (tR), the read-ahead command, busy wait, slot
       reservation, ``SEG_RDDATA_C``; the chain is open with the read-ahead row
   * - ``CACHE_FIRST`` or ``CACHE_NEXT``, chain open, ``row`` is the read-ahead row
     - the read-ahead command, busy wait, slot reservation, ``SEG_RDDATA_C``; the chain's
       read-ahead row is this read's read-ahead row
   * - ``CACHE_LAST``, chain open, ``row`` is the read-ahead row
     - ``SEG_CACHE_END`` (3Fh, SYNC: the page goes to the cache register, no further array
       read), busy wait, slot reservation, ``SEG_RDDATA_C``; the chain closes
   * - any, chain open, another row on the plane of the read-ahead row (the hint was wrong)
     - ``SEG_CACHE`` in the random form with the address of ``row`` (the read-ahead page is
       dropped and the array reads ``row``), busy wait, then as the two rows above
   * - any, chain open, a row on the other plane
     - ``SEG_CACHE_END`` (3Fh: the chain closes), busy wait, then as with the chain closed
   * - ``CACHE_LAST``, chain closed
     - a plain page read

``SEG_RDDATA_C`` is the data-out from the cache register: [poll: 00h], 05h, column (2 cycles),
E0h, WAIT tCCS (data from the cache register would start at column 0), DOUT of each codeword,
WAIT tRHW, SYNC. Every chained read reserves its slots after its last busy wait and before its
data-out, so the slot rule holds for every chained read, and the data-out of one page overlaps
the array read of the next, sequential or not. The column cycles of a random form carry the
read's column; the data-out sets its own column with 05h-E0h.

Closing a chain left open: an operation that is not a read of a chain (another kind, or a read
with ``cache = CACHE_NONE``, ``mp = 1`` or ``nreads = 3``) and finds its die's chain open first
runs ``SEG_CACHE_END`` (3Fh) and its busy wait, which close the chain, then its own sequence, so
the array never reads ahead under another command. This happens when the scheduler's chain was
broken by an abort (page "Die scheduler", rule C5). ``OPK_RESET`` is not preceded by 3Fh: its
FFh ends the read-ahead. The close's busy wait runs under ``cfg_to_read`` (it waits for an array
read); a program or erase is not suspended in it (the suspend waits for the operation's own busy
wait). A time-out in it: the die is reset, then the operation is retried from its start with the
chain closed (a program as well: it has not started), within ``cfg_retry_max``. Out of retries
(or when the die reset itself times out) the operation completes with ``TIMEOUT`` and the die
is offline; a program's staged slots, none of which has gone to the die, are released by the
engine on ``cs_free`` (``CX_FREE``, plane one's list, then plane two's for a multi-plane
program) before its done, since the PHY adapter frees a program's slot only at its data-in.

A ready/busy time-out in a chained read (the next page may already be in the cache register, or
the array's read-ahead is stuck): the die is reset (which closes the chain), then the read is
retried from its start with the chain closed (00h-30h, then the read-ahead command; a plain read
for ``CACHE_LAST``), within ``cfg_retry_max``. The read-ahead page is dropped; the next read of
the chain then finds the chain open again on the retried read's read-ahead row (or closed). Each
read completes once and reserves its slots once: the reservation comes after the busy waits, so a
read that times out has reserved none.

The chain state is cleared by a die reset and by 3Fh (the chain's last read or the close above).
A chained read uses the die's offset set as it is (the chain's segments carry no offset part):
the scheduler chains reads of the same offset set.

Busy wait, polling and time-outs
--------------------------------

After a busy-making segment's SYNC comes back, the engine enters ``CX_BUSY``:

- ``cfg_poll_mode = 0``: after a guard of ``3 + 3 * cfg_t_wb`` core cycles, ready is
  ``ph_rb_n[ce] = 1``. The 3 cycles cover the synchronized ready/busy, which lags the pin by two
  core cycles (the SYNC marker by more); ``3 * cfg_t_wb`` covers tWB after a read's confirm,
  which the segment does not wait on the bus: the SYNC follows the confirm, so at its return
  the confirm is on the bus, and the die's ready/busy falls within tWB PHY cycles of it. Three
  core cycles per PHY cycle hold for a core clock of up to three times the PHY clock (500 and
  200 MHz: 2.5 times). The guard is taken at every entry into the busy wait; after the segments
  that keep their WAIT tWB it costs at most ``3 * cfg_t_wb`` core cycles, against array times of
  thousands. Program and
  erase then read status with ``SEG_STATUS``.
- ``cfg_poll_mode = 1``: every ``cfg_poll_interval`` core cycles a ``SEG_POLL`` (78h with the
  row address, so only this die answers); ready is status bit 6, and that status byte is the
  result.

The busy timer counts ticks of a shared 1,024-cycle prescaler from the entry into the busy wait
until ready; it times out when the count passes the class limit: ``cfg_to_read`` (reads, and
the 3Fh that closes a chain left open, section "Cache reads"), ``cfg_to_prog``, ``cfg_to_erase``,
``cfg_to_other`` (everything else and every die reset). The prescaler runs free, so the first
tick comes 1 to 1,024 cycles after the entry, and the time-out (tick ``limit + 1``) fires between
``limit * 1024`` and ``(limit + 1) * 1024`` core cycles after the busy wait started. A limit of
0xFFFF never times out (the timer saturates there).

On a time-out the engine resets the die (``SEG_RESET``, busy wait under ``cfg_to_other``), then:
a program completes with ``TIMEOUT`` (never programmed again; a time-out in the 3Fh that closes
a chain before it is retried, section "Cache reads"); other operations retry from their start
(a soft read from its current sub-read) while fewer than ``cfg_retry_max`` retries have been
made; otherwise the operation completes with ``TIMEOUT`` and ``offline = 1``, and the die is
offline. The reset that follows a time-out, if it times out itself, makes the die offline at
once; a reset command (``OPK_RESET``) that times out is reset and retried like other
operations. An operation other
than ``OPK_RESET`` for an offline die completes at once with ``DIE_OFFLINE`` and
``offline = 1``; ``OPK_RESET`` runs and, when the die becomes ready, clears the offline flag.

A die reset (an ``OPK_RESET`` or a time-out reset) makes the die's read offset set unknown, so
does a set-features command of the read-offset feature address, so the next read writes the
offset feature again.

Read offset
-----------

The wanted set of a read is the operation's set after the read-level tracking translation (the
Read-level tracking page, "Use in reads and the retry ladder": the operation register looks up
the tracked offset of the read's die and block group when it takes the operation and, with
``trk_en``, turns the default into ``8 + t`` and a retry step ``k`` into ``8 + j``), or
``cfg_soft_set[4k +: 4]`` for sub-read ``k`` of a soft read (where any value of 8 or more means the
default). Set indices: 0 .. 7 ``RETRY_SET[k]``, 8 .. 14 ``RLT_SET[set - 8]``, 15 the default
(``OSET_DEFAULT``). ``SEG_RDCMD`` carries the offset part (the offset step) when the die's set is
unknown or differs from the wanted one; the data bytes P1..P4 are ``cfg_retry_set[32 * set +:
32]``, ``cfg_rlt_set[32 * (set - 8) +: 32]`` (P1 = bits 7:0) or zero for the default. The die's set
is updated when the segment is granted. After reset the die's set is the default.

Write-path CRC
--------------

Every data-in codeword of a program pushes an entry into the CRC route FIFO; each
``ph_crc_valid`` pops one and updates that engine's verdict count and mismatch flag. The confirm
step of ``SEG_PROG`` waits until the engine has ``cw_cnt`` verdicts.

Suspend and resume
------------------

``OPK_SUSPEND`` for a die whose active engine holds a program or erase marks that engine and makes
the other engine of the die active; the new active engine's segments are held back until the
suspend is resolved. The scheduler may send the suspend while the operation is still in its
data-in, its command phases or its multi-plane tDBSY; it sends nothing else to the die until
the suspend's done. The marked engine acts when it is in its main busy wait (not in a time-out
reset, in the tDBSY wait of a multi-plane command's plane one, or in the reset after a program's
CRC mismatch, whose ready status is not the program's) and no data segment of the channel is
outstanding (in the grant register, or granted and its closing SYNC not back): a suspend command
queued behind a codeword transfer would be decided that transfer's time before it reaches the
bus. An engine that waits only for that holds back the grant of every data segment of the
channel (a register, as the per-plane status reads of a multi-plane operation do, see
"Arbitration and interleaving"), and acts only once the hold has been in force for a cycle, so
that no data segment is granted between its check and its suspend request. It then looks at the
die's read-waiting flag ``sd_rd_wait`` (the Interfaces page; the scheduler's register, registered
again here, so two cycles old):

- clear (no read waits for the die any more: the reads that asked for the suspend have left,
  aborted or otherwise gone), and the suspend command has not gone to the bus for this suspend
  op before (it has once when an erase was retried after a time-out with its suspend
  unresolved; it is then sent again, the operation's one suspend being spent): the suspend is
  withdrawn. No command is sent; the engine returns
  the suspend op's done with status ABORTED and ``susp_done = 0``, the die's active bit flips back
  to the engine, which goes on with its busy wait (the busy timer runs on; the ready/busy guard
  is not reloaded, no command having been sent). The operation's one suspend is not spent (the
  Die scheduler page, S2).
- set: ``SEG_SUSPEND`` (high class) sends the vendor suspend opcode
  ``cfg_opc_suspend``, waits the suspend latency ``cfg_t_susp`` and reads the status byte (70h),
  then:

  - status bit ``cfg_stat_susp_bit`` set: done for the suspend op (``susp_done = 0``, status
    OK), the engine holds the operation in ``CX_SUSP``, its busy timer stopped;
  - ready (status bit 6) and the suspend bit clear: the operation had finished (the suspend
    crossed its completion); the status byte is its result: done for the suspend op with
    ``susp_done = 1``, then the operation's own done; no resume is needed;
  - neither: ``SEG_STATUS`` again until one of the two. The busy timer keeps running over these
    status reads, so a die that neither suspends nor becomes ready times out under the
    operation's limit and takes the time-out path (die reset; a program ends with ``TIMEOUT``,
    an erase is retried and the suspend is tried again on the retry).

A suspend is sent for a read that has left only when the read leaves after the check or in
the cycles before it that ``sd_rd_wait`` lags (the scheduler's candidate stage and the two
registers); from the check to the opcode on the bus there are only the grant (behind the segment
that the generator is producing, if any) and the non-data segments of other engines already in
the sequencer's and the PHY adapter's micro-op FIFOs. Those are command, address and status
phases, short, except for their waits: the longest are another die's die reset (``cfg_t_rst``)
and another die's suspend latency (``cfg_t_susp``).

If the operation finishes before the engine acts on the suspend (before its busy wait, or in it
while a data segment is outstanding: ready is seen there as always), or ends in a time-out, the
suspend op completes with ``susp_done = 1`` after the operation's own processing, before the
operation's done. ``OPK_RESUME`` sets resume-pending; once the die's active engine is idle, the
suspended engine issues ``SEG_RESUME`` (``cfg_opc_resume``; done for the resume op), becomes the
active engine again and returns to its busy wait.

Time-out budget across a suspend: the busy timer is not restarted by the suspend or the resume;
it continues at the resume with the time already used. The budget is the operation's whole busy
time, from the end of its busy-making segment to ready, less the time the engine holds it in
``CX_SUSP`` (from the suspend op's done being accepted to the resume's start); the suspend
segment, its status reads and the resume segment count.

Reset while suspended: a die reset while the operation is suspended (an ``OPK_RESET``, or the
time-out reset of a read served meanwhile) loses the suspended operation. At ``OPK_RESUME`` the
engine sends no resume command: the resume op completes (``ST_OK``), then the suspended operation
completes once with ``TIMEOUT``, its busy timer cleared, and both engines of the die are idle.
Without an ``OPK_RESUME`` the lost operation stays held (the die state shows it).

Die state output
----------------

``cs_die_state[DIES_PER_CH*16-1:0]`` (page "Interfaces", "Channel sequencer c to register file:
die state") is a register, loaded every cycle, die ``d`` in ``[16d +: 16]``:

.. list-table::
   :header-rows: 1

   * - bits
     - meaning
   * - ``[0]``
     - the die's active engine holds an operation
   * - ``[4:1]``
     - that operation's kind (``OPK_*``; zero when ``[0]`` is 0)
   * - ``[5]``
     - the other engine holds an operation: a suspended program or erase, or one whose suspend is
       being resolved or whose done is pending after the suspend
   * - ``[9:6]``
     - that operation's kind (zero when ``[5]`` is 0)
   * - ``[10]``
     - the die is offline
   * - ``[11]``
     - a resume is pending
   * - ``[15:12]``
     - zero

It lags the engines by one cycle.

Arbitration and interleaving
----------------------------

An engine requests the bus only for a segment it can run now; engines in a busy wait, waiting for
slots, SYNCs or status bytes do not hold the bus. The arbiter grants when the generator is free:
high class first (read command phases including the cache commands, suspend, resume), round robin
within each class (``bnf_arb_prio`` over the two ``bnf_arb_rr`` results). At most one data segment
(``SEG_RDDATA``, ``SEG_RDDATA_C`` or ``SEG_PROG``) is outstanding: the next one is granted only
after the previous one's closing SYNC has come back. Command, status and poll segments are still
granted meanwhile, so a read command phase that becomes ready waits behind at most the one data
transfer already on the bus instead of every transfer the micro-op FIFOs could hold. While an
engine reads the per-plane status of a multi-plane program or erase (its two ``SEG_POLL``
segments, from the first one's request to the second one's status byte), no data segment is
granted either: otherwise a data segment granted between the two reads would delay the second
one by a whole page transfer (9,216 PHY cycles for eight codewords), and with it the die's done
and so its next program. The two reads cost the bus about 50 PHY cycles. Nor is one granted
while an engine is ready to act on a suspend and waits only for the outstanding data segment
(see "Suspend and resume"): it then decides and requests its suspend before the next transfer.
The grant is
registered; the next cycle copies the owner's fields into the generator, so a segment starts three
cycles after its request when the bus is free.

Slot reservation: an engine reserves its slots after its last busy wait and before its data-out
(the die holds the page meanwhile). The reservations go to the buffer on two lanes: those of
operations with ``rctx_vld`` (re-reads and soft reads of a recovery context, the buffer's
progress requests) on the recovery lane ``cs_rc_alloc``, every other one on ``cs_alloc``. Each
lane serves its engines round robin; a request is held until accepted (all or none), its slots
arrive on the lane's grant (``cs_agnt_valid`` or ``cs_rc_agnt_valid``, the slot on
``cs_agnt_slot``) one per cycle, and the lane presents its next request only after they have
arrived. The lanes are independent: a first read that does not fit (the buffer accepts it only
if it leaves the progress reserve free, page "Buffer manager", section "Progress reserve and
freedom from deadlock") never holds back a re-read of another die of the channel, so the
recovery contexts that hold the slots it waits for can progress and free them. The buffer runs
one grant sequence at a time, so the two lanes are never granted in the same cycle. Meanwhile
other engines' segments use the bus. A re-read of the die that holds the waiting first read is
not reached this way: the die is busy with that read, and the re-read waits in the die
scheduler. Give-back: an engine in ``CX_ALLOC`` with a first read (``OPK_READ`` without
``rctx_vld``, a chained or multi-plane one included) whose reservation has not been accepted
by the second prescaler tick after it entered the state, in a cycle with ``sd_rr_wait`` of its
die set (registered), withdraws its request and ends the read without data-out: a done with
status ``ST_REQUEUE`` (both planes' codes for ``mp = 1``), ``offline = 0``. An acceptance in the
same cycle wins. The withdrawal is the engine dropping its request to the lane (``al_wd``,
not presented again) and, when the lane's output register holds that request, the lane
dropping ``cs_alloc_valid`` without ``cs_alloc_ready``, the one withdrawal the buffer's
allocate handshake allows (page "Interfaces", "Buffer agent port"); the pool keeps nothing for
a withdrawn request. The page stays in the die's data register (or the cache register of a
chain) and is lost to the next command; a chain left open is closed by the next operation's
3Fh as usual ("Cache reads"). The scheduler requeues the read (page "Die scheduler", "Reads in
recovery", R8), and it comes back as a new operation that reads the array again. The wait of
1,024 to 2,048 cycles keeps a read that waits only behind other grant sequences from giving
its die back; the refusal the give-back is for does not end by itself.

Done reporting: engines with a done request are served round robin into the ``cs_done``
register; an engine becomes idle when its done is loaded.

Return routing
--------------

The generator pushes a route entry for every micro-op that returns something: a SYNC
(``{sync, engine}``) or a DOUT to the sequencer (``{count - 1, engine}``) into the read-return
route FIFO, and every data-in codeword (``{engine}``) into the CRC route FIFO. The returns come
back in micro-op order, so each pops or counts down the head entry. The generator stalls a
micro-op whose route FIFO is full. The checker compares ``ph_sync_ce`` with the routed engine's
die.

Latency and throughput
----------------------

One micro-op per core cycle; a segment of ``n`` micro-ops occupies the generator ``n + 1``
cycles (plus stalls on a full micro-op FIFO, a full route FIFO, or the confirm step). Operation
intake: one operation per two cycles. Done: one per cycle.

Timing: the bus arbiter's grant is registered before the field copy; the column address is two
shift-and-add stages; the generator's table is a case on two small registered fields; every
output is a flop or a FIFO head.

Errors
------

- ready/busy time-out: reset, retry or ``TIMEOUT``, offline as above;
- program and erase fail bits: ``PROG_FAIL``, ``ERASE_FAIL`` (status byte in ``data[7:0]``);
- write-path CRC mismatch: no confirm, FFh, busy wait, ``INT_DATA_ERR``; in either plane of a
  multi-plane program both planes end with ``INT_DATA_ERR`` (see "Multi-plane commands");
- offline die: ``DIE_OFFLINE``;
- a first read refused its slots while a re-read of its die waits: ``ST_REQUEUE``, no data-out
  (see "Arbitration and interleaving"; not a failure, never in a completion).

Implementation
--------------

The sequencer is split by function into these modules, connected by name; a module with
handshakes or one-hot selects has a bound checker ``<module>_chk``.

.. list-table::
   :header-rows: 1

   * - module
     - function
     - checker
   * - ``bnf_chseq``
     - operation register, engine array, owner-field select for the generator, code-table
       ``CW_BYTES`` registers, busy-timer prescaler, ``cs_code_busy``, the read-level sweep
       token and the ``cs_sw_*`` fields of its owner
     - yes (port handshakes, per-engine one-hot selects, one running engine per die)
   * - ``bnf_chseq_die``
     - dispatch of the operation register, die state (active engine, offset set, offline,
       resume pending, cache-read chain), resume start, immediate done, ``cs_ctx_busy``,
       ``cs_die_state``
     - yes
   * - ``bnf_chseq_rlt``
     - read-level tracking: the tracked-offset table of the channel's dies (``bnf_rlt_table``),
       the lookup of each operation as the operation register takes it and the translation of
       a read's offset set, the update on retry success, the RLT_TRK read-out (the Read-level
       tracking page, "Use in reads and the retry ladder")
     - the table's own (``bnf_rlt_table_chk``)
   * - ``bnf_chseq_bus``
     - bus arbiter: class priority, round robin per class, one data segment outstanding,
       registered grant
     - yes
   * - ``bnf_chseq_ret``
     - read-return and CRC route FIFOs, per-engine return events
     - yes
   * - ``bnf_chseq_done``
     - done arbiter and ``cs_done`` register
     - yes
   * - ``bnf_chseq_slot``
     - reservation on two lanes (``cs_alloc``, ``cs_rc_alloc``, their grants) and release
       (``cs_free``) ports
     - yes
   * - ``bnf_chseq_slot_lane``
     - one reservation lane: round robin over its engines' requests, the output register, the
       count of the grants still to come and their routing to the engine
     - no (covered by the slot ports' checker)
   * - ``bnf_chseq_ctx``
     - one engine: state register, die state updates, bus, slot and done requests and their
       fields; connects the engine's parts below
     - yes (requests held until served, events in their states; also the flow decisions)
   * - ``bnf_chseq_ctx_swp``
     - an engine's read-level sweep registers: ``n``, the read index, the abort mark, the
       result's status and word 1
     - no (covered by the engine's checker)
   * - ``bnf_chseq_ctx_op``
     - an engine's operation registers, column address, sequence registers (plane, sub-read,
       retries, time-out reset, multi-plane phases, busy-making segment, chain close), CRC
       verdict count, plane field selection, read-ahead row and form of a chained read
     - no (no handshake; covered by the engine's checker)
   * - ``bnf_chseq_ctx_flow``
     - an engine's flow decisions: next state and segment, and the one-cycle events the other
       parts act on (busy wait end, status check, failure, time-out reset and retry, planes,
       sub-reads, suspend resolution, cache-read chain and the close of a chain left open,
       finish)
     - no (combinational; covered by the engine's checker)
   * - ``bnf_chseq_ctx_busy``
     - an engine's busy timer and limit, ready/busy guard, poll interval
     - no (no handshake; covered by the engine's checker)
   * - ``bnf_chseq_ctx_slot``
     - an engine's slot lists, grant count, release walk
     - no (covered by the engine's checker)
   * - ``bnf_chseq_ctx_susp``
     - an engine's suspend bookkeeping and aux-done fields
     - no (covered by the engine's checker)
   * - ``bnf_chseq_ctx_rpt``
     - an engine's result status per plane (failure precedence), offline flag,
       status/ID/feature bytes
     - no (covered by the engine's checker)
   * - ``bnf_chseq_gen``
     - micro-op generator: segment and step registers, step conditions and stalls, micro-op
       payload, micro-op FIFO
     - yes
   * - ``bnf_chseq_gen_tab_arr``
     - micro-program table rows of the array segments (``SEG_RDCMD``, ``SEG_RDDATA``,
       ``SEG_RDDATA_C``, ``SEG_FEATDATA``, ``SEG_CACHE``, ``SEG_CACHE_END``, ``SEG_PROG``,
       ``SEG_ERASE``)
     - no (combinational table)
   * - ``bnf_chseq_gen_tab_ctl``
     - micro-program table rows of the control segments (reset, read ID, status, suspend,
       poll, features, resume)
     - no (combinational table)

At the top level
----------------

Suspend and resume (``OPK_SUSPEND``, ``OPK_RESUME``, the vendor opcodes from registers), the
read-offset set-features before a read, the multi-plane commands and the cache reads run in
this unit's smoke test and, issued by the die scheduler (page "Die scheduler", sections
"Suspend and resume", "Multi-plane pairing", "Cache-read chaining"), in the top-level tests of
the Test plan page (``suspend_*``, ``multiplane_*``, ``cache_read*``).

The withdrawal of a suspend runs in the smoke test's suspend-withdrawal cases (the bench drives
``sd_rd_wait`` per die, all ones in every other case): a program sent the suspend in its data-in
with the flag cleared before the data-in ends (withdrawn, no command; a second suspend with the
flag set holds it and the resume completes it; stuck busy, it still times out within its limit),
the flag set throughout (the command after the confirm), a multi-plane program (suspend in plane
one's data-in, flag cleared in plane two's), an erase sent the suspend in its command phase, an
erase whose busy wait begins while another die's data-out is outstanding (the decision waits for
that segment's SYNC), a program whose data-in ends as another die's data-out is requested (the
suspend command never enters the micro-op stream while that transfer is in flight), an erase
retried after a time-out with its suspend command sent (sent again, not withdrawn), and the die
state and a later read after a withdrawal. Expected outcomes come from the bench's reference
functions; ``bnf_chseq_ctx_chk`` and ``bnf_chseq_die_chk`` check that a withdrawn suspend sends
no suspend segment, that its done is ``OPK_SUSPEND`` with ABORTED and ``susp_done = 0``, that the
engine returns to its busy wait and the die's active bit flips back in that cycle, and that a
suspend segment is requested only with the die's registered read-waiting bit set (or the command
sent before) and no data segment outstanding. In the top level the withdrawal runs in
``suspend_read_left`` (Test plan page).
