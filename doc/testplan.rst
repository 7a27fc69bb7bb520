Test plan
=========

This page describes the top-level verification environment, the checks it makes, its cover
points, the top-level tests and what has been run. The environment and the tests are written
from the specification (the pages of this folder), not from the RTL; expected values come from
the transaction-level reference model and the codec reference model, never from the design.

Environment
-----------

``bnf_tb`` (``dv/tb``) instantiates ``bnf_top`` with one configuration's parameters
(enterprise-8ch, or boot-2ch with ``BNF_CFG_BOOT``), a 500 MHz core clock and one 200 MHz PHY
clock per channel, each with its own phase and a frequency offset of up to 300 ppm, so that the
channels are asynchronous to the core and to each other. The classes of ``dv/env``, one per file,
are plain SystemVerilog classes (no UVM):

.. list-table::
   :header-rows: 1

   * - class
     - role
   * - ``bnf_env``
     - builds and connects the components; submits commands (reserve a ring slot, have the
       model predict the completion, write the descriptor, ring the doorbell); allocates host
       buffers (at random bus-width offsets inside a 4 KiB page, so bursts must split); waits
       for completions; drives the resets
   * - ``bnf_apb_driver``
     - APB4 master, one transfer at a time
   * - ``bnf_firmware``
     - what host software does: ring set-up, every setting it programs (the reference model
       reads them from here), code-table loading from ``dv/tests/cases/codes_<cfg>_<n>.hex``
       (entries first, header word 0 last), descriptors and doorbells, completion collection by
       phase bit (polling, or woken by ``irq_cmpl``), the error log, the registers' reset values
   * - ``bnf_axi_mem``
     - AXI4 slave memory: random ready on AR, AW and W, random latency per burst, out-of-order
       service across IDs and in order within an ID, optional beat-by-beat interleaving of R,
       gaps in RVALID and BVALID, SLVERR or DECERR by address range and direction; optional
       records of every write burst's commit time and every write response's handshake time
   * - ``bnf_phy_model``
     - the PHY of one channel: decodes each PHY clock's strobe for the die whose chip enable is
       low, returns data-out words a fixed latency later, drives ready/busy from the dies;
       ignores the strobes while the channel's ``phy_rst_n`` is low
   * - ``bnf_nand_die``
     - one die: the ONFI subset of "Interfaces" (reset, read ID, read status and read status
       enhanced, get and set features, page, cache and multi-plane read, page and multi-plane
       program, block erase) and the vendor suspend, resume and read-offset commands, with
       opcodes and the feature address set by the test; page and cache registers per plane,
       programmable array times in PHY cycles, ready/busy, status bits; fault injection (stuck
       busy, program fail, erase fail)
   * - ``bnf_nand_err``
     - the read-error pattern: per-bit cell voltages from a hash of (seed, die, row, bit),
       compared with a reference that moves with the read offset, so errors fall as the offset
       nears the page's optimum and reads at neighbouring offsets carry soft information; or a
       fixed number of errors per codeword; or none
   * - ``bnf_tlm_model``
     - the transaction-level reference model: predicts every completion (status, word 1, the
       failed-codeword mask) in submission order from the descriptor, the settings, the injected
       faults and the error pattern; keeps its own image of every page it predicts programmed
       (CRC-32 inserted, encoded and randomized through the codec model's DPI-C package) and
       runs every read codeword through the ladder of "Recovery controller"
   * - ``bnf_tlm_errlog``
     - the reference model's error log (16 records, dropped records, ERR_STATUS bits) and
       per-die error counters, fed in completion order with the matched predictions and the
       lost completion entries; compares a record read out field by field
   * - ``bnf_tlm_abort``
     - the reference model's prediction of an aborted command by the stage it was aborted at
   * - ``bnf_scoreboard``
     - matches each completion entry to its prediction and checks it (below)
   * - ``bnf_cov``
     - covergroups (below)

Bound to ``bnf_top`` are three protocol checkers (``dv/checkers``), besides every unit's own:

- ``bnf_axi_protocol_chk``: AW, W and AR stable while valid and not ready; INCR, full-width,
  aligned bursts of at most 16 beats that never cross 4 KiB; cache and protection values; IDs
  from the requesters' ranges; W beats per burst and ``wlast``; W in AW order; no unknown values;
  on the memory model's side R and B stable until taken, responses only for outstanding bursts,
  R in AR order per ID with ``rlast`` on the last beat, B after the last W beat.
- ``bnf_apb_protocol_chk``: setup and access phases, stable address, direction, data, strobes
  and protection, ``pstrb`` low on reads, ``pready`` in every access phase, no unknown response.
- ``bnf_phy_protocol_chk``: per channel and PHY clock at most one strobe and one chip enable,
  exactly one with a strobe and unchanged from the previous cycle; address and data-in cycles
  after their command under the same chip enable; tWB, tWHR, tADL, tRR and tRHW against the
  channel timing registers the test wrote.

Checks
------

- Every completion entry matches the model's prediction: status, ring, slot, ring head, tag range,
  word 1 where the model predicts it (ID, status and feature bytes; the decode summary of a read:
  most iterations, highest tier, retry steps, CRC flag, flips), the failed-codeword mask. A
  completion that matches no outstanding command, and a command without completion at the end,
  are errors.
- Every read codeword predicted to reach the host: its 2,048 data bytes and its 32-byte record
  (metadata and CRC-32) compared byte by byte with host memory, which was filled with a pattern
  before the read.
- Every program that completes OK: the page the die model holds equals the model's image.
- Every erase that completes OK: the block holds no data.
- At the end of every test, with no command outstanding, the buffer's free slot count
  (``POOL[23:16]``) is back at ``BUF_SLOTS``.
- A cycle watchdog (``+WATCHDOG``, 4,000,000 core cycles by default) fails a hung run.
- Every run starts from random initial state (``--x-assign unique --x-initial unique``,
  ``+verilator+rand+reset+2``) with assertions on, on the test's fixed seed.

Cover points
------------

``bnf_cov`` (``--coverage-user``; read from the coverage database with ``verilator_coverage``):

- ``cg_desc``: descriptor opcode, crossed with the ring;
- ``cg_cpl``: completion status, every code of "Interfaces", "Status codes";
- ``cg_die``: die states (idle, read, cache read, program, erase, suspending, suspended, reset,
  feature, stuck, multi-plane wait);
- ``cg_dec``: decoder outcome of each checked codeword, tier crossed with iteration bucket;
- ``cg_axi``: AXI response by direction (OKAY, SLVERR, DECERR);
- ``cg_phy``: PHY command bytes, every opcode of the subset including suspend and resume;
- ``cg_log``: the error log's fill level when read (empty, partial, full) and whether records
  were dropped (``error_log``);
- ``cg_abort``: the stage a command was aborted at (in its ring, behind a same-block
  predecessor, queued at a busy die, during data-out, during program staging, with a retry
  re-read queued, already completed) and whether it was found (``abort``).

Top-level tests
---------------

One testbench binary per configuration; ``+TEST=<name> +SEED=<n>`` selects the test.
``make test-top-<name>-<cfg>`` runs one (``<cfg>`` is ``enterprise`` or ``boot``). Array
times are short (tR 400 to 600 PHY cycles) except where a figure needs tR = 5,000.

.. list-table::
   :header-rows: 1

   * - test (seed)
     - what it does
   * - ``program_read`` (1)
     - one program of a whole page on a die chosen by the seed, then one read of the page;
       page image and every sector checked
   * - ``basic_cmds`` (2)
     - register reset values and PSLVERR on an unmapped, a misaligned and a read-only access;
       then on every die through the maintenance ring reset, read ID (00h, 20h), read status,
       set and get features, get features of the read offset; a program and an erase of its
       block on one die per channel; read status
   * - ``mixed_random`` (3)
     - random host and background reads, bursts of 4 KiB host reads to one block (cache-read
       chains), programs, programs of one page on both planes at once (multi-plane pairs),
       erases and maintenance commands on every ring and die, four codewords per page, AXI
       latency and backpressure on every channel with interleaved read data, sparse read errors
       (reliability mode) that bit-flip decoding corrects; a block with a program or erase
       outstanding has nothing else outstanding (reads of a block may overlap), a die at most
       one maintenance command
   * - ``axi_errors`` (4)
     - SLVERR on a descriptor fetch, DECERR on a program's metadata read, SLVERR on a read's
       host write, each beside a clean command of the same kind, then a second round with the
       responses swapped: only the owning command fails (FETCH_ERR naming ring and slot,
       HOST_RD_ERR with the page not programmed, HOST_WR_ERR with only the hit codeword in the
       failed-codeword mask); then ERR_STATUS, ``irq_err`` and its clearing, and the error log
   * - ``reset_traffic`` (5)
     - ``rst_n`` and every ``phy_rst_n`` asserted under traffic; registers back at their reset
       values; re-initialization, a reset of every die, and traffic again, reads of pages
       programmed before the reset included
   * - ``read_latency`` (6)
     - a clean 4 KiB read on an idle die with tR = 5,000 PHY cycles and an AXI memory of fixed
       8-cycle latency without backpressure: prints ``MEASURE read_latency_core_cycles <n>
       target <= 1000``, from the last PHY data word to the completion entry's write; a figure
       above the target fails the test

Status
------

Runs of this page's tests on the fixed seeds above, from random initial state with assertions
on (``make test-top-<name>-<cfg>``; wall-clock times on one core of a shared, loaded build
machine; the RTL of 19 December 2026):

.. list-table::
   :header-rows: 1

   * - test
     - enterprise-8ch
     - boot-2ch
   * - ``program_read``
     - passes (1 page and 8 sectors checked; 66 to 102 s)
     - passes (11 s)
   * - ``basic_cmds``
     - passes (248 completions; 71 to 83 s)
     - passes (34 completions; 18 s)
   * - ``mixed_random``
     - passes (112 commands, 74 sectors and 60 pages checked; 214 to 225 s)
     - passes (48 commands, 35 sectors and 20 pages; 41 s)
   * - ``axi_errors``
     - passes (14 completions, 6 sectors and 4 pages checked; 95 s)
     - passes (14 completions, 6 sectors and 4 pages; 21 s)
   * - ``reset_traffic``
     - passes (77 completions before and after the reset, 30 sectors and 30 pages checked;
       166 to 187 s)
     - passes (28 s)
   * - ``read_latency``
     - passes: ``MEASURE read_latency_core_cycles 350 target <= 1000`` (50 to 77 s)
     - passes: 2,542 core cycles (the requirements set no target at boot-2ch; its bit-flip
       decoder takes one circulant per cycle over 576 block columns and its AXI is 64 bits)
   * - ``error_log`` (27)
     - one failure at a time: invalid descriptor; SLVERR and DECERR on descriptor fetch, program
       host data read, read host data write and completion write (lost entry, the lost bit,
       ``sts_cq_lost``); program and erase status fail; a read stuck busy on every attempt
       (TIMEOUT, then DIE_OFFLINE, then a reset); a read uncorrectable after the ladder; a
       write-path CRC mismatch. Every record compared field by field with the model's (id,
       status, tag, row, die, ring, failed-codeword mask, tier, retry steps, iterations, CRC
       flag, lost bit, time stamp window); peek and pop rules; ERR_STATUS, every DIE_ERR and
       ``irq_err`` under masks and W1C against the model; 258 failing erases: the first 16
       records kept, the rest dropped with ERR_STATUS[10], the erase-fail count saturated at
       255; PERF_CTRL clears the counters
   * - ``irq_coalesce`` (28)
     - ``irq_cmpl`` against the write-response times of the completion entries: count 1 and 4
       (rise 1 to 4 cycles after the response of the entry that reaches the count, never
       before), entries while pending not counted, the clear restarts the count; time-out 20
       and 40 (rise 16 * timeout to 16 * timeout + 4 cycles after the first entry's response,
       later entries not restarting it); both triggers off; ``irq_err`` rise before the failed
       command's entry, W1C, mask and unmask within 1 to 4 cycles of the register write; every
       figure printed as ``MEASURE irq_coalesce``
   * - ``abort`` (29)
     - pairing, cache chaining and suspend off. Abort of a read in its ring (fetch disabled:
       not found, completes OK), behind a same-block predecessor (leaves after the program,
       no array read), queued at a busy die (ABORTED before the program ends), during its
       data-out, of a program during staging (never programmed), and of a read whose
       codewords sit in the decoders while its re-read is queued on a die held by a long erase
       (the re-read never runs, ABORTED before the erase ends); a completed command is not
       found. Each completes once, as ``bnf_tlm_abort`` predicts; no host write after its
       completion entry; its log record matches the model; slots all free when idle; then
       NUM_TAGS reads held outstanding together use every tag

   * - ``error_log``
     - passes (276 completions, 33 records compared field by field, 242 dropped; 252 s)
     - passes (276 completions, 33 records compared, 242 dropped; 60 s)
   * - ``irq_coalesce``
     - passes: count trigger 3 cycles after the entry's response, time-out 20 and 40 at 323 and
       643 cycles (bounds 320 to 324, 640 to 644), clears 1 cycle, ``irq_err`` W1C, mask and
       unmask 2 cycles (37 s)
     - passes, the same figures (9 s)
   * - ``abort``
     - fails (known issue): every stage before the corner case passes (the checks after it do
       not run); the first re-read of the uncorrectable read is taken about 47,000 cycles after
       the erase holding its die ends, so the abort never meets a queued re-read (the test
       reports it lost its window)
     - passes (6 aborts found, 2 not found, 8 tags used afterwards; ABORT write to completion
       entry: 98,651 cycles behind the predecessor, 54 queued, 9,483 and 3,718 in data-out,
       5,867 in staging, 26,560 with the re-read queued; 88 s)

Run by hand, not part of the suite: ``program_read`` at boot-2ch with ``+ERRORS=40`` (40 errors
in every codeword: bit-flip gives up after 12 passes, hard min-sum corrects; word 1 matched the
model bit for bit: most iterations 12, highest tier 1, 328 flips) and with ``+ERRORS=150``
(hard min-sum gives up after 20 iterations, retry step 1 at the next offset set reads clean and
corrects) both pass.

Cover points not hit by these tests: cache reads (31h, 3Fh), multi-plane reads and programs
(32h, 11h, column changes), suspend and resume, read status enhanced (78h), stuck busy, the
decoder tiers above bit-flip, and the failure statuses other than FETCH_ERR, HOST_RD_ERR and
HOST_WR_ERR. ``mixed_random`` submits the traffic that lets the scheduler pair programs and
chain cache reads, but multi-plane pairing, cache-read chaining and suspend are not yet in the
RTL (page "Die scheduler", "Extensions"). The environment supports them (die model, PHY checker,
cover points). The directed top-level tests that run on the same environment (time-outs,
program and erase failures, invalid descriptors and others) are listed with their own files
and are not part of this table.

Not yet covered at the top level by this page's tests: suspend and resume, the retry ladder and
soft reads (``error_log`` and ``abort`` run the ladder only to its end or to the first re-read),
abort of a command offered to the scheduler in the cycle of its broadcast, the saturation of
the program-fail, uncorrectable and time-out counts (only the erase-fail count is driven to 255),
and the throughput targets of the requirements (PHY
data-cycle use at queue depth 64, suspend latency, sequential multi-plane programs).
