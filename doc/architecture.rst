Basalt-NFC architecture
=======================

Basalt-NFC is an eight-channel NAND flash back-end controller: it sits between an SSD
controller's flash-translation firmware and its NAND packages, takes commands from submission
rings in system memory, runs them on up to 32 dies, corrects page data with a tiered
quasi-cyclic LDPC codec and reports each command in a completion ring. Its purpose is to keep
host reads short and bounded while programs, erases and error recovery share the same dies.

This page gives the structure; the Interfaces page fixes every interface, the LDPC codec page
the codec formats, the Registers page the registers, and one page per unit its
microarchitecture.

Block diagram
-------------

::

              APB4                                  AXI4 master (128/64-bit, 16 IDs)
               |                                              ^
         +-----v------+  cfg/sts   +--------------------------+----------------------+
         |  bnf_regs  |----------->|                 bnf_axi_mst                      |
         | CSRs, log, |            +----^------------^-------------^------------^-----+
         | IRQ, perf  |                 | fetch      | completions | host rd    | host wr
         +--+------+--+            +----+------------+----+   +----+------------+----+
   irq_cmpl |      | irq_err       |        bnf_qm        |   |       bnf_dma        |
            v      v               | rings, 64-tag table, |   | host->slot + CRC,    |
                                   | completions, abort   |   | slot->host + CRC chk |
                                   +---+-------------^----+   +--^----------+----^---+
                                 cmd   |      done   |  cw rpt   |  staged  |    | release
                                   +---v-------------+-+      +--+----------v-+  |
                                   |    bnf_sched      |<-----|  bnf_rcv      |--+
                                   | die table, class  | re-  | context per   |
                                   | queues, ordering, | read | codeword,     |
                                   | aging, suspend    |      | tier ladder   |
                                   +---+-----------^---+      +--+-------^----+
                                 op    |     done  |     cw in   |  jobs | results
                  +--------------------v---+       |             |  +----v-----------------+
                  | bnf_chseq x NUM_CH     |-------+             |  | bnf_ldpc_enc         |
                  | micro-sequencer, die   |                     |  | bnf_ldpc_bf x NUM_BF |
                  | contexts, timers       |                     |  | bnf_ldpc_soft        |
                  +----+--------------^----+                     |  | bnf_ldpc_ms          |
               micro-ops|     status   |                         |  +----^-----------------+
                  +----v--------------+----+   slots   +---------+------+----+
                  | bnf_phy_adapter x NUM_CH|<-------->|       bnf_buf        |
                  | randomizer, gearbox,    |          | slot RAM banks,      |<--> codec, DMA
                  | CRC check, async FIFOs  |          | per-bank arbiters,   |
                  +----+--------------------+          | credit pools         |
                       | PHY interface (phy_clk[c])    +----------------------+
                       v
                  NAND dies (DIES_PER_CH per channel)

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - folder
     - function
   * - ``bnf_regs``
     - ``rtl/regs``
     - APB4 slave, every CSR, the code-table window (broadcast to the codec copies), the error
       log, interrupt coalescing, performance and per-die counters
   * - ``bnf_axi_mst``
     - ``rtl/axi``
     - arbitrates the read requesters (descriptor fetch, DMA host reads) and write requesters
       (completions, DMA host writes), W in AW order, R and B routed by ID, register slices
   * - ``bnf_qm``
     - ``rtl/qm``
     - four submission rings with prefetch, weighted ring arbitration, tag table with free
       list and per-ring reserve, descriptor validation, piece accounting, completion writer,
       abort by command id, error log records
   * - ``bnf_sched``
     - ``rtl/sched``
     - die state table, per-die class queues as linked lists, same-block ordering, read priority
       with aging, multi-plane pairing, cache-read chaining, suspend and resume
   * - ``bnf_chseq``
     - ``rtl/chseq``
     - per channel: a micro-sequencer with a context per die and a suspended context per die;
       interleaves dies on the bus between segments; timing parameters; ready/busy or status
       polling; time-out with die reset and retry; slot reservation before data-out
   * - ``bnf_phy_adapter``
     - ``rtl/phy``
     - per channel: the PHY-clock bus engine, three asynchronous FIFOs, ready/busy
       synchronizers; on the core side the randomizer, the gearbox to the buffer width and the
       write-direction CRC check
   * - ``bnf_buf``, ``bnf_dma``
     - ``rtl/buf``
     - codeword buffer of one-port RAM banks with a per-bank arbiter and slot credits; the DMA
       between host memory and slots with CRC-32 generation (programs) and check (reads)
   * - ``bnf_ldpc_*``
     - ``rtl/ldpc``
     - code-table copies, encoder, bit-flip decoders, soft-read combiner, layered min-sum
       decoder
   * - ``bnf_rcv``
     - ``rtl/rcv``
     - one context per read codeword in flight: bit-flip, hard min-sum, read-retry ladder, soft
       decode, uncorrectable; decode history for the log and counters
   * - common cells
     - ``rtl/common``
     - FIFOs, synchronizers, reset synchronizer, RAM and clock-gate wrappers, arbiters,
       rotator, CRC-32, PRBS, credit counter, reduction trees

Clocks, resets and crossings
----------------------------

- ``clk`` (core, 500 MHz): every unit except the PHY side of the PHY adapters. APB and AXI are on
  ``clk``; an integrator bridges other bus clocks outside the block.
- ``phy_clk[c]`` (200 MHz each, one per channel, asynchronous to ``clk`` and to each other).
- One active-low asynchronous reset per domain, each through ``bnf_rst_sync`` (asynchronous
  assert, synchronous deassert). ``test_mode`` forces clock gates on and bypasses the reset
  synchronizers for scan.
- Every crossing is in the PHY adapter and goes through common cells: Gray-pointer asynchronous
  FIFOs for micro-ops, write data and read data (with sync markers), two-flop synchronizers for
  ready/busy levels. Nothing else crosses.
- Bandwidth: a channel moves one 16-bit word per PHY clock, 400 MB/s; the core side drains one
  word per core cycle (1 GB/s), so the read FIFO does not fill while the buffer port is served.

Data flow
---------

Read (``DOP_READ``, host read ring):

1. ``bnf_qm`` prefetches the descriptor, allocates a tag, validates the descriptor and sends the
   command to ``bnf_sched``.
2. ``bnf_sched`` queues it on the die's host-read queue; the per-die arbiter picks it (reads
   first) and the channel round robin sends the die operation to ``bnf_chseq``.
3. ``bnf_chseq`` issues the command and address cycles (set-features first when the die's read
   offset differs), waits for ready, reserves the codewords' slots and issues the data-out
   segment; other dies use the bus meanwhile.
4. The PHY adapter moves the words across the FIFO, de-randomizes them, packs them into buffer
   words and writes each codeword into its slot, then announces it to ``bnf_rcv``.
5. ``bnf_rcv`` gives the codeword to a free bit-flip decoder; on success (or escalation through
   hard min-sum, read retry and soft decode) it releases the slot to ``bnf_dma``.
6. ``bnf_dma`` reads the slot, checks the CRC-32, writes the sector and its metadata record to
   host memory, frees the slot on the last write response and reports to ``bnf_rcv``, which
   reports the codeword to ``bnf_qm``.
7. Once the array operation and every codeword have reported, ``bnf_qm`` writes the completion
   entry and frees the tag.

Program (``DOP_PROGRAM``): ``bnf_qm`` sends the command to ``bnf_sched`` (queued, not yet
eligible) and a staging job to ``bnf_dma``, which allocates write-pool slots, fetches each
sector and its metadata, inserts the CRC-32 and has the encoder add parity in place. When every
codeword of the page is staged the scheduler makes the program eligible; the sequencer sends
80h, the address and the data (the PHY adapter re-checks each sector's CRC before the data leaves
and the sequencer confirms with 10h only when all are good), waits for ready, reads the status
and reports. The slots free as each codeword's data-in completes on the bus, plane one's of a
multi-plane program too, so the next pages stage behind the transfer in progress.

Erase and maintenance (``DOP_ERASE``, reset, read ID, read status, get and set features): the
die operation runs without slots; ID, status and feature bytes return in the completion entry.

Ordering
--------

- Commands to the same block keep submission order whatever their ring: on insertion the
  scheduler finds, by one parallel compare over the die's outstanding tags, the youngest older
  command to the same block and makes the new command wait for its array operation. Across
  rings, submission order is the order in which the block takes commands in (tag allocation),
  which the ring arbitration and the tag reserves decide, not the order of the doorbell writes;
  firmware that needs a command of another ring to follow one of the same block waits for the
  first one's completion.
- Per die, eligible reads go first (host before background); background reads, programs and
  erases carry an age from their acceptance, and once it passes ``AGE_LIMIT`` such a head goes
  before every head of its die accepted after it, the oldest aged head first, so background work
  cannot starve. A read of a block whose program or erase is queued or running waits with that
  operation, not at a read-queue head, so it holds back no other read and no suspend.
- Suspend: a read that becomes eligible for a programming or erasing die suspends that operation
  once; the die serves its reads up to a limit, then resumes; after the resume reads wait for the
  operation's end. So no read waits behind more than one program or erase. A suspend that crosses
  the operation's own completion is detected by the status read after the suspend wait: the result
  is recorded and no resume is sent.
- Completions are written in completion order, not submission order. Read sectors reach host
  memory in any order.

Flow control
------------

- Tags: a free list; each ring has a reserve so host reads always find a tag. A program waiting
  for its host data holds only its tag (the staging queue has an entry per tag).
- Program staging: at most 8 staging jobs wait for the DMA in the queue manager; while 8 wait,
  the queue manager takes in no further program, only the other rings' descriptors, so host
  reads are never held back by programs and a program reaches the scheduler with at most 7
  waiting jobs and the DMA's two ahead of its staging.
- Slots: credits from a free list in two pools; reads keep a minimum that writes cannot take.
  The sequencer reserves a data-out's slots before it issues the segment, so AXI backpressure can
  only delay the next data-out, never a transfer in progress. A soft read reserves its three slots
  at once or none.
- Every streaming port has a small FIFO; a lost bank arbitration costs a cycle, not a stall.
- The PHY bus engine pauses a data phase when its FIFO runs empty or full; it is a safety net that
  the throughput tests show never triggers.

Errors
------

the Interfaces page lists the status codes. Outcomes:

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - SLVERR/DECERR on a descriptor fetch
     - that descriptor completes with FETCH_ERR naming ring and slot; logged; the ring continues
   * - SLVERR/DECERR on host data of a program
     - that command fails with HOST_RD_ERR before its program is dispatched; slots freed; logged
   * - SLVERR/DECERR writing read data to the host
     - that command fails with HOST_WR_ERR once its codewords drain; logged
   * - SLVERR/DECERR on a completion write
     - logged, error interrupt, the entry counted as lost
   * - invalid descriptor
     - INVALID, nothing sent to NAND
   * - program or erase status fail
     - PROG_FAIL / ERASE_FAIL; per-die counter
   * - ready/busy time-out
     - die reset and retry (reads, erases, non-array commands) up to ``retry_max``; a program
       completes with TIMEOUT after the reset (a half-programmed page cannot be written again
       without an erase); logged; a die out of retries goes offline
   * - codeword not correctable after the whole ladder
     - UNCORR, logged with the decode history
   * - zero syndrome with a CRC mismatch
     - UNCORR with the CRC flag (a miscorrection is never returned as good)
   * - write-path CRC mismatch
     - program not confirmed, die reset, INT_DATA_ERR; logged; in a multi-plane program a
       mismatch in either plane fails both commands of the pair (firmware sends them again
       from host memory)
   * - abort
     - queued operations (re-reads included) removed; array operations on the die finish;
       decoder jobs of the tag dropped at their next boundary; host transfers stop at burst
       boundaries; slots freed; exactly one completion with ABORTED

The read-direction CRC check sits in the DMA's slot-to-host path, so it covers the decoder output
and the buffer RAM end to end; the PHY adapter cannot check data before it is decoded. The
write-direction CRC is generated by the DMA on the way in and checked by the PHY adapter on the
way out.

How the targets are met (enterprise-8ch, tR = 5,000 PHY cycles)
----------------------------------------------------------------

- 4 KiB random reads at queue depth 64: one read's data-out is 2 x 2,304 B = 2,304 PHY cycles
  against a tR of 5,000, so four dies per channel keep the bus busy once command, status and
  timing gaps stay under 10%; two bit-flip decoders at one block column per cycle carry the
  traffic of eight channels.
- Clean read latency: the last word crosses the FIFO, the bit-flip decoder has built the
  syndrome during ingest and finds it zero, the DMA writes 2 KiB in about 130 beats, then the
  completion: about 500 cycles plus AXI latency.
- Suspend within 600 core cycles of fetch: the suspend decision is a few cycles after tag
  allocation, plus the FIFO crossing.
- Min-sum: with two codewords in flight only pair-slot bubbles and hazard stalls cost edge
  updates.
- Sequential multi-plane programs (full pages of eight codewords per plane, program time 50,000
  PHY cycles): a pair's data-in is 16 codewords of 2,304 B at 16 bits per PHY cycle, 18,432
  PHY cycles, and four dies per channel ask 4 x 18,432 = 73,728 bus cycles per die cycle of at
  least 18,432 + 50,000 = 68,432, so the bus bounds the rate (at most 100% less the command,
  address and status cycles, about 2%); a die that programs one plane at a time asks 4 x 9,216
  per 59,216 cycles, at most 62%. With 64 tags over 32 dies each die holds one pair, and
  firmware submits the die's next pair when the previous one completes, so a die's cycle is
  its data-in, the program time, the waits for the bus of its two status reads (each behind
  at most one data-in segment of another die, a plane page of 9,216 cycles, since a segment
  is not interrupted), the completion, the fetch of the next
  two descriptors and their staging (16 encodes of about 285 core cycles, 1,830 PHY cycles,
  plus the wait behind other dies' staging: the encoder is 72% busy at 90%); 90% needs that
  cycle under 73,728 / 0.9 = 81,920 PHY cycles, which leaves 13,500 PHY cycles (33,700 core
  cycles) for everything after the program time. A staged pair holds 16 slots until its
  data-in, so the write pool must hold, per channel, the pair that transfers and the next
  one: about 8 + 16 x (staging and bus wait) / 18,432 slots per channel, 70 to 100 of the
  128. The scheduler holds an eligible program head until its plane partner is staged
  (Die scheduler, "Multi-plane pairing", P7). The firmware settings of a write-only phase
  make the rest hold: all 64 tags available to programs (no tags kept for host reads,
  SQ0_ARB ``sq_tag_resv`` 0; with the reset value of 8, 56 tags carry 28 pairs for 32
  dies), no read slot minimum beyond the progress reserve (POOL ``pool_read_min`` 0: 125
  write slots instead of 93), and pages striped over the channels first (die ``ce`` of every
  channel, then ``ce + 1``), because the DMA stages in submission order and a channel given
  four pairs in a row holds 64 slots for 73,728 cycles while the other channels wait. The
  queue manager lets at most 8 staging jobs wait for the DMA (Flow control), so a die's next
  pair enters the scheduler shortly before its staging, not as soon as tags free up.
  Measured with all of these (``program_throughput``): 93.4% on every channel, every program
  paired, so a die's cycle is about 4 x 18,432 / 0.934 = 78,900 PHY cycles. The gap from a
  program's end to the die's next data-in averages about 10,300 PHY cycles: 4,900 for the
  status reads and the done (a status read waits for another die's page transfer on the bus),
  2,100 for plane one's staging, 950 for plane two's (the pairing wait) and 2,300 for the bus
  grant behind another die's transfer.

``README.md`` lists what is measured so far and by which make target.
