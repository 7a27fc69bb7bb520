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

Each read handshake pair (``rreq``/``rdat``) is one read requester, each write handshake one
write requester. Read requesters, in index order: ``ph[0..NUM_CH-1]``, ``enc``,
``bf[0..NUM_BF-1]``, ``sc0``, ``sc1``, ``sc2``, ``ds``. Write requesters: ``ph[0..NUM_CH-1]``,
``enc``, ``bf[0..NUM_BF-1]``, ``ms``, ``dh``. Allocators: ``cs[0..NUM_CH-1]`` (the channel
sequencers, ``cs_alloc_*``/``cs_agnt_*``), ``dh``. Free ports: ``ph[0..NUM_CH-1]``, ``dh``,
``ds``, ``rc``.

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
   cs/dh alloc --> fit check --> rr --> free list FIFO (BUF_SLOTS) --> agnt register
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

Arbitration: per bank per cycle, PHY requesters first (round robin over the reads and writes of
all channels, ``bnf_arb_rr``), then the codec requesters (round robin over encoder, bit-flip,
combiner and min-sum), then the DMA (round robin over ``dh`` writes and ``ds`` reads). A round-
robin pointer moves only when its class wins the bank. A lost arbitration costs the requester a
cycle; the agent keeps pushing into its FIFO meanwhile. A lower class can be held off as long as
a higher class keeps hitting the same bank; since every stream rotates over the banks, two
streams that collide fall out of step after one lost cycle and then use different banks.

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

The free ordering matters because a slot freed and re-allocated must not receive a stale write
(for example a decoder write-back of a codeword that was dropped by an abort).

Slot credits (bnf_buf_pool)
---------------------------

- Free list: a ``bnf_fifo_sync`` of ``BUF_SLOTS`` entries of ``SLOT_W`` bits. After reset an
  initialization counter pushes slots ``0 .. BUF_SLOTS - 1``, one per cycle; allocation and free
  wait until it has finished (``BUF_SLOTS`` cycles).
- Allocation: an allocator's request (pool, n) fits when ``free >= n`` (read pool) or
  ``free >= n + cfg_pool_read_min`` (write pool), ``free`` being the free-list occupancy. The
  fitting requests go through a round-robin arbiter (``bnf_arb_rr``, only fitting requests
  take part, so a write-pool request that does not fit never blocks a read). The winner is
  accepted when no grant sequence is running; its ``n`` slots are popped in the acceptance cycle
  and the ``n - 1`` following cycles and appear on ``agnt`` one cycle after each pop, so the
  first slot comes the cycle after acceptance. All or none: acceptance happens only when all
  ``n`` fit, and nobody else pops the free list meanwhile.
- Aging (parameter ``AGE_LIMIT``, 64 in ``bnf_buf``; checked from 1 to 255): each allocator has
  a saturating wait counter, cleared while it presents no request and when its request is
  accepted, incremented in every other cycle. A request whose counter has reached
  ``AGE_LIMIT`` is old. One old request at a time holds the allocation: it is picked round robin
  among the old requests, read-pool requests before write-pool ones, in a cycle in which no
  request of the old request's pool is accepted (so the pick does not depend on that cycle's
  acceptance). While a read-pool request holds, only it can be accepted; while a write-pool
  request holds, no other write-pool request is accepted (reads go first, and the read minimum
  already keeps writes away from the read slots), and it yields as soon as a read-pool request
  is old. The holder is accepted as soon as it fits and the hold ends. So a request is passed by
  at most ``AGE_LIMIT + NA - 1`` allocations (a write-pool request by that many write-pool
  allocations): at most one per cycle before it is old, then one per other old request, each
  picked at most once before it. A large request (a soft read's three slots, a data-out of
  several codewords) can therefore wait for frees but not behind an endless stream of small
  requests. The hold relies on slots being freed without new allocations (DMA transfers,
  programs, decodes); a codeword whose context waits for a re-read keeps its slot, so if every
  read slot were held by such codewords while fewer slots are free than the holder needs, the
  hold would wait for a free that depends on the allocations it holds back (the read minimum
  and the buffer sizing keep this far away; it is not proven).
- Free: the free ports go through a round-robin arbiter into a one-entry free stage, which waits
  for its barrier and then pushes the slot into the free list. One free per cycle.
- ``sts_pool_free``: free-list occupancy minus the slots of the running grant sequence.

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
  sequence; allocation and free requests held until taken; ``n`` from 1 to 8; one allocation and
  one free accepted per cycle; no push into a full free list; no handshake before the free list
  is filled; ``sts_pool_free`` at most ``BUF_SLOTS``; bounded passing: a waiting request is
  passed by at most ``AGE_LIMIT + NA - 1`` allocations (of its pool for a write-pool request),
  and while a hold runs no other request of the holder's pool (of any pool for a read-pool
  holder) is accepted.
- ``make test-buf_pool``: the pool alone (three allocators, 16 slots, ``AGE_LIMIT`` 16) with a
  6-slot request among one- and two-slot requests that keep fitting, in the read pool and then
  the write pool; it checks the grants, the slot shadow and the passing bound independently of
  the checker and prints the large request's longest wait.
- The FIFOs and credit counters are common cells with their own bound checkers.

Not implemented
---------------

- No reorder buffer: one agent's reads are issued strictly in order.
- Write-pool requests are aged only against the write pool: a steady stream of read
  allocations can still delay a write allocation (reads go first).
