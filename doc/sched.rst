Die scheduler (bnf_sched)
=========================

The die scheduler keeps every accepted command on a queue of its die and class, enforces the
ordering rules, and hands die operations to the channel sequencers. Interfaces are those of
the Interfaces page (``qm_cmd_*``, ``sd_done_*``, ``dh_stg_*``, ``rc_rd_*``, ``qm_abort_*``,
``sd_op_*``, ``sd_rr_wait``, ``cs_done_*``, ``cs_ctx_busy``).

Entries
-------

The scheduler holds ``NE = NUM_TAGS + NRR`` entries in flops: entry ``t < NUM_TAGS`` belongs to tag
``t``; entries ``NUM_TAGS .. NE - 1`` are re-read entries (``NRR = max(2, NUM_TAGS / 4)``) taken
from a free list for each ``rc_rd_*`` request, which is held off (``rc_rd_ready = 0``) while none
is free. An entry records: die, class, kind, row, codeword range, code, feature address and data,
the no-pair and no-cache flags, for programs the staged-codeword count and the slot of each
codeword, for re-reads the command's tag, context, offset set and soft flag, the insertion time (in
units of 64 cycles), the predecessor-wait bit, the successor pointer, the "latest for its block"
bit, the aborted bit, the queue it was written into (its class, or the write or erase class for a
read placed behind a program or erase, rule 1), the reads-first mark (S9), and the next pointer of
its queue; for tag entries also the number of reads of its block that a program or erase waits for,
and, for a read, the hold bit and the pointer to the program or erase that counts it (section
"Reads in recovery"). Beside the entries, ``bnf_sched_age`` holds per entry one bit per entry of
its die accepted before it (rule 5).

Classes
-------

``C_HRD`` host read (ring 0 reads), ``C_BRD`` background read (ring 2 reads), ``C_WR`` write
(programs of rings 1 and 2), ``C_ER`` erase and maintenance (ring 3: erase, reset, read ID, read
status, get and set features, read-level sweep): a read of any ring other than ring 0 is a
background read, a program of any ring a write, and every other command of any ring is in
``C_ER``. A re-read takes the class of its command's read
(host or background). A read-level sweep (``OPK_SWEEP``, the Read-level tracking page, "Sweep
command") is scheduled as an erase is, except that it is never paired (P rules: only reads,
programs and erases pair), never chained (only reads chain), never suspended and requests no
suspend (S rules: only programs and erases are suspended, only reads request it); it goes to
the die with ``nreads = 1`` and ``oset = OSET_DEFAULT`` (the sequencer takes ``sweep_num``).

Rules
-----

1. Insertion. A command from ``qm_cmd_*`` (or a re-read from ``rc_rd_*``; a command has priority
   when both arrive) is appended at the tail of the queue of its die and class (a re-read at
   its front, behind the re-reads already there: R8), with one exception: a read command
   whose same-block predecessor (rule 2) is an entry of the die's ``C_WR`` or ``C_ER`` queue, either
   a program or erase (or read-level sweep) that is queued or on the die (issued and not done,
   suspended included), or a read placed there before and not
   yet issued, is appended to that entry's queue instead. It keeps its kind (it goes to the die
   as a read) and is scheduled as a head of that class (rules 5 to 7). A read-queue head
   therefore never waits for a program or erase: not for a queued one, which may in turn wait
   for re-reads of the read queues (section "Reads in recovery"), and not for the one on
   the die, which would hold the reads queued behind the head, and their suspend (S1), until
   its end. A predecessor whose done or leave is taken in the update cycle still places the
   read, which then waits for nothing. A placed read does not request a suspend (S1 looks at
   the read queues), never chains (C2 looks at the read queues) and pairs only with a read
   placed in the same queue (P2). It makes its die take, of the write and erase classes, only
   the entries it waits for until it has been issued, and those from anywhere in their queue
   (section "Reads behind a program or erase of their block").
2. Same-block order. On insertion the entry's (die, block) is compared, in parallel, with every
   valid entry whose "latest for its block" bit is set (block = ``row[19:8]``). At most one
   matches. If one does, the new entry's predecessor-wait bit is set, the matching entry's
   successor pointer names the new entry and its latest bit is cleared. The new entry's latest bit
   is set. A read-level sweep takes part like an erase (it reads its block). Commands without a
   block (reset, read ID, read status, get and set features) take no part in this. Re-reads
   take no part either (they re-read a page whose command is already on the
   same chain and past its predecessor; a program or erase behind that command waits for them,
   section "Reads in recovery"). When the new entry and the matching entry are both
   reads (tag entries of kind read), the link is a read-after-read link (a bit kept with the
   successor pointer). If that matching read has already been issued (rule 6; it is on the die,
   or it is issued in the update cycle), the new entry does not wait: its predecessor-wait bit
   stays clear and no link is kept, but the matching entry's latest bit is still cleared.
3. The predecessor-wait bit of an entry clears when its predecessor's array operation ends
   (rule 9), when the predecessor leaves without one (abort, staging error, offline; rule 7),
   or, over a read-after-read link, when the predecessor is issued (rule 6, a pair's partner
   included: it is issued with its head, P4); that issue also ends the link, so the
   predecessor's done releases nothing. An entry is eligible when its predecessor-wait bit is
   clear, for a program, all ``cw_cnt`` codewords are staged (rule 4), for a program or
   erase, every read of its block that it counted has closed (section "Reads in recovery"),
   and, for a first read, its die's re-reads-first bit is clear (R8).

   Read after read. A read does not change its block, so a read behind a read of its block
   needs only to stay behind it, not to wait for its array operation. Same-block order still
   holds: the successor is issued only after its predecessor, and a die runs one operation at a
   time (its busy bit, from the issue to the done), so it starts on the die only after the
   predecessor's done. A program or erase never waits over a read-after-read link: it waits for
   the done of its own predecessor, and that read, issued after every older read of the block,
   ends on the die after them. The cases that end an entry early keep this:

   - abort: an aborted read behind a read leaves (rule 7) once its predecessor has been issued,
     and releases its own successor then, which may be a program or erase that becomes eligible
     while the older read is still on the die; it still starts only after the die's done;
   - offline: entries of an offline die leave as in rule 7, once their predecessor-wait bit is
     clear;
   - suspend: a read released while its die is suspended is one more read for the suspended die
     (S2, S4; the resume is checked against the current read-waiting state); a die with a
     suspended program or erase starts no program or erase (S3), so a program or erase released
     early cannot start before the suspended operation ends;
   - pairing: a pair's two entries are issued together and both release their read-after-read
     successors; the die is busy until the second half of the pair's done (P5).
4. Staging. Each ``dh_stg_*`` report with ``err = 0`` records the slot of codeword ``cw`` and
   increments the staged count of the tag's entry. A report with ``err = 1`` removes the program
   when it reaches its queue's head (rule 7) and answers ``sd_done`` with HOST_RD_ERR. A report
   for a tag that holds no entry (its program has already left, aborted or on an offline die) is
   dropped, so it never counts for the tag's next command. This relies on an ordering of the
   queue manager and the DMA: a program reaches the scheduler behind at most ``NUM_TAGS - 1``
   commands, each accepted in two cycles, while its first staging report follows the host read
   of a whole codeword and its encode (several hundred cycles), so no report precedes its
   program's acceptance.
5. Per-die candidate, evaluated for every die that is not busy and not offline. A head of
   ``C_BRD``, ``C_WR`` or ``C_ER`` that is eligible and older than ``cfg_age_limit`` is aged;
   the age of an entry counts from its acceptance (rule 1, a few cycles after the queue manager
   allocated its tag) in units of 64 cycles. With no aged head the candidate is the head of
   ``C_HRD`` if eligible, else ``C_BRD``, else ``C_WR``, else ``C_ER``, with one exception: an
   eligible re-read at the head of ``C_BRD`` goes before a head of ``C_HRD`` that is not a
   re-read (re-reads go before first reads: the recovery contexts they serve hold slots, and a
   first read refused its slots gives its die back for them, section "Reads in recovery", R8).
   With an aged head the candidate is the oldest of the die's aged heads, where an eligible
   ``C_HRD`` head older than ``cfg_age_limit`` takes part too (it is then older than every head
   that is aged later) unless the re-read exception puts it behind the ``C_BRD`` head. So an
   aged head goes before every eligible head of its die, of any class, that was accepted after
   it, and aged heads go in the order of their acceptance (an aged erase does not wait for
   younger aged programs, nor an aged background read for younger host reads). Only queue heads
   are candidates: an ineligible head blocks the entries behind it in its class (not the other
   classes). Two exceptions: a die with an open cache-read chain, whose candidate may be a read
   from behind the head of a read queue (C4); and a die that holds a read placed behind a
   program or erase of its block (rule 1), which takes its write and erase candidates by D2 and
   D3 (section "Reads behind a program or erase of their block"), one of them from behind its
   queue's head.

   Age order. ``bnf_sched_age`` keeps, per entry, one bit per entry of the same die that was
   accepted before it (the whole set written by the insertion's update stage, and the new
   entry's bit cleared in every other entry's set). The candidate stage registers the aged
   candidates it found (at most four per die) and takes, on a die with an aged head, the aged
   candidate that no entry of that registered set precedes; its aged candidates must all be
   in the set, or the die takes no candidate in that cycle (a head has aged, become eligible
   or changed since; the set follows one cycle later, and after an issue the channel's hold of
   rule 6 covers that cycle). No compare of ages or time stamps is made in the candidate
   stage: one AND-OR over the set per entry, then the one-bit select of each head, as for its
   eligibility.

   Bound. Once a ``C_BRD``, ``C_WR`` or ``C_ER`` head is aged, at most one command of its die
   accepted after it starts on the die before it (one decided before it aged), two with an open
   cache-read chain (the successor named before it aged, C4), except where its class is held
   back: a write or erase head while its die has a suspended program or erase (S3), or, once
   that operation has ended, while a read accepted for the die up to its end has not been
   issued (S9: at most the reads that were then in the scheduler), a write or erase head that
   is no dependency entry in dependency mode (D2).
6. Per channel, a round robin over the channel's dies that have a candidate and whose sequencer
   context is free (``cs_ctx_busy`` low) picks one die; its candidate is removed from the queue
   head, the die becomes busy with that entry, and the operation goes to ``sd_op_*``. At most one
   operation per channel per cycle. The round robin starts at the die after the last die of the
   channel whose decision was carried out: its pointer moves past a die when that die's
   operation is issued or its head leaves (rule 7), and not for a suspend or resume (S1) or a
   decision that is dropped (rule 8, R8, D4: the entry stays in its queue), so a die whose issue
   was dropped keeps its turn. A die that has a candidate and a free context at every pick of
   its channel is therefore passed over by at most ``DIES_PER_CH - 1`` issues and leaves of
   queued entries of the channel's other dies (suspends and resumes, which go first, come on
   top). The pointer is written from the registered decision and whether it was carried out,
   two cycles after the pick, while the channel is still held (section "Implementation"). The
   candidate stage and the channel stage are separated by a register; a candidate is
   re-qualified against the die's busy bit and its queue head in the channel stage, so a stale
   candidate is never issued.
7. Heads that leave without an operation: an aborted entry, a program with a staging error, and
   any entry of an offline die other than a die reset leave their queue once they are at its
   head, their predecessor-wait bit is clear and, for a program or erase, every read it counted
   has closed (the reads still point to its entry), one per queue per cycle, regardless of the
   other conditions of eligibility, and report ``sd_done`` with the first of ABORTED,
   DIE_OFFLINE, HOST_RD_ERR that applies (the precedence of the Interfaces page); a re-read
   entry instead reports ``sd_rd_drop_*`` with its context and ``status`` ABORTED or
   DIE_OFFLINE. A program leaves only once its staging has settled (all codewords staged, or the
   DMA's error report); when all were staged, its slots go back to the buffer pool on
   ``sd_free_*``, one per cycle, and no other leave is decided until they have. Waiting for the
   predecessor keeps a same-block chain unwinding in submission order: with A, B, C to one block
   and B aborted, C stays behind B, and B behind A, until A's array operation ends (or, when A
   and B are reads, until A is issued: rule 3).
8. Abort (``qm_abort_*``) sets the aborted bit of the tag's entry (also of a command offered on
   ``qm_cmd_*`` or in the insertion pipeline) and of every re-read entry of that tag, including a
   re-read accepted in the abort cycle. An entry released in the abort cycle is not marked (its
   done or leave already reports it). An operation already on the die is not affected; its
   entry is released by its done, which reports the die's status. That includes an operation
   whose done the sequencer has already handed over while it waits in the done input stage
   (rule 9): its entry is still on the die and is marked, and the done then reports the die's
   status as for any operation on the die (the aborted bit changes no done's report). The
   arbitration stages decide from registered state, so a decision taken before an abort's
   marks can still be in flight for three cycles: every issue decided in the abort cycle or in
   the three cycles after it is dropped (the entry stays at its queue head and is decided again:
   an aborted one then leaves with ABORTED). So a command aborted at any time before its
   operation is issued (offered on ``qm_cmd_*`` and accepted after the abort, in either
   insertion stage, queued, or already chosen by the arbitration stages) never reaches its
   die.
9. Done. ``cs_done_*`` of channel ``c`` and die ``ce`` ends the die's busy state; the entry's
   successor (rule 2), if its link is still kept (rule 3), is released; an entry that is still
   latest for its block clears that bit; a read command closes unless its done with OK left
   codewords in recovery (section "Reads in recovery");
   ``sd_done_*`` reports the command (tag, status, data); a re-read reports nothing when its
   status is OK (its data arrives through the PHY adapter) and ``sd_rd_drop_*`` otherwise, with
   the die's status (TIMEOUT, DIE_OFFLINE); the entry is freed (a re-read entry returns to its
   free list). ``offline = 1`` marks the die
   offline (rule 7). A done with status REQUEUE is not an end: see R8. An offline die takes no
   candidate but a die reset at the head of its ``C_ER`` queue; that reset's done with status OK
   brings the die back online (the Channel sequencer page: the reset clears the die's offline state
   when it becomes ready).

   Each channel's dones enter the done input stage (section "Pipeline and timing"), a
   two-word FIFO per channel whose not-full flag is ``cs_done_ready``; the scheduler takes the
   buffered dones one per cycle, round robin over the channels, and everything above happens
   in the cycle a done is taken, at the earliest one cycle after its port handshake. The dones
   of one channel are taken in the order the sequencer gave them; those of different channels
   were never in a fixed order. Until its done is taken a die stays busy (or, for a suspend or
   resume, ``swait`` or ``rwait``), so no operation is issued to it on the strength of a done
   that is still in the stage; this holds for an offline flag too, which marks the die offline
   in the cycle its done is taken.
10. ``sd_done_*`` is a FIFO output; when it is full the buffered dones and the head removals of
    rule 7 wait; a channel's ``cs_done_ready`` falls once its stage holds two dones.
11. Suspend, multi-plane pairing and cache-read chaining extend rules 5 and 6: see "Extensions".
12. Reads in recovery extend rules 3 and 7 for programs and erases: see the next section.
13. Reads placed behind a program or erase of their block extend rules 5 to 7: see section
    "Reads behind a program or erase of their block".

Reads in recovery
-----------------

A read command's done with OK hands its ``cw_cnt`` codewords to the recovery controller, which
may re-read any of them later (retry-ladder and soft re-reads, ``rc_rd_*``) and reports each on
``rc_cw_*`` when it is finished (the Recovery controller page). Re-reads take no part in
same-block order (rule 2): they are ordered by this section instead. Without it, a program or
erase behind the read on its block would be released by the read's done (rule 9) and could run
before a re-read, which would then read erased or new data.

R1. Closed read. A read command (a tag entry of kind read) is closed when it has left without an
    operation (rule 7), when its done has come with a status other than OK (no codeword of it
    reached the recovery controller), or when its done has come with OK and every one of its
    codewords has been reported on ``rc_cw_*``. ``bnf_sched_rtrk`` counts the codewords in
    recovery per tag: ``cw_cnt`` added at the done, one taken per report (a report may precede
    the done's acceptance), so the read's tag entry is "in recovery" while its count is above
    zero. The queue manager holds the tag until its last report, so the entry is not reused
    meanwhile, and it keeps its die and row: it takes part in the compare of R2 after its done.
R2. Counting. On its insertion, a program or erase compares its (die, block), in the compare
    stage of rule 2 and over every tag entry, with the read commands that are not closed (queued,
    on the die, or in recovery). Each such read that is not already counted by an older program
    or erase is counted by it: the read's hold bit is set and its pointer names the new entry,
    and the entry's count is the number of such reads (written by the update stage). A read
    already counted by an older program or erase of its block is not counted again: the new
    entry is behind that one on the block (rule 2) and waits for its done or leave, which comes
    only after the read has closed. So a program or erase is eligible (rule 3) only once every
    read command of its block that was submitted before it has closed, whether that read was
    queued behind it, on the die or already done when it arrived, and however many reads of the
    block come before it (a chain of reads, each released at its predecessor's issue, closes in
    any order).
R3. Closing. When a read with its hold bit set closes (its leave, its done, or the report that
    brings its count to zero), it takes one off the count of the entry it points to and clears
    its hold bit. The events are registered and applied one cycle later, from the state of that
    cycle: a done that left codewords in recovery does not close the read, and a read counted
    in the cycle of its close event is taken off in the next. Up to three reads close in one
    cycle (a leave, a done, a report), each with its own decrement.
R4. A read behind a read is still released at its predecessor's issue (rule 3): reads do not
    change the block. A program or erase behind a program or erase waits for that one's done as
    before (it counts only the reads submitted after it, or none).
R5. Progress. A program or erase that waits for R2 holds its queue's head, and the reads queued
    behind it on its block wait for it (rule 2), but no read-queue head waits for it: a read
    behind a queued program or erase of its block is placed in that entry's queue (rule 1), and
    a read behind such a placed read too. The re-reads of the reads it counted are entries of
    the die's read queues, whose heads wait at most for older reads (read-after-read links),
    which are issued without any program or erase; so the re-reads reach the die, the reads'
    codewords are reported, the reads close and the program or erase becomes eligible. The
    recovery controller's re-reads do not depend on the scheduler for anything else than these
    entries (re-read entries are freed by every re-read's done or leave).
R6. Abort and offline. An aborted program or erase that counted reads leaves (rule 7) once they
    have closed. On an offline die the reads' re-reads leave with DIE_OFFLINE and are answered on
    ``sd_rd_drop_*``, so the recovery controller reports their codewords and the reads close.
R7. Cost and latency. Per tag entry: a count (``log2(NUM_TAGS) + 1`` bits), a hold bit and an
    entry pointer; per tag, the compare of R2 shares the die and block compare of rule 2. A
    program or erase behind a read with no codeword in recovery becomes eligible one cycle later
    than its predecessor-wait bit clears (the close is registered), two cycles after the read's
    done; behind a read in recovery, two cycles after the last codeword's report.

The bound checker ``bnf_sched_ent_chk`` checks: a close never takes a count below zero; a
read's hold points to a valid, unissued program or erase of the read's die with a nonzero count;
the update stage writes no tag entry that is held, counted or in recovery; and no program or
erase is issued or leaves while its count is nonzero.

R8. Requeue. The scheduler reserves no slots for a read: the sequencer reserves them after the
    read's array read, before its data-out, first reads and re-reads on separate lanes of the
    buffer's allocation, so a first read that does not fit never holds back a re-read of
    another die (page "Channel sequencer", "Arbitration and interleaving"). A die is busy with
    a read from its issue to its done, the time the read waits for slots included, and a
    re-read of that die waits in its queue meanwhile: if every slot in use belonged to recovery
    contexts waiting for re-reads of that die, the read would wait for ever. So the die is given
    back:

    - a re-read goes to the front of its queue, behind the re-reads already there (rule 1), so
      the re-reads of a read queue always lead it, in their order of arrival, and a queue holds
      a re-read exactly when its head is one;
    - ``sd_rr_wait[d]`` (a register per die, to the sequencers) is set while a re-read entry of
      die ``d`` is queued;
    - a first read (a tag entry, no ``rctx_vld``) whose reservation has not been accepted for
      two ticks of the sequencer's 1,024-cycle prescaler while ``sd_rr_wait`` of its die is set
      withdraws its request and ends with a done of status REQUEUE (both planes of a
      multi-plane read), without data-out (page "Channel sequencer");
    - the scheduler takes that done like any other (rule 9) but ends nothing: no ``sd_done``, no
      successor release, no close (R1, R3), no latest-bit change, the entry is not freed. The
      entry (each entry of a pair, partner first) goes back to the queue it was issued from, at
      its head, or behind the last of the re-reads that lead the queue, so the order of the
      queue's other entries is kept and the re-reads go first. The die stays busy until the
      entry is back in its queue, so nothing behind it is issued first. A cache-read chain of
      the die is closed (C5). The read is issued again later as a new operation of its die and
      repeats its array read;
    - the requeue sets the die's re-reads-first bit (a register per die), which clears once no
      re-read of the die is queued; while it is set, no first read of the die is eligible
      (rule 3), wherever it is queued.

    Progress. A re-read needs slots of the recovery lane only, which a first read never holds
    back (page "Buffer manager", "Progress reserve and freedom from deadlock"), and a queued
    re-read is eligible (it waits for no predecessor). After a give-back the die's re-reads lead
    its read queues, and no first read of the die can take the die before them: a first read of
    a read queue is behind them, and one that rule 5 would put ahead of a read-queue head (a
    read placed in a write or erase queue and aged, rule 1, D3) is not eligible under the bit.
    Programs and erases that go first hold no read slots and end. So every give-back is followed
    by the issue of the die's queued re-reads before its next first read, and the first read
    that gave the die back waits only for them. Each recovery context makes a bounded number of
    re-reads (the retry ladder, then one soft read), and new contexts of the die come only from
    its first reads, which wait meanwhile; so the contexts end, free their slots, and the read
    that gave the die back is accepted, with no state in which the slots wait for the die and
    the die for the slots. ``sd_rr_wait`` is set whenever a re-read of the die is queued, which
    is the only case in which the die can hold a re-read back: a first read refused its slots
    while no re-read of its die is queued waits for frees that need no operation of its die.

    The requeue goes through a one-entry register in ``bnf_sched_queue``: it is written when the
    done is taken and applied in the first cycle without an insertion or a pop on that queue
    (insertions come every other cycle at most; the only pop of a busy die's queue is a leave);
    while it is full no done is taken (one requeue at a time, one or two cycles each). An
    insertion that changes the head of a queue that is not empty (a re-read in front of a first
    read, a requeued read at the head) drops every decision taken in the three cycles after it,
    as an abort does (rule 8), so a pop never takes the new head for the entry decided before.
    A read of the requeued read's block behind it was released at its first issue (rule 3) and
    may run before its repeated array read: reads do not change the block, and a program or
    erase of the block counts the requeued read (R2, it is not closed) and waits for it. The
    requeue costs the read one more array read; the wait of two prescaler ticks keeps a read
    that is only waiting for a grant sequence or two from giving its die back, and re-reads are
    rare where throughput is measured.

Reads behind a program or erase of their block
----------------------------------------------

A read placed in a write or erase queue (rule 1) waits for the program or erase of its block in
front of it, queued or on the die: it has to read what that operation wrote, so it does not
suspend it (S1 looks only at the read queues) and is not served while it is suspended. That
operation is the read's dependency, not one of the waits that S9 bounds. So that the read waits
behind no other, the die's programs and erases are ordered around it: its dependency goes next
on the die, ahead of any other program or erase whatever its age, and no other is issued on the
die until the read has been.

D1. Dependency entries. A tag entry queued in a ``C_WR`` or ``C_ER`` queue is a dependency entry
    when it is a placed read, or when its same-block successor (rule 2, while the link is kept)
    is a dependency entry. The program or erase that a placed read waits for is one while it is
    queued, and so is every queued entry of its block in front of it in those queues.
    ``bnf_sched_dep`` marks them from the entry flops, one link per cycle: a placed read in the
    cycle after its insertion update, its predecessor one cycle later, and so on; a mark clears
    when its entry is issued or leaves.
D2. Dependency mode. A die that holds a dependency entry is in dependency mode (a register per
    die, one cycle after the marks). In that mode the die takes, of the ``C_WR`` and ``C_ER``
    classes, only dependency entries: a write or erase head that is not one is no candidate,
    whatever its age, except under D5. The read queues are not affected: their heads go as in
    rule 5 (before the dependency entries unless an older one of those is aged), and a
    dependency program or erase on the die is suspended by them as any other (S1). The mode
    ends when the die's last placed read has been issued or has left.
D3. Designated entry. Per die ``bnf_sched_dep`` registers one designated entry: the lowest
    numbered placed read that is eligible (rule 3) or must leave (rule 7), else the lowest
    numbered other dependency entry that is, with its queue class. In dependency mode the
    candidate of a die that is not busy (rule 5) is: with an aged candidate, the oldest of them
    (the aged heads of the read queues and, per write and erase class, its head if that is an
    aged dependency entry, else the designated entry if it is aged and of that class), else the
    read-queue heads as in rule 5, else a dependency entry heading ``C_WR``, then ``C_ER``,
    else the designated entry, else a ``C_WR`` head under D5. A dependency entry at its queue's
    head goes as a head (it pairs, P4, and the pairing hold P7 applies to it); the designated
    entry is taken from wherever it sits in its queue, and is held with the write class while
    the pairing hold of its die is set (which the mode ends for a write head that is not a
    dependency entry, P7). The candidate stage checks the
    designated entry against the current entry state (queued, eligible), since it is
    registered from the cycle before. A designated entry that must leave (aborted, staging
    error, offline die) leaves from where it sits once the die is not busy, after the heads
    that leave (rule 7), so that an aborted dependency never waits behind the entries that the
    mode holds back.
D4. Leaving from behind the head. An entry chosen from behind its queue's head is unlinked:
    ``bnf_sched_queue`` finds the entry before it by one compare over the entries (the queued
    entry of the same die and class, other than the queue's tail, whose next pointer names it;
    only the tail and entries that are not queued hold stale pointers), that entry takes its
    next pointer, and a chosen tail gives the tail to it. Such an entry never pairs (the
    queue's partner result belongs to its head) and is not popped in a cycle in which its queue
    takes an insertion (the decision is dropped and taken again, as after an abort, rule 8).
    The pairing walker takes the unlink as a change of the queue's head (P1): the queue's
    result and its walks in flight are void.
D5. Staging. While a dependency program of the die waits for its staging, a ``C_WR`` head that
    is not a dependency entry is still a candidate, after every other: the DMA stages programs
    in the queue manager's order, the programs staged before the dependency program hold write
    slots that it may need, and holding them back could stop the write pool. A program issued
    so is one more that the read waits behind. The candidate stage takes "waits for its
    staging" from the marks and the current entry state, not from a register: a dependency
    program's last staging report can make it eligible in the cycle in which its die becomes
    free, before it is the designated entry, and the ``C_WR`` head is no candidate from that
    cycle on.
D6. Bound. From its arrival to its issue a placed read waits for the program or erase that was
    on the die when it arrived (if any; a suspend would not help it), for the dependency
    entries of its block, and for no other program or erase, except:

    - under D5, a program staged before a dependency program that was not yet staged when the
      die became free;
    - with placed reads of two blocks on one die at the same time, each waits for the other's
      dependency entries too (the designated entries go lowest number first); no order avoids
      that for both;
    - a program or erase decided in the cycles before the read's die is in dependency mode
      (three to four cycles from the read's insertion update for a dependency right in front,
      one more per link) goes first, as if it had been on the die when the read arrived;
    - a read with more than one program or erase of its block queued in front of it waits for
      all of them: they are its block's.

    Its own block's operation counts as the read's one wait of S9 only when no other program
    or erase was on the die when the read arrived.
D7. Progress. A dependency entry waits for its predecessor (a dependency entry itself when it is
    queued in ``C_WR`` or ``C_ER``; otherwise a read of a read queue or an operation on the
    die), for its staging (D5 keeps the write slots moving) and for the reads it counted (R2),
    which sit in read queues or in recovery and wait for no program or erase (R5). The entries
    that the mode holds back wait only until the die's placed reads have been issued. Re-reads,
    the re-reads of the reads a dependency counted, and the reads of the read queues are never
    held by the mode; a placed read that gives its die back (R8) returns to the head of its
    ``C_WR`` or ``C_ER`` queue and is a dependency entry again. So nothing that a dependency
    entry waits for waits for an entry that the mode holds.
D8. Cost. A mark per tag entry; per die the mode and the designated entry (an ``NE``-way
    priority select per die into a register) and the staging bit (an ``NE``-way OR per die of
    the marks and the entries' staging flags, from flops, in the candidate stage); the compare
    of D4 over ``NE`` entries in the cycle of the pop, from flops. The mode adds no cycle to a
    decision.

The bound checker ``bnf_sched_dep_chk`` checks at every pop: an entry taken from behind its
queue's head is not the head, has no partner and meets no insertion into its queue, and every
other popped entry is its queue's head; at every issue of a write- or erase-class entry to a die
that was in dependency mode when its candidate was computed, that the entry was a dependency
entry then, a write head while a dependency program of the die was staging, or a die reset of a
die that was offline then (rule 9); and that a die's designated entry is an entry of that die.

Pipeline and timing
-------------------

- Insertion: compare stage (the block compare over ``NE`` entries, registered one-hot match),
  then the update stage (pointer and bit writes). Two cycles per insertion; the input is
  accepted every other cycle at most, which is far above the command rate.
- Per-die candidates are computed from registered queue heads and registered eligibility into a
  register per die; the channel round robin (over ``DIES_PER_CH``, rule 6) and the operation
  payload mux (one entry of ``NE``) form the next stage, registered into the ``sd_op_*`` output.
- Done input stage (``bnf_sched_dnin``): a two-word FIFO (``bnf_fifo_sync``) per channel takes
  ``cs_done_*`` (``ce``, ``kind``, ``tag2``, ``mp``, ``status``, ``data``, ``offline``,
  ``susp_done``; ``tag`` is not used, rule 9 names the entry by its die). Its outputs come from
  flops, so the multi-plane done split (P5), the done arbiter and every register a done
  updates (die busy and offline bits, entries and successor releases, the suspend controller,
  the read codewords in recovery, ``sd_done`` and ``sd_rd_drop``) are timed from flops: no
  path runs from a ``cs_done_*`` input port past the stage's FIFO storage, and
  ``cs_done_ready`` is a flop (the FIFO's not-full flag), not a function of the grant. A done
  is presented to the arbiter in the cycle after its port handshake; two words keep one done
  per channel per cycle when the arbiter takes that channel's done every cycle (a word is
  written while the other is read), and while the arbiter serves other channels the stage
  holds two dones before it holds the sequencer off. Each done so takes effect one cycle
  later than at the port: a die's next operation, the ``sd_done`` report and the suspend
  event are each one cycle later. A read's completion also waits for the decode reports of
  its codewords, which come after its done, so it is later only where the done is the read's
  last event.
- No ``NE``-way select and no 32-way arbitration sit in one cycle.

Extensions
----------

- Multi-plane pairing (``cfg_mp_en``): section "Multi-plane pairing".
- Cache-read chaining (``cfg_cache_en``): section "Cache-read chaining".
- Suspend and resume: see the next section. A cache-read chain (when it exists) is ended
  before its die is suspended; a pairing or chaining stage sits beside the suspend controller
  and feeds the same candidate inputs of the pick stages.

Multi-plane pairing
-------------------

``bnf_sched_pair`` finds, for the head of each queue, a partner in the same queue, so that the
two leave as one multi-plane operation (``sd_op_mp = 1``; the Channel sequencer page,
"Multi-plane commands"). Plane = ``block[0]`` = ``row[8]``; page = ``row[7:0]``.

P1. Window. The window of a queue is the entries at positions 1 to ``PAIR_WIN - 1`` behind the
    head (``PAIR_WIN = 4``). It is not built per queue: each channel has one window walker,
    ``bnf_sched_pair_walk``, shared by the channel's ``4 * DIES_PER_CH`` queues, which takes one
    queue per cycle into a pipeline of registered stages. The first stage chooses the queue:
    one whose window may have changed (a dirty bit per queue) by a round robin over the dirty
    queues, else the next queue of a plain round robin over all of them; the second reads its
    head and tail; each of the next ``PAIR_WIN`` stages reads one entry (one ``NE``-way select
    per stage: the entry's next pointer and its fields), so that the head and the window
    positions are followed one per stage from the head; the last stage compares the fields and
    writes the queue's result registers: the partner of P3 (its entry, position and the entry
    before it), or else a waiting partner (P7), the entry at position 1 and its validity, and
    whether the window was full (all ``PAIR_WIN - 1`` positions held entries). A position is
    valid when the entry before it was not the tail read in the second stage.

    The dirty bit of a queue is set when its head changes or it becomes empty or non-empty (a
    pop, with or without a partner unlinked, or an insertion into an empty queue), when an
    entry is taken from behind its head (D4) or inserted behind it (a re-read behind the
    re-reads that lead a read queue, or a requeued read behind them, R8; both counted as a head
    change), when its tail changes while its result is not known to be of a full window (an
    insertion into a queue with fewer than ``PAIR_WIN`` entries), and when the waiting partner of
    its result
    becomes eligible; it is cleared in the cycle the walker reads the queue's head, and an
    event in that cycle is covered by that walk. Changes are seen from the queue registers, one
    cycle after the update.

    A result is not stale in a way that matters: the queue's entries change only at its two
    ends, except for a chained read taken from behind the head (C4) and an insertion behind the
    head (R8), which count as a head change: each sets the dirty bit, cancels the walks in
    flight and clears the result, one cycle after the queue registers update as for a head
    change. An insertion at the tail changes only the tail entry's next pointer, so
    every valid position of a result stays what it was; the window can only grow, which sets the
    dirty bit. The middle of a queue changes only when a pair's partner is unlinked, and that
    happens only with the pop of its head (P4; a partner unlinked at the tail makes the entry
    before it the tail in the same pop), or when an entry is taken from behind the head (D4)
    or inserted behind it (R8), which is seen as a head change. So while the head is unchanged
    and no entry has been taken from behind it or inserted behind it, the entries of a result
    are still in their positions. A head change clears the result's valid bit in the next cycle
    and cancels every walk of the queue that read its head before the change, and the users
    compare the head with the one the result was computed for, so a result is never applied to
    another head (also not to the same entry returning to the head later). The fields compared
    do not change while an entry is queued, except eligibility, which only rises: a partner
    found stays eligible, which the users re-check, and a partner that becomes eligible after a
    walk is found at the queue's next walk (at its dirty bit for the waiting partner of P7,
    else by the round robin).

    Latency: the result of a walk is used from the ``PAIR_WIN + 3``-th cycle after the cycle in
    which its queue is chosen, and a dirty queue is chosen in the cycle after its dirty bit is
    set, unless other queues of the channel are dirty (one per cycle, round robin). A change is
    seen one cycle after the queue registers update and sets the dirty bit in that cycle. So a
    partner linked into a queue is found ``PAIR_WIN + 5`` cycles after the insertion's update
    (nine at ``PAIR_WIN = 4``), and up to ``4 * DIES_PER_CH`` cycles later when the channel's
    other queues change at the same time; a head issued before that leaves alone. A partner
    that becomes eligible after a walk is found by the round robin, at the latest about
    ``4 * DIES_PER_CH`` walks later (dirty queues go first); the waiting partner of P7 is found
    ``PAIR_WIN + 4`` cycles after its eligibility flag rises.

    The entry at position 1 of a host-read or background-read queue (of the read window of
    C2) is not taken from the walker: it is read for every read queue in every cycle from the
    next pointer of its head or, when the head is a re-read, of the last of the re-reads that
    lead the queue (R8; ``bnf_sched_queue`` registers that entry per queue). That is one
    ``NE``-way select per read queue, whose index is one of the two registers, chosen by the
    head's top bit (the re-read entries are numbered from ``NUM_TAGS``, a power of two), and
    whose result is registered. It is valid while the head it was read for is still the head,
    so it is known two cycles after a pop: the chain stage registers the successor of each
    read-queue head per die, and a chained read's done can end its die's busy state three
    cycles after the pop (the operation register, the sequencer's done one cycle after it
    takes the operation, the done input stage), so the successor of the next read must be
    known by then. The walker cannot give it as early: it sees a pop only in the queue
    registers and reads the new head's next pointer two stages later. A re-read queued behind
    the leading re-reads leaves position 1 as it was (its next pointer is the one the last of
    them had); a read requeued behind them becomes position 1. For the write and erase queues
    position 1 is the walker's, the entry behind the head. The chain stage reads positions 2
    and 3 of each read queue the same way, each one register stage behind the one before it
    (C2).
P2. Address rules. Head and partner are both tag entries (not re-reads), neither has the no-pair
    flag, and they are on opposite planes of the die (the queue is the die's) with the same
    code:

    - two programs (``C_WR``): the same page;
    - two reads (``C_HRD`` or ``C_BRD``, one queue): the same page, ``cw_cnt + cw_cnt2 <= 8``
      (one slot reservation holds both), and both with the default offset set and one read
      (which holds for every tag entry);
    - two erases (``C_ER``; no other maintenance kind pairs): any page.

P3. Eligibility. The partner must be eligible (rule 3: its predecessor-wait bit is clear and, for
    a program, all its codewords are staged) and not aborted (rule 8: an aborted entry leaves
    only from its queue's head, so it must never leave as a partner) when the pair is decided:
    the candidate stage re-checks both flags and that the queue head is still the one the pair
    was found for. The first matching position wins. A waiting partner of the queue's result
    (P7) that has become eligible is the partner as well, from that cycle on: its position and
    the address rules of its walk hold while the head is the one of the result (P1), so it pairs
    without waiting for the walk that its eligibility starts. The partner may be behind older
    entries of its queue that are not to its block (an older same-block entry would hold its
    predecessor-wait bit), so the same-block order of rule 2 is kept.
P4. Issue. A head that is chosen (rule 6) with a valid partner leaves with it: the head is popped
    and the partner unlinked from its queue in the same cycle (the entry before it takes the
    partner's next pointer; a partner at the tail makes that entry the tail). The pair is not
    formed (the head leaves alone) when the same queue takes an insertion in that cycle, when
    the die is suspended (``held``, ``swait``, ``rwait``) or has an open cache-read chain, and
    for heads that leave without an operation (rule 7). ``tag2``, ``row2``, ``cw_start2``,
    ``cw_cnt2`` and ``slots2`` are the partner's. The die's entry is the head; the partner's
    entry is named by the done's ``tag2`` (a tag entry is its tag).
P5. Done. A done with ``mp = 1`` is taken as two dones: first the partner's (entry ``tag2``,
    status ``data[15:8]``), which does not end the die's busy state and is not seen by the
    suspend controller, then the head's (status ``data[7:0]``), which does. Each reports its
    own ``sd_done`` (``data`` zero), releases its own same-block successor (rule 9) and frees
    its entry; the done input stage's word is taken with the second (the split works on the
    stage's output; the sequencer's ``cs_done_ready`` is the stage's not-full flag and does not
    wait for the halves). An offline flag is
    applied with both.
P6. A suspend of a paired program or erase (rule S1) holds the head's entry; the partner's done
    arrives with the operation's, as in P5.
P7. Pairing hold (``cfg_pair_hold``, SCHED_CTRL). The DMA stages programs one after the other
    in the queue manager's order, so the head of a pair that firmware submits plane after plane
    is staged, and eligible, one plane page of staging time (eight encodes) before its
    partner. A program at the head of a die's ``C_WR`` queue is therefore held back from the
    candidate stage (rule 5: the die's write class has no candidate) while the queue has a
    staging partner and no partner under P3. A waiting partner is an entry at a window position
    that meets P2 with the head, not aborted, without a staging error, and not eligible only
    because it waits: a staging partner is a program whose predecessor-wait bit is clear and
    fewer than ``cw_cnt`` of whose codewords are staged; failing one, a predecessor partner is
    an entry (of any kind that pairs) whose predecessor-wait bit is set. The first position of
    the first kind found is taken, as in P3. A predecessor partner holds nothing: with pages of
    one block pair submitted plane after plane, page ``p + 1`` of each plane waits for page
    ``p`` (rule 2), and both are released by the done of page ``p``'s pair (P5: the partner's
    half first), which also frees the die, so the head finds its partner eligible when it is
    first a candidate (P3); a predecessor partner whose predecessor is still queued is left
    behind as any entry that is not eligible. A predecessor partner whose staging is still
    incomplete when it is released is a staging partner from then on. The hold ends, and rules
    5 and 6 apply to the head as without the hold, as soon as any of these holds:

    - the partner becomes eligible: it is the partner at once (P3) and the two leave as a pair
      (P4);
    - no waiting partner is found any more (it was aborted, had a staging error, or left);
    - the die is suspended (``held``, ``swait``, ``rwait``) or has an open cache-read chain
      (the cases in which P4 forms no pair);
    - the die is in dependency mode and the head is not a dependency entry (D2: it cannot go
      before the die's placed reads, and its hold would keep the dependency entries waiting);
    - the head is aged (older than ``cfg_age_limit``, rule 5), or ``cfg_mp_en`` is 0;
    - the head has been held, while eligible, for ``cfg_pair_hold`` core cycles: a counter
      per die counts the cycles in which its eligible write head is held and restarts only
      when another entry becomes the head, so one head is held once, for at most that
      time. ``cfg_pair_hold = 0`` turns the hold off.

    The hold blocks only the write class of its die: the die still takes reads, erases and
    maintenance (a read that arrives while a head is held goes first, as in rule 5), and a head
    that must leave without an operation (rule 7) is not held. The held head keeps its slots
    until its data-in, as it would waiting for a busy die. The hold cannot deadlock: the
    partner's staging needs write-pool slots, the DMA and the encoder, never anything that the
    held head or its die holds; it can wait for slots that other staged programs hold, and if
    every write slot belonged to held heads, no partner could be staged until a hold ran out.
    The bound breaks that wait: each head is held at most ``cfg_pair_hold`` cycles, after which
    it leaves alone and its data-in frees its slots. The reset value, 16,384 core cycles, is
    about twice the staging time of a four-codeword plane page at boot-2ch (four encodes of
    about 2,150 cycles) and seven times that of an eight-codeword page at enterprise-8ch (eight
    encodes of about 285 cycles), and a few per cent of the program time of a die. The hold is
    decided from registered state: the walk of the queue (P1) gives the waiting partner with
    the partner of P3, in the same result; the hold is taken while the head is the one of the
    result and the partner's entry still waits for its staging (an aborted partner or one with
    a staging error ends the hold at once), and a per-die hold register, computed from it, the
    counter and the die's state, enters the candidate stage the cycle after. So the hold falls
    one cycle after the partner becomes eligible, and from that cycle on the partner pairs
    (P3): a held head never leaves alone while its partner becomes eligible. A waiting partner
    that becomes eligible also sets its queue's dirty bit; the walk that follows writes it as
    the partner of P3.

The bound checker ``bnf_sched_pair_chk`` checks the hold of P7 as well: a die's write head is
held only with ``cfg_mp_en`` set and ``cfg_pair_hold`` nonzero, one head is held for at most
``cfg_pair_hold`` cycles in which it is eligible, and no program goes alone to a die whose hold
was set when the candidate of that decision was registered.

Cache-read chaining
-------------------

``bnf_sched_chain`` keeps per die whether a cache-read chain is open and on which plane, and
sets ``sd_op_cache``, ``sd_op_nrow`` and ``sd_op_nrow_vld`` of every read (the Channel sequencer
page, "Cache reads").

C1. Chainable read: a tag entry of kind read without the no-cache flag (so ``mp = 0``,
    ``nreads = 1`` and the default offset set). Re-reads (with an offset set or soft) never
    chain. A chain stays on one plane (the cache register of a plane: a cache read that
    continues on the other plane is refused by the die).
C2. Successor. The read window of a read queue is its entries at positions 0 to
    ``PAIR_WIN - 1``: its head (position 0) and the three entries behind it, or, in a queue led
    by re-reads (R8), its head and the three entries behind the last of the leading re-reads
    (fewer when the queue holds fewer). Re-reads never chain, so the re-reads behind the head
    are left out, and a re-read queued behind them moves no entry of the window. The read
    window of a die is the window of its host-read queue, then that of its background-read
    queue, in that order. For the read ``X`` that a read queue would issue (its
    head, or its chain read of C4 while the die's chain is open), a successor is the first
    entry of the window, other than ``X``, that is a chainable read, not aborted, on ``X``'s
    plane, eligible or waiting only for ``X`` (``X``'s successor link, rule 2, is a
    read-after-read link to it, so ``X``'s issue makes it eligible, rule 3), and that passes no
    aged entry: none of the entries ahead of it in its queue other than ``X`` and, for a
    background read, not the host-read head (unless that is ``X``) is older than
    ``cfg_age_limit`` (the age of rule 5; the leading re-reads left out of a window were
    accepted after its head, in their order, so one of them is aged only when the head is);
    and, for a host read, the background-read head is not
    an eligible aged read other than ``X`` (while one waits, the successor is that head or
    none: the chain gives way to it, rule 5). The successor may be a read of ``X``'s block, or one
    that waits for a read of its own block elsewhere; only ``X``'s own link counts. The first
    entry in window order is the one that C4 takes after ``X``. The successor of each read
    queue's ``X`` is registered per die and travels with the die's candidate through the
    arbitration stages (as a pair's partner does), so the decision uses the successor found
    with its candidate.

    Ordering. A successor taken from behind other entries keeps every ordering rule: it is
    eligible (or released by ``X``'s issue), so no older operation of its block is waiting
    (rules 2 and 3; the entries it passes are of other blocks, or reads of its block that it
    does not wait for, as for a pair's partner, P3); placed reads (rule 1) are in the write and
    erase queues and never in the window; completions are out of order anyway (tags). Aging
    bounds the wait of a passed read: once an entry ahead of it is aged, no successor is named
    from behind that entry, so a chain passes an aged read at most once more (the successor
    named before it aged, C4) and then ends or continues only with reads that pass nothing
    aged. A condition that holds a read back (for example that it must wait for a program or
    erase of its die) is one more term of the per-slot candidate mask, ANDed with the ones
    above.

    Timing. Position 1 comes from the next pointer of the head or of the last leading re-read,
    and positions 2 and 3 one register stage each after it (P1), so they follow a change of
    the queue within three cycles: a pop, an unlink from the middle, an insertion behind the
    head (R8) or a change of the head or of the non-empty bit makes the queue unsettled in the
    cycle it is seen and in the three cycles after it, and positions behind the head are not
    used meanwhile (for successors as for C4). A result registered before such a change is not
    used in the cycle in which the change is seen.
C3. Opening. With ``cfg_cache_en``, a chainable read that is not paired, on a die that is not
    suspended (``held``, ``swait``, ``rwait``), goes as ``CACHE_FIRST`` when it has a successor
    and no write or erase head of the die is eligible and aged; the chain is then open on its
    plane. Otherwise it goes as ``CACHE_NONE``.
C4. While a chain is open the die takes only a chain read, and no other candidate (no write,
    erase, maintenance, re-read, read of the other plane, pair, and no aging). The chain read
    of a read queue is the first entry of its window (positions 0 to 3) that is an eligible
    chainable read on the chain's plane; behind the head, it must also be not aborted and pass
    no aged entry (C2) or be the successor named at the chain's last decision (``nm``,
    registered per die: so the successor named for the read on the die is always taken, even
    if an entry ahead of it aged meanwhile). The host-read queue's chain read goes first, unless
    the background-read queue's chain read is that named successor and is aged. A
    chain read behind its queue's head leaves by an unlink (the entry before it takes its next
    pointer; at the tail, that entry becomes the tail), the head stays; the unlink is dropped
    like a stale decision, and decided again, when its queue takes an insertion in the same
    cycle. While a read queue of the die is unsettled (C2) the die takes no candidate (its chain
    read may be behind the head), which costs a few cycles after each chained read's issue,
    when the die is busy anyway. The read goes as ``CACHE_NEXT`` when it has a successor and no
    write or erase head is eligible and aged, else as ``CACHE_LAST``, which closes the chain.
    So a chain is ``CACHE_FIRST``, ``CACHE_NEXT`` any number of times, ``CACHE_LAST``, with no
    other operation of the die in between, and it ends when the die's read windows hold no
    further chainable read on the chain's plane that C2 lets it take or a program or erase is
    due by aging. The first ``CACHE_LAST`` after ``cfg_cache_en`` is cleared still closes an
    open chain.

    The named successor is a chain read outside the windows too. Entries ahead of it leave,
    and the re-reads behind a queue's head are not in the window (C2), but the first re-read
    queued in front of a first read becomes the head and moves the other entries back by one,
    out of the window for one at position 3. When neither read window holds a chain read, the
    named successor is the chain read of its queue if it is
    still queued in a read queue of the die, not aborted, eligible and on the chain's plane
    (from its entry state, not its position; behind the head it leaves by the unlink above). It
    goes as ``CACHE_LAST``: the chain closes, and the die's re-reads go next.

    Timing of a successor that waits for the read before it: that read's issue clears the
    successor's predecessor-wait bit at the end of the decision cycle, and the pop or unlink
    changes the queue at the same edge, so the successor is an eligible entry of the window from
    the next cycle on, and its position is known once the queue has settled (C2). The chain's
    per-die registers follow one cycle later. The operation reaches ``sd_op`` one cycle after the
    decision, the sequencer returns the die's done at the earliest one cycle after taking it,
    and the scheduler takes that done from its done input stage one cycle after the port
    handshake (rule 9); the die's candidates are computed again only after that done has
    cleared its busy bit. The argument needs only a lower bound on that time, so the input
    stage's cycle adds margin. It does not rely on an order between the done and any other
    event: a chained read is released at its predecessor's issue (rule 3), not at its done,
    and it is issued only once the predecessor's done is taken (the die's busy bit) and the
    sequencer's context is free; the sequencer's engine becomes idle when it loads its done
    into its done register (the Channel sequencer page, "Arbitration and interleaving"), so the
    context may read free while the done still waits at the port or in the input stage, and
    the busy bit is what holds the read back. So
    when C4 first looks at the die after the done, the successor is already registered as an
    eligible chain read, or the die's queues are still settling and the die waits for them
    (C4): there is no cycle in which the chain finds no successor for want of time.
C5. A successor can only disappear by an abort (it leaves its queue head, rule 7) or when the
    die goes offline; an entry already aborted when its predecessor is decided is no successor
    (C2). An offline die closes the scheduler's chain (the sequencer's die reset closed the
    die's). A chained read that gives its die back (R8) closes the scheduler's chain too: the
    re-read it gave the die back for cannot chain, and the sequencer closes its own chain with
    3Fh before that re-read, as before any operation outside a chain. With a successor aborted after
    the decision and no other chainable read on the plane, C4 would stop the die; the die then takes
    its next candidate as usual (the sequencer
    clears its chain state when it loads an operation outside the chain) and the chain is
    closed: that operation can find the array still reading ahead. The chain cannot be closed
    properly in that case within the interfaces: a chain ends only with a ``CACHE_LAST`` read,
    which must be a chainable read of the die (it has a tag, slots and a done, and no offset
    part), and when none is queued there is no read to carry it; a re-read (offset set), a read
    with the no-cache flag or a read of the other plane cannot. Waiting for a chainable read
    that is queued but not yet an eligible head could wait for ever (it may wait for a program
    of its block, which the open chain keeps off the die).
C6. Suspend. A die with an open chain runs no program or erase (C4), so it is never suspended
    with a chain open; a suspended die serves its reads unchained (C3).
C7. Slots and contexts. A chained read is sent like any read: only when the die is not busy
    (its previous operation's done has come) and the sequencer's context is free
    (``cs_ctx_busy`` low). The sequencer reserves the slots of each chained read after its last
    busy wait and before its data-out; the scheduler reserves none. The overlap of a page's
    data-out with the next array read comes from the sequencer's read-ahead (31h after a page
    read starts the array on the next page), so it holds for sequential pages; a chained read of
    another page starts it with the random form.
C8. Successor row. A read sent as ``CACHE_FIRST`` or ``CACHE_NEXT`` carries ``nrow_vld = 1`` and
    in ``nrow`` the row of the successor found for it when it was decided (C2); every other
    operation has ``nrow_vld = 0``. It is a hint for the sequencer's read-ahead: the chain's
    next read may still differ (its successor was aborted, or a host read that arrived since
    goes first), and the next read's own ``row`` is the one that is read. ``nrow`` and
    ``nrow_vld`` load with the operation register.

The bound checker ``bnf_sched_pair_chk`` checks at ``sd_op``: a pair goes to one die, opposite
planes, ``tag`` and ``tag2`` differ, the same page for programs and reads, at most 8 codewords
for reads, ``cache = CACHE_NONE``, and both entries were valid and eligible when decided; and
per die that chained reads form ``CACHE_FIRST``, ``CACHE_NEXT``..., ``CACHE_LAST`` with no other
operation of the die between them (a suspend or resume included), all on one plane, with
``mp = 0``, ``nreads = 1`` and no re-read context; that ``nrow_vld`` is set exactly for
``CACHE_FIRST`` and ``CACHE_NEXT``, with ``nrow`` on the read's plane; that a read issued from
behind its queue's head is a ``CACHE_NEXT`` or ``CACHE_LAST`` of an open chain on its plane,
eligible and not aborted; and that an operation outside an open chain comes only after an abort
since the chain opened, on a die that went offline, or after a done with REQUEUE of the die (C5).

Suspend and resume
------------------

``bnf_sched_susp`` keeps, for every die, the state of a program or erase that the die is
executing, and asks the pick stages for ``OPK_SUSPEND`` and ``OPK_RESUME`` operations. The
sequencer's side is the Channel sequencer page, "Suspend and resume".

Per-die state: ``pe`` (a program or erase was issued and its done has not come), ``used`` (it
has been suspended; an operation is suspended at most once), ``held`` (its entry is held by the
suspend controller, not by the die), ``swait`` (the suspend's done has not come), ``susp`` (the
suspend's done came with ``susp_done = 0``: the operation is held by the sequencer and needs a
resume), ``rwait`` (the resume's done has not come), the reads issued since the suspend and the
time since the suspend (ticks of 64 cycles), ``fin`` (the suspend found the operation
finishing, S6) and ``rdfirst`` (below; with a mark per entry in ``bnf_sched_ent``). ``used`` is
set by the suspend decision and cleared by the operation's done, or by the suspend's done when
the sequencer withdrew the suspend (S2): an operation's one suspend is spent only by a suspend
command that went to the bus.

Every change that a done makes to this state, as to the rest of the scheduler, happens in the
cycle the done is taken from the done input stage (rule 9), one cycle after its port handshake
at the earliest: the suspend controller follows the sequencer's dones in the order the
sequencer gave them, one cycle late, and nothing here assumes that a done is seen in the cycle
it is presented. Two consequences:

- a suspend can be decided for a die whose program or erase has already ended and whose done
  waits at the port or in the input stage (the controller's ``pe`` is still set). The
  sequencer then finds no program or erase in its engine and returns the suspend's done with
  ``susp_done = 1`` behind the operation's own done, the second order of S6, which the
  scheduler takes in that order; the operation completes once, and no resume is sent;
- ``cs_ctx_busy`` is not delayed: after a suspend's done with ``susp_done = 0`` the sequencer's
  context of the die can read free while that done is still in the input stage. ``swait``
  holds the die (S3) until the done is taken, so no read is issued on the free context alone.

S1. Suspend. With ``cfg_susp_en``, a die that is busy with a program or erase that is not
    ``used``, and that has an eligible read at the head of its host-read or background-read
    queue (re-reads and soft reads of the recovery controller included: they are entries of
    those queues), requests ``OPK_SUSPEND``. A read whose same-block predecessor is that
    operation is not such a read: it waits in the write or erase queue (rule 1), so it neither
    blocks the read-queue heads behind it nor keeps them from requesting the suspend, and it
    runs after the operation's end. Nor is a head that is to leave without an operation (an
    aborted read, or any head of an offline die, rule 7): it waits for nothing. The request is
    a register computed from the candidate stage's per-die "read waiting" register, so the
    suspend is decided three cycles after the read reaches its queue head; the decision is
    dropped if that register has cleared by then (the read left in between). The same register
    goes to the die's sequencer (``sd_rd_wait``, the Interfaces page), which looks at it once,
    when it can send the suspend command, and withdraws the suspend if it is clear (S2). In the channel stage a die's suspend or resume
    request goes before the channel's other candidates (fixed priority among the channel's
    dies), without the context-busy check; in the last stage it competes in the round robin over
    channels like any pick, so it waits at most ``NUM_CH - 1`` cycles there and never behind a
    data transfer. The sequencer gives the suspend segment its high bus class.
S2. When the suspend is issued, the operation's entry moves from the die to the controller
    (``held``), ``used`` and ``swait`` are set, and the die is no longer busy. It takes no
    operation until the suspend's done (S3); when that done comes with ``susp_done = 0`` and
    status OK (the sequencer holds the operation: the sequencer's context of the die is free
    again), its reads become candidates, host reads first, then background reads (rule 5: of
    its classes only the background reads age while the operation is held, S3). Reads
    are therefore never in flight when a suspend turns out to cross the operation's end (S6).
    The decision may come while the operation is still in its data-in, its multi-plane tDBSY or
    its first cycles (the sequencer sends the suspend command only once the operation is in
    its busy wait); if by then ``sd_rd_wait`` of the die is clear (every read that waited has
    left: aborted, or otherwise gone), the sequencer withdraws the suspend: no command goes to
    the bus and the suspend's done comes with status ABORTED and ``susp_done = 0``. That done
    moves the entry back to the die, which is busy again, and clears ``held``, ``used`` and
    ``swait``; it reports no suspend event. The operation goes on as if it had not been
    suspended, and a read that arrives later suspends it (S1).
S3. A die with ``held``, ``swait`` or ``rwait`` takes no candidate of the write or the erase and
    maintenance class (no program, erase, die reset or other maintenance) and no second suspend.
    A die takes no candidate at all while ``swait`` is set (from the suspend to its done) or
    while ``fin`` is set (the suspend's done said ``susp_done = 1`` while the operation's own
    done is still due): the reads that waited start once both dones are in.
    Heads that must leave without an operation still leave (rule 7).
S4. Resume. A die with ``susp`` and no read on the die (not busy) requests ``OPK_RESUME`` when
    ``cfg_susp_reads`` reads have been issued since the suspend, or ``cfg_susp_time`` ticks have
    passed since it, or no eligible read is at its read queue heads and no read
    codeword of the die is in recovery, or the die is offline. Here a head that is to leave
    without an operation counts (a second per-die register of the candidate stage, "read at a
    head", which S1's does not): the reads behind it are not seen until it has left, so the die
    stays suspended until then. "No read waiting" is trusted only
    on a die that has not been busy for two cycles: a read's done releases its same-block
    successor one cycle after it frees the die, and the read-waiting register follows a cycle
    later; the resume decision is checked again against the current state when it is taken. A
    read command's codewords are in recovery from its done with OK until the recovery
    controller's report of each on ``rc_cw_*`` (which the scheduler observes;
    ``bnf_sched_rtrk`` counts them per tag and die), so the die stays suspended for the retry
    and soft re-reads of its codewords. A codeword reaches the recovery controller before its
    read's done (Interfaces page: a read's done means every codeword was handed over), and the
    scheduler takes the done from its done input stage a cycle or more after the port, so a
    report of one of the read's codewords can come before the done is taken, or in the same
    cycle: the count of a tag is signed, a report before the done takes one off, the done adds
    ``cw_cnt`` less a report of its own cycle, and the die counts the tag only while its count
    is positive. The die is busy with the read until its done is taken, so no resume is
    requested in between. The resume goes to an offline die too (the sequencer runs it), so a
    suspended operation never stays without its done. When the resume is issued, the entry
    moves back to
    the die, which is busy again, ``held`` and ``susp`` clear and ``rwait`` is set; reads that
    arrive meanwhile wait for the operation's end.
S5. Dones. A done of kind ``OPK_SUSPEND`` or ``OPK_RESUME`` ends no entry and reports nothing to
    the queue manager: it clears ``swait`` (and sets ``susp`` when ``susp_done = 0`` and the
    status is OK; a withdrawn suspend, status ABORTED, is S2's) or ``rwait``. A done of kind program or erase for a die with ``held`` belongs to the held entry
    (the die's busy bit belongs to the read on the die); otherwise to the die's entry. The
    program's or erase's done clears ``pe``, ``used``, ``held``, ``susp`` and ``fin``.
S6. Suspend crossing completion. When the operation finishes before the suspend takes effect,
    the sequencer returns the suspend's done with ``susp_done = 1`` and the operation's own
    done, in either order (the suspend's done first when the engine saw the suspend before it
    finished; the operation's done first when the suspend found no program or erase in the
    engine). The operation completes once, with its own status, through S5; ``susp`` is never
    set, so no resume is sent. No read is issued between the suspend and its done (S2); the die
    starts nothing until the second of the two dones has come (S3), and the waiting reads go
    first after it (``rdfirst``, S9).
S7. Time-out, die reset, offline. If the die is reset while the operation is suspended (a
    time-out of a read served meanwhile), the sequencer completes the suspended operation with
    TIMEOUT when it receives the resume, after the resume's done and without a resume command;
    the scheduler sends the resume as in S4 (an offline die included), so the operation
    completes exactly once.
S8. Abort. An aborted program or erase that is on the die (suspended or not) is not affected:
    it completes once it has resumed, with its own status.
S9. Bound on the wait of a read. A read waits behind at most one program or erase, counted from
    the read's tag allocation (a read waiting in its ring for a tag is not yet the scheduler's):

    - a program or erase is started on a die with an eligible read waiting only by aging
      (rule 5); with ``cfg_susp_en`` that read then suspends it at once (S1), so the read waits
      for the suspend, not for the operation;
    - a read that arrives while the operation is suspended is served before the resume, unless
      the read or time limit is reached; a read that is not served waits for that one
      operation's end;
    - ``rdfirst``: when a program or erase that was suspended ends, the reads that wait for its
      die then go before any program or erase: every read of the die's host-read and
      background-read queues accepted (rule 1) up to the cycle in which the operation's done is
      taken (rule 9) is marked, and programs and erases do not age on that die (the read
      classes do, rule 5) while a marked read is queued. A mark clears when its entry's
      operation ends (its done, other than REQUEUE) or the entry leaves without one (rule 7);
      a marked read that gives its die back (R8) is queued and counts again. So a read that
      waited behind a resumed operation is not overtaken by a second, aged one, and the state
      ends once those reads have been issued: reads that arrive later do not prolong it, and
      the die's programs and erases age again as rule 5 says. A read that arrives later (one
      whose tag was allocated before the end but that the scheduler accepts after it
      included) and finds an aged program or erase started on the die suspends it (S1, the
      first case).

      The marks are set in the cycle after the done is taken: on the reads then queued and on
      the one in the insertion's update stage, and in the cycle after that on the one then in
      the update stage (accepted in the cycle of the done). The die's state is the registered
      OR of the marks of its queued entries, set also in the cycle after the done and in the
      two cycles in which the marks are written, so the candidate stage sees it from the first
      cycle in which the die is free. A marked read on the die does not count (the die is busy
      with it, and its done is taken three cycles after its issue at the earliest, when the
      register no longer counts it), so the die's candidates after that done age again;
    - a read placed behind a program or erase of its block (rule 1) waits for that operation,
      which it does not suspend, and the die takes no other program or erase until the read
      has been issued (section "Reads behind a program or erase of their block", D6 for its
      limits).

    With ``cfg_susp_en = 0`` there is no suspend, and a read can wait behind the operation on
    the die and an aged one.
S10. Events. Every done of kind ``OPK_SUSPEND`` other than a withdrawn one (status ABORTED, S2)
    gives one pulse on ``sd_perf_susp_valid`` with
    the die on ``sd_perf_susp_die`` and ``sd_perf_susp_cross = susp_done``, one cycle after the
    done is taken from the done input stage (two cycles after its port handshake at the
    earliest).

The operation register carries ``OPK_SUSPEND`` and ``OPK_RESUME`` with the die and the held
operation's tag (the sequencer returns it on their dones); their other fields are the held
entry's and are not used.

The bound checker ``bnf_sched_susp_chk`` follows the ``sd_op`` port and the dones as the
scheduler takes them from the done input stage (the order of the ``cs_done`` port, one cycle
later; the stage's own checker ties the two) and checks: a suspend goes only to a die that
has a program or erase issued and not done, at most
once per operation (a withdrawn suspend, done status ABORTED, is not counted); no program or
erase (and no other operation than a read) is issued to a die whose operation is suspended, and
no operation at all to a die whose suspend's done has not come; a resume goes only to a die
whose suspend came back with ``susp_done = 0`` and status OK and that has not been resumed;
every program or erase gets exactly one done.

Implementation
--------------

The scheduler is split by function into modules connected by name in ``bnf_sched``:

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bnf_sched_ins``
     - insertion: accepts a command or a re-read (rule 1), picks the lowest free re-read entry,
       decodes the class, and runs the block compare (rule 2) into a registered one-hot match,
       and for a program or erase the compare with the reads that are not closed (R2)
   * - ``bnf_sched_ent``
     - the entries in flops: state bits, payload, tag and re-read fields; the insertion update
       with the queue class of a placed read (rule 1), the releases with the successor release
       (rule 3), the counts and holds of reads in recovery (R2, R3), staging (rule 4), abort
       marks (rule 8), the reads-first marks and their per-die OR (S9), the aged flags and the
       eligibility flags of every entry
   * - ``bnf_sched_queue``
     - the queues (head, tail, non-empty per die and class; next pointers through the entries;
       the unlink of an entry taken from behind its head, a designated dependency entry (D4)
       or a chained read (C4), with the entry before it found by a compare of the next pointers),
       the re-reads at the front of their queue and the last of them per queue, the die state
       (busy, offline, the entry on the die), the requeue register, ``sd_rr_wait``, the
       re-reads-first bit per die and the drop of decisions after a head insertion (R8)
   * - ``bnf_sched_pick``
     - the three arbitration stages (die candidate, channel round robin, one channel per cycle)
   * - ``bnf_sched_age``
     - the acceptance order of each die's entries and the registered set of aged candidates
       (rule 5, "Age order")
   * - ``bnf_sched_susp``
     - the suspend controller, one state per die (section "Suspend and resume")
   * - ``bnf_sched_pair``
     - multi-plane pairing: one window walker per channel (``bnf_sched_pair_walk``: the queue
       windows, the partner compare, the result registers of the channel's queues), the
       re-qualified partners, the pairing hold, window position 1 of each read queue, the
       second-plane fields of the operation register, the split of a multi-plane done (section
       "Multi-plane pairing")
   * - ``bnf_sched_dep``
     - reads behind a program or erase of their block: the dependency marks, per die the
       dependency mode, the staging bit and the designated entry (section "Reads behind a
       program or erase of their block")
   * - ``bnf_sched_chain``
     - cache-read chaining: the read windows (positions 2 and 3), chain state per die, the
       chain reads and successors, the chain candidate restriction, the ``sd_op_cache`` field
       (section "Cache-read chaining")
   * - ``bnf_sched_rtrk``
     - the read codewords in recovery, per tag and per die (section "Suspend and resume", S4;
       section "Reads in recovery", R1)
   * - ``bnf_sched_dnin``
     - the done input stage: a two-word FIFO per channel on ``cs_done_*`` (rule 9, section
       "Pipeline and timing")
   * - ``bnf_sched_rpt``
     - the done arbiter over the channels, the ``sd_done`` and ``sd_rd_drop`` FIFOs, the leave
       status (rule 7) and the slot-free register (``sd_free``)
   * - ``bnf_sched_opreg``
     - the operation register of each channel (``sd_op``)

The entry fields cross between the modules as flattened vectors (entry ``e`` in
``[e*W +: W]``). The bound checker ``bnf_sched_chk`` checks the ``sd_op`` and ``sd_free``
handshakes, the one-hot grant of the buffered dones, and that an issue goes only to an empty
operation register, a die that is not busy and a free sequencer context. The bound checker
``bnf_sched_dnin_chk`` checks the done input stage per channel: the sender's rule on
``cs_done`` (valid and fields held until ready), the output handshake, that every done leaves
in order with every field unchanged and none lost or added (a reference queue), that at most
two are held, that ``cs_done_ready`` is high exactly while fewer than two are held and that a
buffered done is presented exactly while one is held.

A channel that was given an operation is held for three cycles so that its candidates are
recomputed from the popped queue: a channel issues at most one operation every five cycles, far
above the rate of die operations. ``NRR = max(2, NUM_TAGS / 4)`` re-read entries.

A chosen pair unlinks its partner from the middle of its queue; the queues module takes the
partner, its position and the entry before it with the pop.
