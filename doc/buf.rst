Buffer manager (bnf_buf)
========================

``bnf_buf`` holds the codeword buffer: ``BUF_SLOTS`` slots of one codeword each, spread over
``BUF_BANKS`` banks of one-port SRAM, and hands out slots as credits from a free list with two
pools. Every unit that touches a slot connects through an agent port ("Interfaces", section
"Buffer agent port"). The modules: ``bnf_buf`` (top), ``bnf_buf_rd_port``, ``bnf_buf_wr_port``,
``bnf_buf_bank``, ``bnf_buf_pool`` and ``bnf_buf_barrier``.

Parameters and derived sizes
----------------------------

``NUM_CH``, ``NUM_BF``, ``AXI_DW`` (``W``), ``Z_MAX``, ``BC_MAX``, ``BUF_SLOTS``, ``BUF_BANKS``
(both powers of two). ``WPS = BC_MAX * Z_MAX / W`` words per slot, ``WPB = WPS / BUF_BANKS``
words per slot in one bank, bank depth ``BUF_SLOTS * WPB``.

.. list-table::
   :header-rows: 1

   * - configuration
     - W
     - WPS
     - banks x depth
     - RAM
   * - enterprise-8ch
     - 128
     - 144
     - 4 x 4,608
     - 288 KiB
   * - boot-2ch
     - 64
     - 288
     - 2 x 2,304
     - 36 KiB

Word ``w`` of slot ``s`` is in bank ``(s + w) mod BUF_BANKS`` at address
``s * WPB + (w >> log2(BUF_BANKS))``; ``s * WPB`` is a constant multiply (shifts and adds).

Agents and requesters
---------------------

Each read handshake pair (``rreq``/``rdat``) is one read requester, each write handshake one write
requester. Read requesters, in index order: ``ph[0..NUM_CH-1]``, ``enc``, ``bf[0..NUM_BF-1]``,
``sc0``, ``sc1``, ``sc2``, ``bc``, ``ds``. Write requesters: ``ph[0..NUM_CH-1]``, ``enc``,
``bf[0..NUM_BF-1]``, ``ms``, ``bc``, ``dh``. ``bc`` is the outer BCH correction engine (the Outer
BCH code page, "Correction engine"): single-word reads and writes of a slot, a codec requester like
the decoders. Allocators, in index order (``NA = 2 * NUM_CH + 1``): ``cs[0..NUM_CH-1]`` (the channel
sequencers' first reads, ``cs_alloc_*``/``cs_agnt_*``), ``cs_rc[0..NUM_CH-1]`` (the sequencers'
recovery lanes, their progress requests: ``cs_rc_alloc_*``/``cs_rc_agnt_valid``, the slot on
``cs_agnt_slot``), ``dh``. Free ports: ``ph[0..NUM_CH-1]``, ``dh``, ``ds``, ``rc``.

Block diagram
-------------

::

   agent rreq --> [req FIFO 2] --> read sequencer --(bank, addr)--+
                   barrier countdown ---^   ^-- credits (4)        |
   agent rdat <-- [return FIFO 4] <-- bank return mux <-----+     |
                                                             |     v
   agent wr  --> addr calc --> [write FIFO 4] --(bank, addr, data)--> bank b arbiter
                                                             |     (PHY rr > codec rr > DMA rr)
                                                             |          |
                                                             |     access register
                                                             |          |
                                                             +---- bnf_ram_1p (W x depth)
   cs/cs_rc/dh alloc --> fit check (reserve) --> hold mask --> rr --> free list (BUF_SLOTS)
                                                                --> agnt register
   ph/dh/ds/rc/sd free --> rr --> free stage (barrier) --> free list FIFO

Pipeline of an access
---------------------

- Cycle t: the requester's head (from flops) names its bank; each bank arbitrates among the
  requesters that name it and grants one. A granted requester advances (the next word, or the
  next FIFO entry) in the same cycle, so a requester streams one word per cycle when it keeps
  winning.
- Cycle t+1: the bank's access register (enable, write enable, address, write data, the read's
  owner and ``last`` flag) drives the RAM.
- Cycle t+2: the RAM's read data, steered by the registered owner, is written into the owner's
  return FIFO; ``rdat_valid`` rises at t+3.

Read latency from request to first word is therefore 4 cycles (request FIFO, grant, RAM, return
FIFO) without conflicts. A write is in the RAM at the end of cycle t+1.

Arbitration: per bank per cycle, PHY requesters first (round robin over the reads and writes of all
channels, ``bnf_arb_rr``), then the codec requesters (round robin over encoder, bit-flip, combiner,
min-sum and the BCH engine), then the DMA (round robin over ``dh`` writes and ``ds`` reads). A
round-robin pointer moves only when its class wins the bank. A lost arbitration costs the requester
a cycle; the agent keeps pushing into its FIFO meanwhile. A lower class can be held off as long as a
higher class keeps hitting the same bank; since every stream rotates over the banks, two streams
that collide fall out of step after one lost cycle and then use different banks.

Read ordering and flow control
------------------------------

A read requester issues the words of one request at a time, in order, and the bank latency is
fixed, so data returns in request order without a reorder buffer. The requester holds a credit
counter (``bnf_credit_cnt``, 4 credits = return FIFO depth): a word is issued only with a
credit, taken at the grant and returned when the agent pops the word. A stalled agent therefore
stops its own bank reads and its return FIFO never overflows; the credit loop of 4 cycles
sustains one word per cycle.

Write-to-read and write-to-free ordering (barrier)
--------------------------------------------------

Writes sit in per-agent FIFOs and may lose arbitrations, so a write accepted from one agent
could otherwise still be pending when another agent, told by some handshake that the slot is
ready, reads it. The buffer therefore guarantees: a read request, and a free, is served only
after every write that any agent had accepted before it. ``bnf_buf_barrier`` implements this
without a search: when a read request becomes the active request of its sequencer (or a free
enters the free stage), it loads one down-counter per write requester with that requester's
FIFO occupancy (minus a pop in the same cycle) and counts it down on each pop of that FIFO;
the read may issue (the free may enter the free list) when all counters are zero. Writes leave
their FIFO in order, so zero means every older write has been granted, and a write granted in
cycle t is in the RAM before a read granted in t+1 reaches it. The barrier waits for at most the
writes already queued (4 per requester), never for later ones, so it cannot starve.

The BCH engine's writes are write requester ``bc`` and take part in the barrier like every
other: the engine passes its result on only after its last correction write has been accepted,
and the DMA's read of the slot follows that result, so the DMA reads the corrected words. Its
own read of a word follows the decoder's write-back the same way (the result stage offers the
job after the decoder's result, which follows its last write-back word).

The free ordering matters because a slot freed and re-allocated must not receive a stale write
(for example a decoder write-back of a codeword that was dropped by an abort).

Slot credits (bnf_buf_pool)
---------------------------

- Free list: a ``bnf_fifo_sync`` of ``BUF_SLOTS`` entries of ``SLOT_W`` bits. After reset an
  initialization counter pushes slots ``0 .. BUF_SLOTS - 1``, one per cycle; allocation and free
  wait until it has finished (``BUF_SLOTS`` cycles).
- Allocation: an allocator's request (pool, n, progress) fits when ``free >= n + keep``,
  ``free`` being the free-list occupancy and ``keep`` what the request must leave free: 0 for a
  progress request, ``PROG_MAX`` for another read-pool request and ``cfg_pool_read_min +
  PROG_MAX`` for a write-pool request (section "Progress reserve and freedom from deadlock").
  ``cfg_pool_read_min`` is sized to hold the largest first read (same section).
  The fitting requests go through a round-robin arbiter (``bnf_arb_rr``, only fitting requests
  take part, so a request that does not fit never blocks another). The winner is accepted when
  no grant sequence is running; its ``n`` slots are popped in the acceptance cycle and the
  ``n - 1`` following cycles and appear on ``agnt`` one cycle after each pop, so the first slot
  comes the cycle after acceptance. All or none: acceptance happens only when all ``n`` fit,
  and nobody else pops the free list meanwhile.
- Progress requests (``alloc_prog``): an allocation that lets a live recovery context make
  progress, that is the data-out of a re-read or of a soft read (the channel sequencer presents
  the reservation of an operation with ``rctx_vld`` on its recovery lane ``cs_rc_alloc``, every
  other one on ``cs_alloc``; ``bnf_buf`` sets ``alloc_prog`` for the recovery lanes only). It
  is a read-pool request of at most ``PROG_MAX`` slots (``PROG_MAX = 3`` in ``bnf_buf``, a soft
  read's three sub-reads); the DMA never makes one.
- Aging (parameter ``AGE_LIMIT``, 64 in ``bnf_buf``; checked from 1 to 255): each allocator has
  a saturating wait counter, cleared while it presents no request and when its request is
  accepted, incremented in every other cycle. A request whose counter has reached
  ``AGE_LIMIT`` is old. One old request at a time holds the allocation: it is picked round robin
  among the old requests of the highest class present, progress requests first, then other
  read-pool requests, then write-pool requests, in a cycle in which no request of its class or
  a lower one is accepted (so the pick does not depend on that cycle's acceptance). What a
  holder admits besides itself: a progress holder nothing; another read-pool holder the
  progress requests; a write-pool holder every read-pool request (reads go first, and the read
  minimum already keeps writes away from the read slots). A holder yields as soon as an old
  request of a higher class exists. The holder is accepted as soon as it fits and the hold
  ends. So a request is passed by at most ``AGE_LIMIT + NA - 1`` allocations of the requests
  it is aged against: a progress request against every allocation, another read-pool request
  against those that are not progress requests, a write-pool request against the write-pool
  ones. Each counts at most one per cycle before it is old, then one per other old request of
  its class, each picked at most once before it; higher classes cannot pass it once it is old
  except by holding, and a holder of a higher class is accepted once. A large request (a soft
  read's three slots, a data-out of several codewords) can therefore wait for frees but not
  behind an endless stream of small requests.
- Free: the free ports go through a round-robin arbiter into a one-entry free stage, which waits
  for its barrier and then pushes the slot into the free list. One free per cycle.
- ``sts_pool_free``: free-list occupancy minus the slots of the running grant sequence.

Progress reserve and freedom from deadlock
------------------------------------------

A hold waits for frees, and most slots are freed without any new allocation: a codeword in a
decoder, in the DMA or waiting for its report, a codeword on its way from the die into slots
already reserved, a program's staged codewords (once the program has its die, below). The
exception is a recovery context that waits for a re-read ("Recovery controller", section "Contexts"): it keeps its slot until the re-read
arrives, and the re-read needs an allocation. Without a rule for these, every read slot in use
could belong to such contexts while fewer slots are free than an old request needs; the hold
would then wait for frees that only the allocations it holds back can bring, and the read path
would stop. Two rules exclude this.

1. Reserve. A request that is not a progress request is accepted only if it leaves at least
   ``PROG_MAX`` slots free; progress requests may use the reserve. Let ``F`` be the free-list
   occupancy (with the slots in the free path) and ``X`` the slots that return to the free list
   without any allocation and were taken out of the reserve by progress requests: the slots of
   a progress grant until its data has arrived, the old slot of an arrived re-read until it is
   freed, and the three slots of a soft-read context (a soft decode is the last tier: the
   context then reports and frees them). Then ``F + X >= PROG_MAX`` always: it holds after
   reset; another request leaves ``F >= PROG_MAX`` by rule 1; a progress grant moves ``n``
   slots from ``F`` to ``X``; a hard re-read's arrival moves its new slot out of ``X`` and the
   old slot (a waiting slot) into the free path, a soft read's third arrival frees the old slot
   as well; frees only add to ``F``.
2. Classes of the hold, as above: a hold of a request that is not a progress request never
   holds back a progress request, and a progress holder holds back everything.

Progress requests complete: a progress request becomes old after ``AGE_LIMIT`` cycles and holds
after at most ``NA - 1`` other progress holders, each of which completes by the same argument.
While a progress request holds, no allocation is accepted, so ``X`` drains into ``F`` without
any allocation, ``F`` reaches ``PROG_MAX >= n`` and the holder is accepted. The sizing condition
is therefore ``PROG_MAX >=`` the largest progress request (the checker enforces ``n <=
PROG_MAX`` on every progress request), and ``BUF_SLOTS >= PROG_MAX + 8`` so that the largest
other request fits once every slot outside the reserve is free; both are checked at
elaboration (``PROG_MAX`` from 1 to 8).

Other requests complete: while an old read-pool request that is not a progress request holds,
no context is opened (first reads and write staging are held back), progress requests still
go ahead, and each context ends after a bounded number of re-reads (the retry ladder, then one
soft read), so the contexts' slots drain, together with the slots that need no allocation,
until the holder fits; the slots of staged programs drain only once their dies are free, which
the read minimum provides (next paragraphs).

Staged programs need their dies. A staged program's codewords leave the buffer with its data-in,
so only once its die is free, and a die can be held by a first read that waits for slots: the
die is busy with the read from its issue to its data-out (below, "What the lanes cannot reach").
If the staged programs held so many slots that a first read could not fit even with every read
slot drained, the first read would wait for frees that only the programs of its die can bring,
and they for the die. The read minimum excludes this:

- Read minimum. A write-pool request is accepted only if it leaves at least
  ``cfg_pool_read_min + PROG_MAX`` slots free. Slots enter the write pool only by such
  acceptances, so the staged slots never exceed ``BUF_SLOTS - cfg_pool_read_min - PROG_MAX``,
  and once the read slots have drained at least ``cfg_pool_read_min + PROG_MAX`` slots are
  free: a first read of at most ``cfg_pool_read_min`` slots then fits, whatever dies the staged
  programs wait for.

A first read that does not fit grows old and holds; the read slots drain under its hold as
above (no first read or staging is accepted meanwhile, progress requests go ahead, the contexts
end), so it is accepted, its data-out ends the die's busy state, and the programs of that die
run and free their slots. A write-pool holder needs ``n + cfg_pool_read_min + PROG_MAX`` free
slots; it holds back only other write-pool requests, and every slot it waits for is freed
without one: the read slots drain, and every staged program gets its die, since a first read
that holds one fits by the read minimum.

Sizing of the read minimum: ``cfg_pool_read_min`` at least the slots of the largest first read
(``cw_cnt``, both planes' ``cw_cnt + cw_cnt2`` for a multi-plane read, at most 8), and
``cfg_pool_read_min + PROG_MAX + n <= BUF_SLOTS`` for the largest program's ``n`` codewords, or
that program is never staged. The reset value ``BUF_SLOTS / 4`` meets both at enterprise-8ch
(32: every first read, and 93 slots for staging). At boot-2ch it is 4: first reads of up to
four codewords (a 4 KiB read, and a multi-plane pair of them) with programs of up to eight
codewords. Sixteen slots cannot hold an eight-codeword first read, the reserve and an
eight-codeword program at once (8 + 3 + 8 > 16), so at boot-2ch larger first reads need a
larger minimum and programs of at most ``BUF_SLOTS - PROG_MAX - cfg_pool_read_min`` codewords
(Registers page, POOL). A setting of 0, for a phase of programs only (Integration page,
"Software"), keeps only the reserve and bounds no first read; it is set back before reads are
submitted. The bound then holds for every staging accepted after the change, and the slots
staged before it leave with their programs, which no first read holds back while none has been
submitted.

A program's slots free as each codeword's data leaves the buffer for the die, in both planes of
a multi-plane program ("PHY adapter", "Write path"); plane two's staged slots of a multi-plane
program that is not sent (plane one's data failed its CRC, or the die went offline) are released
by the channel sequencer before the operation's done ("Channel sequencer", "Multi-plane
commands"). Neither needs an allocation, so both are among the slots freed without one.

Progress requests reach the pool: the argument assumes that a progress request is presented
while it waits, and not kept back behind a request that is not one. Each channel sequencer
therefore has two allocators here, one lane per kind ("Channel sequencer", "Arbitration and
interleaving", slot reservation): ``cs_alloc`` carries its first reads, ``cs_rc_alloc`` its
re-reads and soft reads. Each lane holds one request at a time until it is accepted, and the
lanes are independent, so a first read of one die that does not fit (it must leave
``PROG_MAX`` slots) never keeps a re-read of the channel's other dies from the pool: that
re-read waits in the recovery lane only behind other progress requests of the channel, each of
which completes. The lanes cost nothing when the pool has room: the sequencer already reserves
after the array read, and the two lanes are two more inputs of the same fit check and
round-robin arbiter.

What the lanes cannot reach: a re-read of the die that holds the first read. A first read is
issued to its die, reads the page into the die's data register and then reserves its slots; the
die stays busy with it (the die scheduler's busy state of the die, the sequencer's engine) until
its data-out, so a re-read of the same die waits in the die scheduler, not in the sequencer. If
every slot in use belonged to contexts whose re-reads are for that die, the first read would wait
for ever. The sequencer and the scheduler close that case: a first read whose reservation has not
been accepted for two prescaler ticks while a re-read of its die is queued in the die scheduler
withdraws its request (the one withdrawal the allocate handshake allows, below) and gives its die
back; the scheduler requeues it behind the die's re-reads, which lead their queues, issues no
first read of the die while a re-read of the die is queued, and the read repeats its array read
later ("Die scheduler", "Reads in recovery", R8, with its progress argument). The withdrawn
request holds nothing in the pool (its age and a hold it had end with it), so the argument of
this section is unchanged.

Bank bandwidth
--------------

Each bank serves one word per cycle: at enterprise-8ch 4 banks x 16 B x 500 MHz = 32 GB/s, at
boot-2ch 2 x 8 B x 500 MHz = 8 GB/s. The traffic of the architecture at enterprise-8ch: the
eight channels move 3.2 GB/s in total; every read codeword is written by the PHY adapter
(2,304 B), read by a bit-flip decoder (2,304 B), read by the DMA (2,080 B) and at most written
back once (2,080 B); every programmed codeword is written by the DMA (2,080 B), read and
completed by the encoder (2,080 B + 224 B) and read by the PHY adapter (2,304 B). That is about
four times the channel rate, 12.8 GB/s or 40% of the bank bandwidth; hard and soft min-sum
passes on a small fraction of the codewords add little. At boot-2ch the same factor gives
3.2 GB/s of 8 GB/s.

Per port throughput: one word per cycle for reads (credit loop of 4) and for writes, less the
cycles lost to bank conflicts. The soft-read combiner's three read ports stream in lockstep; if
their slots map to the same bank phase they collide once and then run one word apart, which
their return FIFOs absorb.

Error behaviour and checks
--------------------------

The buffer has no error responses: the agents' protocol is checked by the bound checkers.

- ``bnf_buf_chk``: a shadow of every slot word, updated on each accepted write; each word
  returned to a requester must equal the shadow as of its request (every earlier write
  included), and a requester gets no word it did not request; at most one bank returns to a
  requester per cycle; the slot grants are one-hot over the allocators.
- ``bnf_buf_rd_port_chk``: the read request and read data handshakes are held until taken; a
  request stays inside its slot (``word + len < WPS``); the words go to the banks by the bank
  mapping, in request order; ``last`` comes on the final word of each request; a return always
  finds room in the return FIFO (the credits); a grant only to a presented access; no word is
  issued while the write barrier waits.
- ``bnf_buf_wr_port_chk``: the write handshake is held until taken; the word stays inside the
  slot; the bank and bank address follow the mapping; a grant only to a presented access.
- ``bnf_buf_bank_chk``: at most one grant per bank and cycle, only to a requester that names the
  bank, a grant whenever someone asks, the class priority (PHY, then codec, then DMA), and read
  data one cycle after the read access.
- ``bnf_buf_barrier_chk``: a counter never rises without a load, is never loaded above the
  FIFO occupancy, and no write FIFO is popped while empty.
- ``bnf_buf_pool_chk``: a shadow bit per slot: no slot granted twice, no free of a slot that is
  not granted, no grant without an accepted allocation, no allocation accepted during a grant
  sequence; an accepted allocation fits and leaves its ``keep`` (the progress reserve, the read
  minimum); allocation and free requests held until taken (pool, ``n`` and progress flag stable),
  except that a read-pool request that is not a progress request may be withdrawn; ``n`` from 1
  to 8; a progress request is a read-pool request of at most ``PROG_MAX`` slots; one allocation
  and one free accepted per cycle; no push into a full free list; no handshake before the free
  list is filled; ``sts_pool_free`` at most ``BUF_SLOTS``; bounded passing: a waiting request is
  passed by at most ``AGE_LIMIT + NA - 1`` allocations of the requests it is aged against; while
  a hold runs only what the holder's class admits is accepted; a progress request that fits is
  served in that cycle unless a grant sequence runs or a progress request holds or is old; on the
  slot shadow, as concurrent SVA: a slot on ``agnt`` is not granted, the free stage holds no
  granted slot and not the slot on ``agnt``, ``agnt`` goes to at most one allocator, and free
  list, free stage, ``agnt`` and granted slots add up to ``BUF_SLOTS`` once the list is filled.
  The same properties are proved by SymbiYosys (``dv/formal/bnf_buf_pool.sby``; Test plan page,
  "Formal proofs").
- ``make test-buf_pool``: the pool alone (three allocators, 16 slots, ``AGE_LIMIT`` 16,
  ``PROG_MAX`` 3). Test ``aging``: a 6-slot request among one- and two-slot requests that keep
  fitting, in the read pool and then the write pool; it checks the grants, the slot shadow and
  the passing bound independently of the checker and prints the large request's longest wait.
  Test ``deadlock``: first reads fill the pool (exactly ``BUF_SLOTS - PROG_MAX`` are accepted)
  and every filled slot becomes a context waiting for a one-slot re-read; an old three-slot
  first read then holds while the re-reads (some contexts need two) are presented, and every
  request must complete within a bound. A second phase fills the pool again, lets one re-read
  take a reserve slot and arrive late, and checks that an old soft read (three-slot progress
  request) is served before a re-read presented after it had grown old. A third phase stages
  one-slot write-pool requests with a read minimum of 4 (exactly ``BUF_SLOTS - 4 - PROG_MAX``
  are accepted) and keeps their slots, as programs do while a first read holds their die; a
  four-slot first read must then be accepted without any free.
- The FIFOs and credit counters are common cells with their own bound checkers.

Not implemented
---------------

- No reorder buffer: one agent's reads are issued strictly in order.
- Write-pool requests are aged only against the write pool: a steady stream of read
  allocations can still delay a write allocation (reads go first).
