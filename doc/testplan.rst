Test plan
=========

This page describes the top-level verification environment, the checks it makes, its cover
points, the top-level tests and what has been run. The environment and the tests are written
from the specification (the pages of this folder), not from the RTL; expected values come from
the transaction-level reference model and the codec reference model, never from the design.

Environment
-----------

``bnf_tb`` (``dv/tb``) instantiates ``bnf_top`` with one configuration's parameters
(enterprise-8ch, or boot-2ch with ``BNF_CFG_BOOT``), a 500 MHz core clock and the 200 MHz PHY
clocks. By default the channels share two PHY clocks, one 90 ppm slower and one 130 ppm faster
than nominal, with start phases of 0.37 and 1.11 ns (channel ``c`` on clock ``c % 2``), so that
every channel is asynchronous to the core clock with a drifting phase and half of the channels to
the other half. With ``+PHY_CLK_PER_CH`` each channel has a clock of its own, with its own phase
and a frequency offset of up to 300 ppm, so that the channels are also asynchronous to each
other; the test ``mixed_random_clk_per_ch`` runs that way in the suite. Two shared clocks instead
of eight make the enterprise-8ch testbench markedly cheaper to simulate (section "Simulation
cost"). The classes of ``dv/env``, one per file, are plain SystemVerilog classes (no UVM):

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
       busy, program fail, erase fail); the failed-die mode of the XOR tests (every array
       operation stuck busy until a die reset, which the die still answers)
   * - ``bnf_nand_err``
     - the read-error pattern: per-bit cell voltages from a hash of (seed, die, row, bit),
       compared with a reference that moves with the read offset, so errors fall as the offset
       nears the page's optimum and reads at neighbouring offsets carry soft information; or a
       fixed number of errors per codeword; or none; per die, the failed-die mode in which
       every read of the die is noise (each bit inverted with probability one half, from a hash
       of die, row, read offset and bit), far beyond every decoder tier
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
   * - ``bnf_tlm_xor``
     - the reference model's cross-die XOR parity (below, "Cross-die XOR parity"): stripe
       contexts, parity pages, rebuild reads
   * - ``bnf_tlm_abort``
     - the reference model's prediction of an aborted command by the stage it was aborted at
   * - ``bnf_scoreboard``
     - matches each completion entry to its prediction and checks it (below)
   * - ``bnf_cov``
     - covergroups (below)

Bound to ``bnf_top`` are three protocol checkers and one checker of completion fields
(``dv/checkers``), besides every unit's own:

- ``bnf_axi_protocol_chk``: AW, W and AR stable while valid and not ready; INCR, full-width,
  aligned bursts of at most 16 beats that never cross 4 KiB; cache and protection values; IDs
  from the requesters' ranges; W beats per burst and ``wlast``; W in AW order; no unknown values;
  on the memory model's side R and B stable until taken, responses only for outstanding bursts,
  R in AR order per ID with ``rlast`` on the last beat, B after the last W beat.
- ``bnf_apb_protocol_chk``: setup and access phases, stable address, direction, data, strobes
  and protection, ``pstrb`` low on reads, at most one wait state (the register file's checker
  allows it only in the first access cycle of a CTAB_DATA write), no unknown response.
- ``bnf_phy_protocol_chk``: per channel and PHY clock at most one strobe and one chip enable,
  exactly one with a strobe and unchanged from the previous cycle; address and data-in cycles
  after their command under the same chip enable; tWB, tWHR, tADL, tRR and tRHW against the
  channel timing registers the test wrote.
- ``bnf_xor_cpl_chk``: the cross-die XOR parity fields of every completion entry, from the
  AXI port alone (the rebuild engine's ports are not fixed by its page): descriptor words 0
  and 8 as the descriptor fetch (IDs 0-3) returns them, completion entries as the completion
  writer (ID 4) writes them, the two halves of a 64-bit entry joined. No status outside the
  Interfaces page's codes; word 3 ``[31:24]`` zero; REBUILT only with member index FFh, an
  empty failed mask and for a rebuild read; STRIPE_INCOMPLETE only with index 00h and for a
  parity program; an index other than 00h and FFh only with UNCORR or INVALID; FFh only with
  REBUILT, UNCORR, HOST_RD_ERR, HOST_WR_ERR, ABORTED or INVALID; index 00h for every command
  but a rebuild read, whose index is FFh or below its list length, FFh when aborted. An entry
  whose descriptor was not seen gets only the checks that need none.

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
- Per codeword, in every top-level test, for every read whose completion has its predicted
  status and whose page content the model knows: a passive monitor bound to the top level
  records the recovery controller's handshakes (codeword arrivals, bit-flip and min-sum
  results, min-sum jobs, re-read requests, codeword reports), keyed by the command's tag and
  the codeword; a result is attributed to the codeword that last arrived in the slot its
  context names ("Recovery controller", "Contexts"), so each event belongs to one read attempt
  of one codeword of one command, whatever other commands read the same page. Each codeword's
  decoder runs in order (bit-flip, hard min-sum, soft min-sum; success, iterations, flips), its
  read attempts (arrivals of its data: the first read, one per retry re-read, three for the
  soft read), its re-read requests (offset set, soft) and its report (status, tier, most
  iterations, flips, retry steps, CRC flag) must equal the model's decode history, which the
  model computes by running the codec model on the exact bits the die model returns for every
  read (randomizer included); a codeword with a CRC mismatch must have the decoder's (wrong)
  output in host memory. The records of a read not checked (aborted on the die, an unknown
  page, another status) are dropped at its completion, and a reset of the block drops them
  all. The die's array reads of the page during the command must match the predicted read
  offsets and read-offset feature bytes, and every change of those bytes must follow a set
  features of the read-offset feature address on the bus: that log is the page's, so it is
  checked only for a read that had its page to itself from submission to completion, and each
  test's scoreboard line counts the reads it was not checked for. Runs with the checks in every
  test (the tree of this change, fixed seeds, random initial state): a first pass at boot-2ch
  over 40 top-level runs checked 833 codewords and 328 array reads, and skipped the array reads
  of 140 reads on shared pages; it found three faults of the checks themselves, fixed since (a
  read failed as a whole, by a die failure in ``error_log`` and by an abort before its array
  operation in ``abort`` part 0, kept its predicted decode history; ``invalid_desc`` names a
  die that does not exist) and no mismatch of the design. With the fixes, ``error_log``,
  ``abort`` part 0, ``invalid_desc``, ``multiplane_program`` part 2, ``multiplane_read``
  parts 0 and 1, ``multiplane_erase`` and ``cache_read`` pass at boot-2ch; ``program_read``,
  ``abort`` part 0, ``suspend_read`` and ``mixed_random`` pass at enterprise-8ch.
  ``cache_read_timeout`` first failed at boot-2ch: its timed-out cache read is read again after the
  die reset (two array reads of its page at offset 0), and the model predicted one. The model now
  predicts the array reads of a read whose busy wait times out, from the time-outs the test declares
  with the stuck ready/busy it injects (Channel sequencer, "Busy wait, polling and time-outs" and
  "Cache reads"): within RETRY.retry_max, each retry after an attempt that had read its page (the
  time-out in a cache command after the page read) is one more array read at the same offset set, an
  attempt stuck in its own array read reads nothing, and a chain's read-ahead of the next read's row
  before the time-out is an array read of that row whose page the reset drops; past RETRY.retry_max
  the read ends with TIMEOUT and the die is offline. ``busy_timeout`` then failed at boot-2ch on its
  own prediction patches (a read patched to TIMEOUT or DIE_OFFLINE kept its predicted decode
  history; it now takes the model's failed-command prediction). With both fixes
  ``cache_read_timeout`` (12 array reads checked), ``cache_read_timeout_array`` (9),
  ``busy_timeout`` and ``busy_timeout_window`` pass at boot-2ch. Not run with the checks:
  ``program_throughput`` and ``suspend_mix`` at boot-2ch, and every other test at enterprise-8ch.
  The error-log record of each failed command is compared field by field with the prediction
  (command id, status, tag, row, die, ring, failed-codeword mask, highest tier, retry steps, most
  iterations, CRC mismatch).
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
- ``cg_rcv``: the tier each per-codeword-checked codeword ended at with its outcome (corrected
  or CRC mismatch after a zero syndrome at each of the four tiers, uncorrectable after soft
  decoding);
- ``cg_ladder``: the retry steps a codeword went through (1 to 8), and whether the last step
  corrected it;
- ``cg_soft_llr``: the combiner table entries (``t = {b2, b1, b0}``, 0 to 7) that the soft
  decodes used.
- ``cg_log``: the error log's fill level when read (empty, partial, full) and whether records
  were dropped (``error_log``);
- ``cg_abort``: the stage a command was aborted at (in its ring, behind a same-block
  predecessor, queued at a busy die, during data-out, during program staging, with a retry
  re-read queued, already completed) and whether it was found (``abort``).

- ``cg_cmd_die``: command kind (the first command byte of an operation at the die model:
  read 00h, program 80h, erase 60h, status 70h or 78h, reset FFh, read ID or features, suspend,
  resume) crossed with the die's state when it arrives (a program or erase suspended, a
  cache-read chain open, an array operation running, idle, in that order of precedence);
- ``cg_tier_code``: the tier each per-codeword-checked codeword ended at (bit-flip, hard
  min-sum, retry ladder, soft min-sum) crossed with its command's code (0 to 3);
- ``cg_susp_rd``: each read served while a program or erase is suspended, the suspended
  operation crossed with the read's class (default offset, retry offset, third read of a soft
  read) and whether it is the suspend's first read or a later one.

The suspend, multi-plane and cache-read groups (``cg_susp``, ``cg_mp``, ``cg_cache``,
``cg_cache_brk``, ``cg_cache_to``) are described with their tests below.

Cross bins that no correct run can hit are declared in the crosses as ``ignore_bins`` with the
rule as the comment above each (``dv/coverage/bnf_cov.sv``; Verilator 5.052 counts them all the
same, and ``dv/coverage/cov_report.py`` applies the declarations and fails when one is hit, the
Code coverage section):

- ``cg_cmd_die`` (13 of its 32 cross bins): program or erase with a program or erase suspended
  (only reads, retry and soft reads, status, resume and reset are sent to a suspended die: Die
  scheduler and Channel sequencer pages, suspend and resume), or while the array is busy (an
  ONFI violation; the subset has no cache program), or with a cache-read chain open (the
  sequencer closes a chain left open with 3Fh and its busy wait before any other operation:
  Channel sequencer page, "Cache reads"); read (00h) while the array is busy outside a chain
  (only status and reset are accepted then); read ID or features while busy or in a chain (the
  sequencer closes the chain first and issues them only to a die whose array is idle; set
  features while suspended is reached: the read offset of a re-read or soft read); suspend
  while suspended (one suspend per operation) or in a chain (a chain holds reads only); resume
  while busy or in a chain (a resume follows its suspend before any other array operation).
- ``cg_susp_rd`` (2 of its 12): a soft read as the suspend's first read, for program and
  erase: the soft-read class is the third of three reads of one row, never the first read of a
  suspend.
- ``cg_tier_code``: its code bins are the configuration's resident codes (``NUM_CODES``: two at
  boot-2ch, four at enterprise-8ch), so no bin stands for a code that the configuration lacks.

What the suite hits, and the bins it does not, are in the Code coverage section ("Figures").

Read-out: every top-level run writes its coverage database to
``$(BUILD)/tb/<cfg>/cov/<test>.dat``; ``make cov-top-<cfg>`` merges those of one configuration
(``verilator_coverage -write``) and ``make cov-report-top-<cfg>`` merges them and prints, per
covergroup of ``bnf_cov``, every coverpoint bin and every cross bin with its hit count, then
the bins not hit, and a total (``dv/coverage/cov_report.py``, Python 3 without other
packages). It reads the database's own records (the ``covergroup`` points with their group,
coverpoint or cross and bin names), not the class, and fails on a line it cannot parse and on
a covergroup of ``bnf_cov`` that has no point in the database: a group that was never
constructed has none, and is a hole, not a skip. A run that fails (a known failure too) writes
its database before it stops with ``$fatal`` (``bnf_report::write_coverage``, called by the
testbench and the test's error watch when the run names a database with
``+verilator+coverage+file+``; Verilator itself writes it only after ``$finish``), so its bins
count. Checked once: the boot-2ch coverage model (``--coverage-line``, as ``make coverage``
builds it) run with ``+TEST=suspend_bound +WATCHDOG=3000`` failed on its watchdog with exit
status 1 and wrote its database (11,281 points). Not part of ``make test``; it reports what the
runs in the build folder hit and sets no target.

Code coverage
-------------

``make coverage`` measures the line and branch coverage of the RTL over the tests of
``make test`` (``dv/coverage/cov.mk``, ``dv/coverage/code_cov.py``, Python 3 calling
``verilator_coverage``). It is not part of the per-landing CI command.

How it is measured:

- Models: every test's model (the top-level testbench and the unit testbenches that simulate
  RTL: ``bf``, ``enc``, ``ms``, ``ms_smoke``, ``encbf_smoke``, ``sched``, ``sched_susp``,
  ``bch``, ``rlt``, ``buf_pool``,
  ``bufrcv_smoke``, ``host_smoke``, ``flash_smoke``, ``common_cells``, ``fifo_async``) is built
  again by its own make rule with Verilator's ``--coverage-line`` added, into
  ``$(BUILD)/cov`` (``$(BUILD)/cov/tb/<cfg>``, ``$(BUILD)/cov/unit/<name>/...``); the models
  of ``make test`` are neither reused nor changed. The tests of the codec reference model
  simulate no RTL and do not count.
- Runs: each test runs as ``make test`` runs it (its make target, seed, arguments and time
  limit), with its databases in a folder of its own; a unit test with no configuration (the
  common cells, the asynchronous FIFO, the slot pool at boot-2ch size) counts with boot-2ch.
  ``verilator_coverage -write`` merges the databases of one configuration, then those of both.
- Points: Verilator 5.052's ``--coverage-line`` gives ``line`` points (a block of statements)
  and ``branch`` points (each arm of an ``if``, and of a ``?:``); the arms of an ``if`` whose
  ``else`` is another ``if`` and the items of a ``case`` come as ``line`` points of kind
  ``if``, ``else``, ``elsif`` and ``case``. The report keeps the points of files under
  ``rtl/`` (testbench, checkers and models are left out by file name) and counts a point once
  per source position: it is covered when any instance of its module hit it in any run of the
  database. Branches are the branch points and the arm line points; lines are the source lines
  that the points name (their ``S`` field), a line covered when a covered point names it. Code
  that a configuration does not elaborate (a generate branch of the other configuration, a
  parameter value not used) has no points in that configuration's database.
- Units: the report counts per unit, a unit being an RTL folder (``rtl/<folder>/``), except
  that a folder holding several of the modules of the Integration page's unit table
  ("Synthesis and timing") is split by module: ``rtl/ldpc`` into ``bnf_ldpc_enc``,
  ``bnf_ldpc_bf``, ``bnf_ldpc_ms``, ``bnf_ldpc_soft`` (each with the files whose names start
  with the module's name) and ``ldpc/shared`` (the code table and the column packing, which
  the encoder and the bit-flip decoders both instantiate), ``rtl/buf`` into ``bnf_buf`` and
  ``bnf_dma``. ``code_cov.py`` reads the table from the page, so the units follow it.
- Report: per unit and in total, lines and branches covered of their totals, for each
  configuration and merged over both; the same RTL points in ``verilator_coverage``'s own
  per-instance summary; the sources annotated by ``verilator_coverage --annotate``
  (``$(BUILD)/cov/annotate_<cfg>``); the 20 largest runs of uncovered lines and every uncovered
  line (``$(BUILD)/cov/uncovered_<cfg>.txt``); the covergroups (``dv/coverage/cov_report.py``):
  bins hit of total per covergroup and per coverpoint and cross, the ignored bins apart, and
  every bin not hit (every bin with its count in ``$(BUILD)/cov/covergroups_<cfg>.txt``).
- Runs read: the report reads every test's run folder of the last run (``--report-only`` too)
  and lists the tests of ``make test`` that have none as not run.
- Verdict: fails under 90% (``COV_MIN``) of lines or of branches in the total of the
  configurations run or in any unit of any configuration (the units under it are printed); on
  a test that fails (other than a listed known failure); on a test that wrote no database (a
  listed known failure included: its run writes the database before it stops); on a test of
  ``make test`` that was not run (``COV_ONLY`` below: a partial run is reported, and is not a
  pass); on a database line it cannot parse; on a malformed exclusion; on a covergroup with no
  points (never constructed); and on a hit of an ignored cross bin. ``make coverage
  COV_CFGS=boot`` measures one configuration; ``make coverage COV_CFGS=enterprise
  COV_ONLY='<pattern> ...'`` runs only the tests that match a pattern (shell wildcards);
  ``make coverage-report`` prints the report again from the run folders of the last runs.
- Ignored cross bins: Verilator 5.052 does not implement the explicit bins of a cross (it warns
  ``COVERIGN``, waived in ``lint/verilator_tb.vlt``, and counts every combination), so
  ``cov_report.py`` reads each cross's ``ignore_bins ... = binsof(<point>.<bin>) && ...;`` from
  ``bnf_cov.sv``, with the comment above it as the reason, leaves the bins it matches out of
  the totals and lists them apart; a hit of one fails the report (the reason is wrong or the
  design broke the rule it cites). The coverpoints' own ``ignore_bins`` and ``illegal_bins``
  are marked by Verilator in the database (``bin_type``) and are treated the same way.

Exclusions (``dv/coverage/exclusions.txt``): one entry per line, the file, a line range and the
reason. The points and lines inside the range are counted as excluded (the report gives their
number) and leave the totals. An entry names code that no test can reach or that does not
apply to a shipped configuration: an elaboration check or an assertion-only block, a parameter
branch of a configuration that is not shipped, a defensive default that the encoding cannot
reach (with why). A branch that is only hard to reach is a missing test, not an exclusion.
The file holds ten entries, all constant functions that only compute parameters (every call is
in a localparam, a generate loop bound or a parameter value of an instance, so the compiler
evaluates them at elaboration and no run executes their bodies): the macro tiling choice of
``bnf_ram_1p`` and ``bnf_ram_2p``, the matrix rows of ``bnf_crc32``, the levels of
``bnf_or_tree``, the node counts of ``bnf_popcount``, and in the outer BCH units the GF(2^15)
arithmetic of ``bnf_bch_gf.vh``, the XOR matrices of the encoder and the syndrome units, the
exponent counts of the Berlekamp-Massey unit and the negated exponents of the Chien search
(each call site read: ``localparam`` or ``.EXP(...)`` of a generate block).

The complete run of this release. Command: ``make coverage JOBS=3 TEST_TIMEOUT=7200`` on a
clone of the tree of 20 December 2026 before ``ring_matrix`` and ``tier_code`` were added (161
boot-2ch and 155 enterprise-8ch tests of ``make test``, unit tests included), boot-2ch first,
then enterprise-8ch. The time limit per test was 7,200 s instead of ``make test``'s 3,600 s,
for this run only, because the machine was shared by many jobs that day (load average above 20
on eight cores for most of the run): ``recovery_tiers`` took 5,136 s of wall time and would
have been stopped at 3,600 s. The run started at 07:15 UTC and had not finished when this
record was written (09:05 UTC); it was left running, and its report (lines and branches per
unit and in total for each configuration and merged, the covergroups and every bin not hit)
comes at its end; none of those figures is in this page. Progress at 09:05 UTC: boot-2ch 28
of 161 tests finished, every one passed (the longest top-level runs: ``program_throughput``,
``suspend_mix``, ``suspend_read``, ``crc_miscorrect``, ``xor_prog_throughput``,
``recovery_tiers``, ``suspend_bound``, ``suspend_soft``, ``progress_lane``, ``ctab_window``,
``read_throughput``, ``ctab_reject`` parts 0 and 1, ``progress_same_die``,
``cache_read_timeout_array``, ``suspend_latency``, ``suspend_cross`` parts 0 and 1,
``mixed_random``, ``cache_read``, ``multiplane_program`` parts 0 and 2, ``phy_pause``,
``abort`` part 1, ``read_level_retry``, ``error_log``, ``die_susp_regs`` part 0,
``slot_pool``), three running, no unit test started yet (the longest tests start first);
enterprise-8ch not started. A read of those 28 finished runs (``make coverage-report
COV_CFGS=boot`` on a copy of their run folders; incomplete, so its verdict is FAILED whatever
the figures): 95.4% of lines (6,479 of 6,789) and 93.9% of branches (3,169 of 3,376) in
total, every unit at or above 90% of each except ``rtl/rlt`` (branches 29 of 33, 87.9%) and
``rtl/xor`` (lines and branches 73.4%), whose unit tests and the ``xor`` top-level tests had not
run; covergroups 230 of 282 bins hit, 17 ignored, 52 not hit. No unit's uncovered lines were
read for stimulus or exclusions, since no finished configuration exists to read them from.

The run's runner stopped after those 28 runs (at about 09:10 UTC, with the session that had
started it); it was resumed for boot-2ch alone with ``make coverage COV_CFGS=boot COV_RESUME=1
JOBS=2 TEST_TIMEOUT=7200`` (niced, beside the CI run), which kept the 28 finished runs and ran
the other 133. boot-2ch, all 161 tests (every one passed except the known failures of that
tree: the six XOR tests that reach a rebuild read), verdict passed: 99.2% of lines (7,067 of
7,127) and 98.4% of branches (3,511 of 3,568) in total, 10 exclusions (95 points, 218 lines);
per unit (lines, branches): ``rtl/axi`` 100.0%, 100.0%; ``rtl/bch`` 98.8%, 96.6%;
``rtl/buf/bnf_buf`` 100.0%, 100.0%; ``rtl/buf/bnf_dma`` 99.5%, 99.6%; ``rtl/chseq`` 98.0%,
98.2%; ``rtl/common`` 100.0%, 100.0%; ``rtl/ldpc/bnf_ldpc_bf`` 100.0%, 99.2%;
``rtl/ldpc/bnf_ldpc_enc`` 100.0%, 100.0%; ``rtl/ldpc/bnf_ldpc_ms`` 99.3%, 98.4%;
``rtl/ldpc/bnf_ldpc_soft`` 100.0%, 100.0%; ``rtl/ldpc/shared`` 100.0%, 98.2%; ``rtl/phy``
100.0%, 100.0%; ``rtl/qm`` 99.7%, 96.2%; ``rtl/rcv`` 100.0%, 98.8%; ``rtl/regs`` 98.3%, 98.2%;
``rtl/rlt`` 100.0%, 97.1%; ``rtl/sched`` 99.7%, 99.3%; ``rtl/top`` 100.0%, 100.0%; ``rtl/xor``
95.3%, 92.2%. ``verilator_coverage``'s own summary, per instance, no exclusion: lines 77.9%
(5,360 of 6,885), branches 93.2% (7,566 of 8,122). Covergroups: 246 of 282 bins hit, 17
ignored, 36 not hit: 23 ``cg_desc`` opcode-by-ring bins, ``cg_cmd_die`` status with a chain
open and resume on an idle die, ``cg_tier_code`` soft min-sum with code 1, seven ``cg_dec``
tier-by-iteration bins (bit-flip many, hard min-sum one, retry none, one and few, soft min-sum
one, few and some) and the two ``cg_susp_rd`` re-reads before a first read (erase, program).
The stimulus of ``ring_matrix`` and ``tier_code`` (below) hits the 23 ``cg_desc`` bins, status
with a chain open and code 1 at every tier in runs of their own; it is not in this complete run,
whose tree predates it. The units changed or added after that tree (the XOR rebuild engine, the
BCH read path, the sweep) have no figure. Enterprise-8ch was not run: about 17,500 s of test
runs without coverage, beyond the machine time left beside the CI run.

Figures of the run before the complete run (boot-2ch, partial; enterprise-8ch not run).
Command: ``make JOBS=2 TEST_TIMEOUT=7200 coverage COV_CFGS=boot``, stopped and resumed with
``COV_RESUME=1`` (``COV_UNIT_FIRST=1``, then ``COV_SHORT_FIRST=1``), read by ``make
coverage-report COV_CFGS=boot``. On the shared machine
each coverage simulation got about a quarter to a third of a core, so the run did not finish in
the time available and was stopped: 110 of the 140 boot-2ch tests of ``make test`` ran (all 85
unit test runs and 25 of the 55 top-level runs), every one that finished passed. Of the
top-level runs, ``suspend_mix`` and 19 short runs finished (``abort`` part 0, ``axi_errors``,
``basic_cmds``, ``busy_timeout``, ``busy_timeout_window``, ``cache_close_timeout``,
``cache_read``, ``cache_read_timeout``, ``cq_full``, ``ctab_reject`` part 0,
``die_interleave``, ``die_susp_regs`` part 1, ``fetch_err``, ``host_err``, ``invalid_desc``,
``irq_coalesce``, ``mixed_random``, ``multiplane_erase``, ``multiplane_read`` part 0);
``recovery_tiers`` was stopped by the 3,600 s time limit of ``make test`` (after 20 minutes of
CPU); ``program_throughput``, ``suspend_read``, ``onfi_cmds`` and ``multiplane_read`` part 1 were
stopped unfinished when the run was restarted or stopped; the other 30 top-level runs did not start (the report lists them). The
verdict of that report is therefore FAILED (incomplete), whatever the figures. Figures, with
the ten exclusions (95 points, 218 lines):

.. list-table::
   :header-rows: 1

   * - unit
     - lines covered
     - branches covered
   * - ``rtl/axi``
     - 45 of 45 (100.0%)
     - 25 of 25 (100.0%)
   * - ``rtl/bch``
     - 335 of 339 (98.8%)
     - 169 of 175 (96.6%)
   * - ``rtl/buf/bnf_buf``
     - 189 of 189 (100.0%)
     - 77 of 77 (100.0%)
   * - ``rtl/buf/bnf_dma``
     - 442 of 445 (99.3%)
     - 221 of 222 (99.5%)
   * - ``rtl/chseq``
     - 1,239 of 1,276 (97.1%)
     - 603 of 619 (97.4%)
   * - ``rtl/common``
     - 275 of 275 (100.0%)
     - 110 of 110 (100.0%)
   * - ``rtl/ldpc/bnf_ldpc_bf``
     - 395 of 395 (100.0%)
     - 242 of 244 (99.2%)
   * - ``rtl/ldpc/bnf_ldpc_enc``
     - 119 of 119 (100.0%)
     - 76 of 76 (100.0%)
   * - ``rtl/ldpc/bnf_ldpc_ms``
     - 589 of 593 (99.3%)
     - 360 of 367 (98.1%)
   * - ``rtl/ldpc/bnf_ldpc_soft``
     - 98 of 98 (100.0%)
     - 43 of 43 (100.0%)
   * - ``rtl/ldpc/shared``
     - 93 of 93 (100.0%)
     - 55 of 56 (98.2%)
   * - ``rtl/phy``
     - 228 of 230 (99.1%)
     - 122 of 123 (99.2%)
   * - ``rtl/qm``
     - 646 of 649 (99.5%)
     - 290 of 302 (96.0%)
   * - ``rtl/rcv``
     - 369 of 371 (99.5%)
     - 154 of 157 (98.1%)
   * - ``rtl/regs``
     - 530 of 544 (97.4%)
     - 243 of 249 (97.6%)
   * - ``rtl/rlt``
     - 109 of 109 (100.0%)
     - 68 of 70 (97.1%)
   * - ``rtl/sched``
     - 742 of 743 (99.9%)
     - 357 of 358 (99.7%)
   * - ``rtl/top``
     - 6 of 6 (100.0%)
     - none
   * - total
     - 6,449 of 6,519 (98.9%)
     - 3,215 of 3,273 (98.2%)

Every unit is above 90% of lines and of branches. ``verilator_coverage``'s own summary of the
same RTL points, per instance and per testbench, no exclusion: line points 77.8% (4,795 of
6,161), branch points 93.3% (6,647 of 7,126). The largest uncovered areas are a few lines each
(``$(BUILD)/cov/uncovered_boot.txt`` lists every one); none was read for an exclusion, since no
unit is under 90% and most lie in paths of the tests that did not run.

Covergroups of the 20 finished top-level runs: 199 of 282 bins hit, 17 ignored and none of them
hit. Bins not hit (83), by the tests that target them:

- Tests not run in this run: ``cg_log`` (all 5: ``error_log``); ``cg_abort`` stage ``reread``
  (``abort`` part 1); ``cg_mp`` program and read with one plane failed (``multiplane_program``,
  ``multiplane_read`` part 1); ``cg_cache_to`` empty cache register and array still reading
  (``cache_read_timeout_array``); ``cg_cpl`` ``int_data_err``, ``prog_fail``, ``uncorr``
  (``wcrc_err``, ``pe_fail``, ``crc_miscorrect``); ``cg_rcv`` six outcomes, ``cg_ladder``
  seven steps and ``corrected``, ``cg_soft_llr`` entries 1 and 6, ``cg_dec`` tier ``retry``
  and nine tier-by-iteration bins, ``cg_tier_code`` tier ``retry`` (``recovery_tiers``,
  stopped by the time limit; ``crc_miscorrect``, ``reread_erase``, ``suspend_soft``);
  ``cg_susp`` erase with re-read and soft read, program ended by count and die reset while
  suspended, ``cg_susp_rd`` four erase and program re-read bins (``reread_erase``,
  ``suspend_soft``, ``suspend_read``, ``suspend_bound``); ``cg_cmd_die`` resume and suspend on
  an idle die (a suspend that crossed its operation's completion: ``suspend_cross``).
- No test aimed at them in that run (the stimulus is written now: ``ring_matrix`` and
  ``tier_code``, below): 23 of the 36 ``cg_desc`` opcode-by-ring bins (erase on rings 0 to 2,
  program on rings 0 and 3, read on rings 1 and 3, reset, read ID, read status and features on
  rings 0 to 2, an unknown opcode on ring 1); code 1 in ``cg_tier_code`` (the recovery-ladder
  tests read code 0 only); ``cg_cmd_die`` status while busy and with a chain open.

The run before that one (the tree before the outer BCH and read-level tracking units' tests,
48 of 49 top-level runs) hit 188 of the 222 bins of the groups then declared.

Stimulus for the bins that no test aimed at (two top-level tests, both configurations; section
"Top-level tests"):

- ``ring_matrix``: the Queue manager page ("Tag allocation and decode") and the Interfaces page
  ("Descriptor") validate a descriptor without regard to its ring, so every opcode is accepted
  on every ring and an unknown opcode is refused with INVALID on every ring; the test submits each of the
  eight opcodes on each of the four rings (the model predicts each completion, the test also
  requires OK for each valid command and INVALID for each unknown opcode), then, with status
  polling on, a program, an erase and a cache-read chain on die 0, and requires 78h polls of
  die 0 while an array operation ran and while the chain was open (read from the die model's
  state at each 78h). No bin of ``cg_desc`` or ``cg_cmd_die`` needed an ``ignore_bins``: the
  sweep opcode 09h, which the Read-level tracking page accepts on the erase/maintenance ring
  only, is not decoded yet (the queue manager refuses it as unknown) and counts in the
  ``unknown`` bin.
- ``tier_code``: the four tiers (bit-flip, hard min-sum, ladder step 1, soft decoding after a
  two-step ladder) with each resident code other than code 0, one page per tier and code.

Run with coverage at boot-2ch: ``make coverage JOBS=2 COV_CFGS=boot COV_ONLY='top-ring_matrix-*
top-tier_code-*'`` (both pass; 1,131 s and 1,407 s of wall time on the loaded machine; run
without coverage, ``make JOBS=2 test-top-ring_matrix-boot`` takes 36 s of CPU and
``test-top-tier_code-boot`` 51 s). Their merged covergroups: ``cg_desc`` 49 of 49 (all 36
opcode-by-ring bins); ``cg_cmd_die`` status with a chain open (3 hits) and status while busy
(67 hits); ``cg_tier_code`` code 1 at every tier (bit-flip, hard min-sum, retry, soft min-sum,
one hit each), 5 of its 8 bins with code 0's bit-flip bin from the reads of ``ring_matrix``
(code 0's other tiers come from ``recovery_tiers``). The two tests alone give 88.5% of the
boot-2ch lines and 85.5% of its branches (6,010 of 6,789 and 2,888 of 3,376). At
enterprise-8ch the two tests ran without code coverage (``make JOBS=2
test-top-ring_matrix-enterprise`` and ``test-top-tier_code-enterprise``, both pass; the
enterprise-8ch coverage model was stopped while it compiled, to leave the cores to the complete
run); the test model is built with ``--coverage-user``, so their covergroup databases were
merged (``verilator_coverage -write``) and read with ``dv/coverage/cov_report.py``: ``cg_desc``
49 of 49, ``cg_cmd_die`` status with a chain open (3) and while busy (67), ``cg_tier_code``
codes 1, 2 and 3 at each of the four tiers (one hit each), 13 of its 16 bins with code 0's
bit-flip bin. Their line and branch coverage at enterprise-8ch was not measured.

Top-level tests
---------------

One testbench binary per configuration; ``+TEST=<name> +SEED=<n>`` selects the test.
``make test-top-<name>-<cfg>`` runs one (``<cfg>`` is ``enterprise`` or ``boot``). Array
times are short (tR 400 to 600 PHY cycles) except where a figure needs tR = 5,000.

Parts. Six long tests are sequences of independent phases, and ``make test`` runs each as two
parts in parallel (``multiplane_program`` as three), each part a test of its own
(``top-<name>-p<k>-<cfg>``, the binary with ``+PART=<k>``): a part makes the test's whole set-up
(reset, initialization, the pages its phases read) on the same seed and then runs only its
phases, each with all of its checks, followed by the end-of-test checks (every command
completed, scoreboard clean, every buffer slot free). A part fails when any of its phases
fails. Without ``+PART`` the binary runs every phase in order, as one test; ``make
test-top-<name>-<cfg>`` runs all parts of a split test.

.. list-table::
   :header-rows: 1

   * - test
     - part 0
     - part 1
     - part 2
   * - ``multiplane_program``
     - the plane pairs behind a blocker on the dies at chip enables 0 to ``DIES_PER_CH`` / 2 - 1
       of every channel, their read-back; at least one multi-plane program on each of these
       dies and at least half of their pairs
     - the two plane failures (plane 1, then plane 0), then the two write-path CRC mismatches
       (plane two, then plane one)
     - the same as part 0 on the other dies of every channel
   * - ``multiplane_read``
     - the plane pairs of reads behind a blocker on every die
     - the pair whose plane-1 page needs ladder step 0 (the blocker's page programmed first)
     -
   * - ``ctab_reject``
     - bad images 1 and 2 with their traffic
     - bad image 3, then the traffic on every code; each part requires min-sum decodes of
       every code it carried traffic on
     -
   * - ``abort``
     - aborts in the scheduler, in the ring, in data-out (twice) and in staging
     - the abort with the re-read queued, then ``NUM_TAGS`` reads; each part checks the host
       writes and the error-log records of its own aborts
     -
   * - ``suspend_cross``
     - points 0 to 4 of the sweep, the read-back of their programs
     - points 5 to 9, the read-back of their programs
     -
   * - ``die_susp_regs``
     - steps (1) to (3): held suspends with DIE_STATE, several dies at once, the counter clear
     - step (4): the suspends that cross the operation's end; each part reads back its
       programs, part 0 requires held suspends and part 1 crossed ones
     -

Order of the commands in the multi-plane tests. Where a phase works on many dies, it gives
them their commands in channel-first order (die 0 of every channel, then die 1, and so on;
the dies of one channel are the chip enables of that channel): the DMA stages programs in
submission order, so in die index order the first channel's dies would hold the write slots
and tags, and the channels would work one after another instead of all at once. Each die's
own commands, and so every check, are the same in either order.

Runs of the parts on their fixed seeds, from random initial state with assertions on (the RTL
and testbench of 19 December 2026, on a heavily loaded machine): all thirteen pass at each
configuration, with these core cycles (enterprise-8ch; boot-2ch). ``multiplane_program``: part
0 714,743 and part 2 714,743 (32 of 32 pairs multi-plane in each; 144 completions, 512 sectors
and 80 pages checked in each), part 1 238,271 (both plane failures); 448,412, 448,412 (8 of 8
pairs each) and 176,472. Before the split and the channel-first order, part 0 alone took
2,745,308 and 909,373 cycles with the same 288 and 68 completions. ``multiplane_read``: 216,935
(192 completions) and 102,153; 193,832 and 265,906 (before its programs ran on all dies at
once and its reads in groups that fit the tags: 2,112,983 and 354,280 for part 0).
``ctab_reject``: 322,309 and 272,653;
287,566 and 346,554. ``abort``: 270,038 and 446,512 (64 tags used); 272,283 and 431,047.
``suspend_cross``: 270,292 and 269,687; 373,653 and 357,936. ``die_susp_regs``: 386,993 and
150,793; 432,825 and 156,826. Four of the enterprise-8ch parts (``abort`` part 0,
``suspend_cross`` parts 0 and 1, ``die_susp_regs`` part 1) were run by hand with the same
binary and arguments as their make targets, the ``multiplane_program`` and ``multiplane_read``
parts through their make targets (``make test-top-<name>-p<k>-<cfg>``), the others through
``make test``'s harness.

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
   * - ``mixed_random_clk_per_ch`` (3)
     - ``mixed_random`` with one PHY clock per channel (``+PHY_CLK_PER_CH``, section
       "Environment"): the same traffic and checks with the eight channels' PHY clocks
       asynchronous to each other (each its own phase and frequency offset), the crossing
       stimulus that the other runs, on two shared PHY clocks, do not give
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
   * - ``recovery_tiers`` (31)
     - a full-length retry ladder (8 steps; offset sets -3, +3, -9, +9, -15, +15, -21, +21,
       distinct values in the other feature bytes), reliability-mode read errors, two codewords
       per page, the codec's reset settings; one page per case, its read-offset
       optimum and cell noise picked from a short candidate list by asking the model which
       outcome each gives: bit-flip (tier 0), hard min-sum (tier 1), each ladder step k = 0 .. 7
       with the page optimum at RETRY_SET[k] (tier 2, k + 1 steps), soft decoding where every
       offset set fails hard decoding (tier 3), uncorrectable after soft decoding (UNCORR);
       the reads run together across the dies with the per-codeword checks; then two reads on
       dies that went through the ladder, which must read at the default offset again; the
       UNCORR command's error-log record; then, with a one-step ladder, one more soft decode
       with the three reads in another order (``SOFT_SET`` lower, centre, higher) and
       ``SOFT_LLR`` permuted to match;
       the decode counters ``DEC_TIER``, ``DEC_UNCORR`` and ``DIE_ERR``; prints one
       ``MEASURE`` line per case
   * - ``crc_miscorrect`` (32)
     - the die model adds a valid non-zero codeword (random information bits encoded by the
       codec model) to the cells of codeword 0 of a page: zero syndrome, wrong CRC. Cases, each
       with the model-picked optimum and noise: clean (tier 0, no iteration; read with the
       page's intact codeword 1: failed-codeword mask 01h), a few errors that bit-flip
       corrects, errors that only hard min-sum corrects, only ladder step 2, only soft
       decoding; each must complete UNCORR with the CRC flag, never OK, with the wrong data in
       host memory as the model predicts and the CRC-mismatch bit in its error-log record;
       the decode counters
   * - ``bch_write`` (51)
     - the outer BCH code's strength field and write path (the Outer BCH code page, "Code-table
       field" and "Write path"): a header word 2 with ``bch_t = T_MAX + 1`` is refused with
       PSLVERR and ERR_STATUS[9], so is the next header word 0 of that code, which stays loaded;
       then the configuration's BCH-enabled code is loaded into the last code slot and one page
       of it and one page of code 0 are programmed together on two dies (sectors of both kinds
       staged back to back) and read back with 8 bit errors per codeword; the scoreboard checks
       both pages against the model's image (BCH parity from the outer BCH model) and every
       sector
   * - ``bch_floor`` (58)
     - the outer BCH code's read path at the error floor (the Outer BCH code page, "Recovery
       with BCH"): two pages of the BCH-enabled code, exactly N bit errors per codeword at
       every read offset, bit-flip limit 2 passes, min-sum limit 3 iterations, no retry step;
       N chosen by the model's probes (the count among 40, 48, 56, 64 that leaves the most
       codewords with 1 to ``t`` residual errors), then N + 8; each page read with
       ``BCH_CTRL.en`` clear, then set, against the model (which runs the BCH step with the
       outer BCH model when the bit is set); with BCH on every codeword that a checked decoder
       result left with 1 to ``t`` residual errors must complete good with its programmed data,
       and at least a quarter of the codewords must be such; ``BCH_CTRL`` reset value and
       read-back, the engine counters unchanged with BCH off, PERF_CTRL's clear, the four
       counters against the model; ``MEASURE`` lines with the uncorrectable codewords with BCH
       off and on and the codewords at 1 to ``t`` residual errors
   * - ``bch_miscorrect`` (59)
     - crafted LDPC codewords of the BCH-enabled code added to four codewords of a page read
       without read errors (one retry step): a BCH codeword plus ``t`` flipped bits (the engine
       corrects to another BCH codeword, the CRC-32 does not match), a BCH codeword (zero BCH
       syndromes, CRC mismatch), a BCH codeword plus ``t + 2`` flipped bits, random bits
       without BCH parity; each must complete UNCORR, never good, the four untouched codewords
       good; completion word 1 ``[15]`` and ``[13]``, error-log bits 85 and 87, the four BCH
       counters against the model
   * - ``bch_read_smoke`` (52)
     - the outer BCH read path (the Outer BCH code page, "Read path", "Recovery with BCH",
       "Registers"): BCH_CTRL reads its reset value 1 and the counters 0; a page of the
       BCH-enabled code and one of code 0 are read with 8 errors per codeword (bit-flip
       decodes, zero syndromes: counters stay 0); the BCH page again with 600 errors per
       codeword at the default offset only (both hard decoders fail, min-sum stops at its limit
       and writes back, nonzero syndromes, the correction engine fails, the first retry step
       decodes the clean re-read): BCH_SYN_NZ and BCH_FAIL one per codeword, BCH_CORR and
       BCH_BITS 0, BCH_STATUS an empty queue; the same read with BCH_CTRL.en clear changes no
       counter; PERF_CTRL's clear zeroes them. The scoreboard checks every completion, decode
       and sector against the model (with its BCH step; no codeword is corrected by BCH here)
   * - ``reread_erase`` (49)
     - the ladder of ``recovery_tiers``; two pages, each on its own die and block, with the
       model-picked optimum and noise of ladder step 0 (the first read fails bit-flip and hard
       min-sum decoding, the re-read at offset set 0 succeeds), so each read's codeword is
       re-read after the read's done (page "Die scheduler", "Reads in recovery"). First page:
       the read and at once an erase of its block (queued behind the read). Second page: the
       read alone; once its array read is in the die's log and ``DIE_STATE`` shows the die's
       sequencer idle (the read's done is out), the erase of its block, before the re-read.
       Each read must complete OK with the programmed data (per-codeword checks on), the
       prediction must be ladder step 0, the erase must complete OK, and the die's log must hold
       the read and its re-read of the page, both before the erase started; prints one
       ``MEASURE`` line per case
   * - ``progress_lane`` (49)
     - a first read that does not fit and the re-reads of its channel (Buffer manager, "Progress
       reserve and freedom from deadlock"): the recovery ladder of ``recovery_tiers`` with
       iteration limits of 4 for both decoders (the model has the same); pages of ``n``
       codewords (2 at boot-2ch, 8 at enterprise-8ch) of die 1 whose every codeword the model
       predicts to fail both hard decoders at the default offset and to be corrected by the
       retry ladder (optimum at ladder step 1), as many as leave fewer than ``n + 3`` slots free
       (six at boot-2ch: 12 of 16 slots; 15 at enterprise-8ch: 120 of 128), read behind a
       clean lead read of die 1 and with AGE_LIMIT at its largest: the re-reads that the ladder
       queues go to the front of the die's queue and before its first reads, except while a
       cache-read chain is open, which passes them while none of them is aged (page "Die
       scheduler", R8, C2, C4), so the lead read keeps the die busy while the pages' reads are
       queued, they go as one chain, and the pages of enterprise-8ch take longer than the reset
       limit; once their reads hold their slots
       (``POOL.sts_pool_free`` read until it shows them all taken, for at most 1,000,000 core
       cycles; the test fails if a first read of ``n`` slots would still fit), AGE_LIMIT back
       at its reset value, a clean read of ``n`` codewords of die 0 on the same channel. The
       re-reads of die 1 are the only way to free slots, so every command must complete (the
       first read within ``MAX_CYCLES``, default 2,500,000), with its data, its codewords'
       decode history and the decode counters checked; prints the time the reads of die 1 took
       to fill the pool, the first read's time from submission to completion and one
       ``MEASURE`` line per page
   * - ``progress_same_die`` (49)
     - the case of ``progress_lane`` with the first read on die 1 itself, the die whose codewords
       wait in recovery (page "Die scheduler", "Reads in recovery", R8). The first read is
       submitted right behind the pages' reads, so it is the last read of their cache-read chain
       (C2, C4) and its array read follows the last page's, when the pool is full and no re-read of
       die 1 has run (submitted once the pool is full, it would be queued behind those re-reads,
       which go first, and get the die only once they had freed slots). Die 1 is busy with the
       first read while its reservation is refused, so the re-reads of die 1 can run only if the
       first read gives its die back (requeue report) and repeats its array read later. Every
       command must complete, with the checks of ``progress_lane``; the scoreboard accepts repeats
       of the first read's own array read (and only of it), the test fails if its page was read
       fewer than twice (no requeue: the case was not built), and ``progress_lane`` in turn
       requires exactly one array read of its first read's page (die 0 has no re-read to give way
       to); prints the number of array reads
   * - ``ctab_reject`` (41)
     - three code images that the min-sum decoder's code-table copy must reject (page "Layered
       min-sum decoder", "Code-table checks"), each made from the last code's image in the
       test cases: a layer's valid entry given the block column of an earlier valid entry of
       its layer and lane, header word 2 with four pairs per iteration, a block column at
       ``BC_MAX``; each loaded through CTAB_SEL and CTAB_DATA into the last code, which carries
       no other traffic: CTAB_STATUS must show that code rejected and not loaded, no other
       code rejected, every other code loaded, none busy; a program and a read on each other
       code; the good image loaded
       again: the reject flag clear; then a program and a read on every code. Bit-flip
       iteration limit 1 and 24 errors in every codeword region, so the min-sum decoder
       corrects codewords of every code (counted from the model's predictions); per-codeword
       checks on
   * - ``ctab_window`` (49)
     - a code-table header write between the combiner's and the min-sum decoder's acceptance of
       a pair (page "Soft-read combiner", "Pair record"): the ladder of ``recovery_tiers``;
       pages of code 0 on every die but one (six at most) whose first codeword the model puts
       at ladder step 1, so their failing hard min-sum decodes keep both decoder contexts busy;
       once a min-sum job waits for the decoder, a one-codeword read of the last code, set the
       same way. When its bit-flip job is accepted, firmware writes that code's header word 0
       with ``n_b = 0`` (retried while PSLVERR answers), so its hard min-sum pair finds the code
       never loaded; when the combiner has taken the pair and the decoder has not, the code's
       real header word 0 (accepted). The order of the two writes and the two acceptances is
       checked (the test fails when it loses the window). The model's prediction of that one
       decode becomes the specified ``ok = 0``, ``iter = 0``; every command, sector and
       codeword (decoder runs, re-reads, report) is checked against the prediction, then the
       error log and the decode counters; prints a ``MEASURE`` line for the window read
   * - ``read_level_track`` (52)
     - read-level tracking (the Read-level tracking page, "Verification"): four dies, each with
       a block group of its own drift (-3, -2, +2, -1 offset steps, die model ``set_drift``)
       and one page of two codewords, read whole with no tracked offset, then again with each
       group's entry set through RLT_TRK to the model's optimum; every array read's offset and
       feature bytes against the model, no read-offset set features in the first round and one
       per die in the second; prints the tier-0 bit-flip share of both rounds as ``MEASURE``
       lines and fails unless it rises; RLT_CLEAR empties the entries; every ``ph_cw`` ones
       count against the model's; the decode counters
   * - ``read_level_retry`` (51)
     - read-level tracking: a group tracked at entry 4 whose model-picked drift needs the
       ladder, which now reads at the neighbouring sweep-list entries; with ``retry_update`` the
       entry read back is the decoding step's entry as the model predicts, and the next read of
       the group starts there; a second group through the ladder with ``retry_update`` clear
       keeps its entry; ones counts against the model; min-sum iteration limit 10
   * - ``read_level_sweep`` (53)
     - the read-level sweep (the Read-level tracking page, "Sweep command", "Valley search"):
       five block groups (dies 0 to 3 and a second group of die 0) with drifts of -3, +2, -2.5,
       -1 and +2.5 offset steps, one page of two codewords each, read whole with no tracked
       offset; then one sweep per group (apply, result area) at the eight sets of the sweep
       list: completion status and word 1, the 32-byte result area (written once, before the
       completion entry) against the reference model's ones counts and valley, the sweep's
       array reads (each set's set features before its read), the entry read back through
       RLT_TRK; the tracked offset must lie within one step of the offset with the fewest raw
       errors that the die model's cells give for the page (independent of the valley search);
       the pages read again at the tracked offsets; prints the tier-0 bit-flip share of both
       rounds as ``MEASURE`` lines and fails unless it rises. Then a sweep without apply over
       five sets whose last is the all-zero default (tie rule high): the entry keeps its value,
       and the next read of an untracked group of the die still sends its set features (the
       die's set is unknown after a sweep); a sweep of one set (none, nothing applied); the
       decode counters count the reads only
   * - ``read_level_sweep_err`` (54)
     - sweeps that fail or wait, in five parts: (0) INVALID for another ring (three), cw_count
       0 and 2, cw_start ``CW_PER_PAGE`` and 7, an unloaded code, a code index not below
       ``NUM_CODES`` (boot-2ch), a result address 16 past a 32-byte boundary or above
       ``AXI_AW``, nonzero reserved fields (word 3, words 6-7, word 2 [23:16], word 8 XOR mode
       and count), with no bus cycle on any die, no result area written and the entry kept,
       then a valid sweep; (1) abort once the first array read is on the die (ABORTED once,
       fewer array reads than sets, nothing applied, no result area) and abort while queued
       behind a long erase (no array read), then a sweep of the same codeword as the model
       says; (2) a sweep to a die taken offline by a read stuck on every attempt: DIE_OFFLINE,
       no bus cycle on the die, nothing applied; after a die reset a sweep completes; (3) a
       sweep submitted while its die holds a program suspended for a read: its first array
       read after the resume and the program's end, one suspend; (4) reset with sweeps (apply,
       result areas), a read and a program in flight: no completion of before the reset
       afterwards, no result-area write after it, every entry empty after re-initialization,
       then sweeps and tracked reads of the same groups as the model says
   * - ``read_level_sweep_smoke`` (53)
     - read-level sweep (the Read-level tracking page, "Sweep command"): one sweep of one
       codeword of one page in a block group drifted by -2 offset steps, eight sets, apply and a
       result area; the counts expected are the reference model's ones counts of the codeword
       at the eight offsets, the valley, word 1 and the 32-byte result area are computed by the
       test from the page's rules and checked, with the eight array reads' offsets and feature
       bytes, the eight reports' counts and the applied entry read back through RLT_TRK; the
       reference model does not predict sweeps, so the test builds the completion's expectation
   * - ``phy_pause`` (27)
     - the PHY of one channel (the last) answers data-out with a read latency of 40 PHY
       cycles, so the bus engine's landing rule pauses its data phases; every channel gets
       programs and page reads (three pages on the slow channel). A monitor per channel counts
       pause reports from the PHY bus alone (a stretch without read strobe between two read
       strobes, no other strobe or chip-enable change in it; one report per 4 PHY cycles at
       most): PHY_PAUSE[c] must equal it on every channel, be nonzero on the slow channel and
       zero elsewhere, and read zero after a PERF_CTRL clear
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
       codewords sit in the decoders while its re-read is queued on a die held by a long erase,
       submitted once the read is on the die (the re-read never runs, ABORTED before the erase
       ends); a completed command is not found. Each completes once, as ``bnf_tlm_abort``
       predicts; no host write after its completion entry; its log record matches the model;
       slots all free when idle; then NUM_TAGS reads held outstanding together use every tag
   * - ``ring_matrix`` (58)
     - every opcode on every ring (the queue manager validates a descriptor without regard to its
       ring: page "Queue manager", "Tag allocation and decode"; page "Interfaces", "Descriptor"): on
       each ring r a program (die r), a read of the page another ring programmed, the erase of a
       third ring's block, then reset, read ID, read status, set features and get features of the
       same address (die r), and an unknown opcode (00h, 0Ah, 7Fh, FFh; 00h again on the host-write
       ring); each valid command must complete with OK and each unknown one with INVALID, besides
       the scoreboard's match of every completion with the model. Then with status polling
       (CH_CTRL.poll_mode 1): a program and an erase on die 0, and a sequential cache-read chain of
       four reads on die 0 behind a blocker read; a monitor of channel 0 records the die model's
       state at each 78h die 0 receives, and the test fails unless 78h came while an array operation
       ran and while the chain was open, and unless the chain opened (``cg_desc``, ``cg_cmd_die``
       status by busy and by chain open)
   * - ``tier_code`` (59)
     - the four recovery tiers with every resident code other than code 0 (code 1 at
       boot-2ch, codes 1 to 3 at enterprise-8ch): the offset sets of ``recovery_tiers`` and
       a two-step ladder (RETRY_STEPS = 2); per code, four pages programmed with that code,
       each page's read-offset optimum and cell noise picked from a candidate list by asking
       the model which outcome each gives: bit-flip, hard min-sum, ladder step 1 (two retry
       steps), soft decoding after both steps; the reads (one codeword each, with the page's
       code) run together across the dies with the per-codeword checks, then the decode
       counters against the predicted tiers (``cg_tier_code``)
   * - ``cq_reset_held`` (61)
     - completion ring of 8 with the tail at 1 to 7 and phase 0; CQ_SIZE 1 holds the entries of
       three reads, a program and an erase that run to their ends; the driver's ring set-up
       (CQ_SIZE 0, CQ_HEAD 0, CQ_BASE, CMPL_COAL, CQ_SIZE 8): CQ_TAIL must read tail 0 phase 1,
       entries 0 to 4 must carry phase 1 (the phase of the tail each is written at, the
       Queue manager page, "Completion writer"), the polling driver must see all five (matched
       with the model), and the ring then wraps on
   * - ``read_behind_staging`` (62)
     - ``NUM_TAGS`` programs to every channel but channel 0 with their host data held 20,000
       cycles (the AXI memory model's per-range latency), then a host read of idle die 0 with
       the host-read ring's reserved tag: its page read must be on the bus within 800 core
       cycles of its descriptor fetch (600 of the suspend figure plus the page read's command
       and address cycles and one descriptor ahead in the intake), its data checked; at boot-2ch
       the reserve leaves fewer program tags than the staging window's 8 jobs, so only the
       bound is checked there
   * - ``xor_rebuild_reserve`` (63)
     - ring 3 reserves all tags but two, ring 0 none; two rebuild reads of one stripe on rings 0
       and 2: both complete REBUILT within 100,000 cycles with their sectors matched with the
       model, XOR_REB_CNT 2, the engine idle and every context free
   * - ``irq_coal_lower`` (64)
     - with five entries counted under coal_count 16, coal_count lowered to 3 and to 5 raises
       ``irq_cmpl`` 1 to 4 cycles after the CMPL_COAL write, 6 does not and the sixth entry
       then does; a time-out lowered from 200 to 20 units after about 1,000 cycles raises it
       within one 16-cycle unit plus 4 cycles of the write; one raised from 40 to 80 before its
       expiry raises it at 16 x 80 cycles after the entry, not at 16 x 40 (every rise printed
       as ``MEASURE irq_coal_lower``)
   * - ``cq_base_offset`` (61)
     - CQ_BASE_LO a 16-byte aligned ring address plus 1 to 15, reads: the entries are written
       at the aligned base (the completion-writer checker must take the base with its low four
       bits ignored), completions matched with the model
   * - ``ctab_unusable`` (62)
     - boot-2ch: a code of Z 32, 9 block rows and 520 information columns (N_b 529, odd), loaded
       in the driver's order; enterprise-8ch: Z 64, 13 block rows, 130 columns (its
       information part is not the sector's). CTAB_STATUS must show it rejected and not loaded,
       a read and a program naming it must complete INVALID at once with nothing on the bus,
       the channel's other commands go on, and a legal code loads as before
   * - ``mp_read_giveback`` (63), boot-2ch only
     - CW_PER_PAGE 4, pairing on; reads of four codewords needing a retry step on every die fill
       the 16 slots with recovery contexts; two background reads of one page on both planes of
       die 0 pair, are refused slots and give the die back (no data-out): the re-read's
       set-features must pass the PHY protocol checker, every read completes with its data. At
       enterprise-8ch the decoders fail die 0's codewords while its page is still on the bus,
       so the pair finds free slots and the case does not arise
   * - ``mp_suspend`` (64)
     - two programs of one page on both planes of a die, and two erases, each pair suspended
       for a read of another block of the die: the read's page read before the pair's per-plane
       78h status must pass the PHY protocol checker, the resume and both planes' statuses
       follow, data and statuses checked
   * - ``age_erase`` (61)
     - one die, pairing, chaining and suspend off, AGE_LIMIT 1: programs with four queued at all
       times and an erase of another block after the sixth; of the programs taken in after the
       erase, at most one may start on the die before it (Die scheduler page, rule 5)
   * - ``age_bg_read`` (62), parts 0 and 1
     - one die, AGE_LIMIT 1, pairing and suspend off: host reads with three queued at all times
       and one background read of another block after the third; of the host reads taken in
       after it, at most one may start before it with chaining off (part 0), at most two with
       chaining on, the host reads on plane 0 and the background read on plane 1 (part 1)
   * - ``suspend_same_block`` (63), parts 0 and 1
     - suspend on, pairing and chaining off: a program of page 2 of block 7 (part 0) or an erase
       of block 7 (part 1) with a long array time; during it a host read of block 7 page 1, then
       one of block 8: the suspend opcode within 600 core cycles of the block-8 read's
       descriptor (from the R beat that completes it), that read served while suspended, the
       block-7 read only after the operation's end; data and statuses checked
   * - ``pair_sequential`` (64), parts 0 and 1
     - one die, pairing on with the default hold: pages 0 to 3 of blocks 40 and 41 submitted
       plane after plane, all queued at once (part 0), and page 0 of four fresh block pairs
       (part 1): every page pair must leave as one multi-plane program (no single-plane program
       on the bus), data checked
   * - ``progress_behind_reads`` (65), boot-2ch only
     - CW_PER_PAGE 4, suspend, pairing and chaining off: on die 0 three host reads of four
       codewords that need a retry step each (12 of the 16 slots in recovery) and two more host
       reads; every read must complete with its data within the cycle watchdog (800,000 core
       cycles; a first read refused its slots gives its die back while a re-read of its die is
       queued anywhere in its queues). The case needs boot-2ch's 16 slots
   * - ``rdfirst_bound`` (66), parts 0 and 1
     - one die, suspend on, pairing and chaining off, AGE_LIMIT 1, SUSP_LIMIT 4 reads: a program
       on the die, then a second program (part 0) or an erase of another block (part 1) taken
       in, then 16 host reads of one codeword of other blocks with three queued at all times;
       the first read suspends the program, which resumes and ends with three reads waiting.
       Every read waiting at that end must start before the waiting operation, and of the
       reads submitted after it at most one (Die scheduler page, rule 5, "Bound", and S9); the
       case itself (suspend, resume, end, reads and operation waiting) is checked from the die
       model's records, data and statuses by the scoreboard, the programmed pages read back;
       a hold without bound ends in the cycle watchdog (1,000,000 core cycles) at the latest

The tests from ``cq_reset_held`` on each failed on the tree before the repairs they check (the
completion phase after a ring reset, the intake's staging back-pressure, the rebuild tags, the
coalescing settings, the two checkers, the code-table rule, aging, the read of a busy block, the
pairing walk and the give-back condition), with the test's own message or, for
``progress_behind_reads`` and ``xor_rebuild_reserve``, the cycle watchdog; ``read_behind_staging``
at boot-2ch and ``pair_sequential`` part 1 passed there too, as they should.
``rdfirst_bound`` passes in both parts at both configurations: the reads-first state after a
suspended operation covers only the reads accepted for the die up to the operation's end (Die
scheduler page, S9), so the waiting program or erase starts after those reads and before the
stream's later reads (none of the nine later reads starts before it, bound one).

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
   * - ``mixed_random_clk_per_ch``
     - passes (112 completions, 74 sectors and 60 pages checked, 243,863 core cycles; 338 s of
       CPU on a machine at load average 20 to 23)
     - passes (46 completions, 39 sectors and 17 pages checked, 308,226 core cycles; 60 s of
       CPU, same machine)
   * - ``axi_errors``
     - passes (14 completions, 6 sectors and 4 pages checked; 95 s)
     - passes (14 completions, 6 sectors and 4 pages; 21 s)
   * - ``reset_traffic``
     - passes (77 completions before and after the reset, 30 sectors and 30 pages checked;
       166 to 187 s)
     - passes (28 s)
   * - ``read_latency``
     - passes: ``MEASURE read_latency_core_cycles 351 target <= 1000`` (50 to 77 s)
     - passes: 2,543 core cycles (the requirements set no target at boot-2ch; its bit-flip
       decoder takes one circulant per cycle over 576 block columns and its AXI is 64 bits)
   * - ``recovery_tiers``
     - passes (15 codewords checked against the decode history, every tier and ladder step;
       585,798 core cycles; 7.8 min, 5.0 min of CPU)
     - passes (3,015,220 core cycles, three quarters of the watchdog's 4,000,000; 13 min,
       5.3 min of CPU; the bound is boot-2ch's min-sum decoder at one circulant per cycle,
       which runs more than 50 decodes to its 20-iteration limit)
   * - ``crc_miscorrect``
     - passes (6 codewords checked, 5 commands UNCORR with the CRC flag at tiers 0, 0, 1, 2,
       3; 230,290 core cycles; 4.7 min, 2.1 min of CPU)
     - passes (962,408 core cycles; 5.6 min, 1.7 min of CPU)
   * - ``bch_write``
     - passes (4 completions, 16 sectors and 2 pages checked; 82,386 core cycles; 4.3 min,
       1.9 min of CPU)
     - passes (4 completions, 16 sectors and 2 pages checked, the BCH-enabled page's 8
       parity words among them; 188,140 core cycles; 79 s, 39 s of CPU)
   * - ``bch_floor`` (the CI run of the merged tree, 20 December 2026)
     - passes: 56 errors per codeword, 16 codewords, uncorrectable with BCH off 16, with BCH on
       3; the 13 that LDPC left with 1 to 8 residual errors all returned good; at 64 errors 16
       and 11 (5 of 5 returned good); the four BCH counters equal the model's (18, 13, 5, 62
       after the first phase)
     - passes: 56 errors, 16 off, 4 on, 12 of 12 returned good; at 64 errors 16 and 11 (5 of
       5); counters equal the model's (18, 12, 6, 25 after the first phase)
   * - ``bch_miscorrect`` (the CI run of the merged tree)
     - passes (the four crafted codewords UNCORR as the model predicts, word 1 ``0000a2c1``,
       the untouched four good, the counters equal the model's)
     - passes (BCH_SYN_NZ 7, BCH_CORR 2, BCH_FAIL 5, BCH_BITS 8, equal to the model's)
   * - ``bch_read_smoke`` (the RTL of 20 December 2026)
     - passes (6 completions, 32 sectors checked; after the heavy read BCH_SYN_NZ 8,
       BCH_FAIL 8, BCH_CORR 0, BCH_BITS 0; 233,091 core cycles; 143 s, 113 s of CPU)
     - passes (6 completions, 32 sectors checked; after the heavy read BCH_SYN_NZ 8,
       BCH_FAIL 8, BCH_CORR 0, BCH_BITS 0; 984,493 core cycles; 161 s, 99 s of CPU)
   * - ``reread_erase``
     - passes (2 codewords checked, each corrected at ladder step 0; per case the read and
       its re-read of the page, both before the erase; 93,631 core cycles; 4.7 min, 1.3 min of
       CPU). On the tree before the "Reads in recovery" rule it fails: the first case's read
       completes UNCORR (its re-read decoded the erased page), where OK was predicted
     - passes (259,432 core cycles; 3.3 min, 0.6 min of CPU); fails on the tree before the
       rule as at enterprise-8ch
   * - ``progress_lane`` (the RTL of 22 December 2026)
     - passes (34 completions, 136 sectors and 17 pages checked, 136 codewords against the
       decode history, 120 of them corrected by the ladder; 8 slots free 338,816 core cycles
       after the reads of die 1 were submitted; the first read of die 0 completed 613,728 core
       cycles after its submission, one array read of its page; 2,017,527 core cycles; 876 s)
     - passes (16 completions, 16 sectors and 8 pages checked, 16 codewords against the decode
       history, 12 of them corrected by the ladder; 4 slots free after 38,208 core cycles; the
       first read of die 0 completed 261,680 core cycles after its submission, one array read
       of its page; 447,365 core cycles; 54 s)
   * - ``progress_same_die`` (the RTL of 22 December 2026)
     - passes (34 completions, 136 sectors and 17 pages checked, 136 codewords against the
       decode history; 8 slots free after 338,816 core cycles; the first read of die 1, the
       last read of the chain, completed 1,507,357 core cycles after its submission, its page
       read twice, once more after a requeue; 2,031,732 core cycles; 887 s)
     - passes (16 completions, 16 sectors and 8 pages checked; 4 slots free after 38,208 core
       cycles; the first read of die 1 completed 290,674 core cycles after its submission, its
       page read 19 times, 18 of them repeats after a requeue; 457,474 core cycles; 56 s).
       Fails on the tree before the requeue (section "Top-level tests", below the table)
   * - ``cache_close_timeout``
     - not run (the enterprise-8ch testbench was built before the test's last change)
     - passes (pool free count 16 before the reads and 16 at the end); on the tree before the
       fix it fails: ``14 slots free at the end, 16 before: 2 slots leaked`` (the program's two
       staged slots)
   * - ``error_log``
     - passes (276 completions, 33 records compared field by field, 242 dropped; 252 s)
     - passes (276 completions, 33 records compared, 242 dropped; 60 s)
   * - ``irq_coalesce``
     - passes: count trigger 3 cycles after the entry's response, time-out 20 and 40 at 323 and
       643 cycles (bounds 320 to 324, 640 to 644), clears 1 cycle, ``irq_err`` W1C, mask and
       unmask 2 cycles (37 s)
     - passes, the same figures (9 s)
   * - ``abort``
     - passes (6 aborts found, 2 not found, 64 tags used afterwards; re-read taken 47,235
       cycles after the read, during the erase; ABORT write to completion entry: 98,607 cycles
       behind the predecessor, 20 queued, 7,409 and 1,648 in data-out, 5,839 in staging, 79
       with the re-read queued; 350 s)
     - passes (6 aborts found, 2 not found, 8 tags used afterwards; re-read taken 94,786
       cycles after the read, during the erase; ABORT write to completion entry: 98,651 cycles
       behind the predecessor, 54 queued, 9,482 and 3,707 in data-out, 5,863 in staging, 238
       with the re-read queued; 102 s)
   * - ``ctab_reject``
     - passes (10 CTAB_STATUS reads checked; 26 completions; codewords corrected by min-sum per
       code 31, 29, 31, 8; 7.0 min)
     - passes (10 CTAB_STATUS reads; 10 completions; min-sum codewords 27, 7; 1.3 min)
   * - ``read_level_track`` (RTL of 20 December 2026)
     - passes (16 codewords and 8 array reads checked, 16 ones counts; tier-0 bit-flip share
       6 of 8 before tracking, 8 of 8 with tracked offsets; 123,729 core cycles; 4.3 min, 2.5
       min of CPU)
     - passes (the same counts and shares; 225,407 core cycles; 1.8 min, 0.7 min of CPU)
   * - ``read_level_retry`` (RTL of 20 December 2026)
     - passes (3 codewords and 5 array reads checked, 5 ones counts; group 0 decoded at ladder
       step 0, entry 4 to 3; 108,553 core cycles; 2.8 min, 2.0 min of CPU)
     - passes (the same; 349,640 core cycles; 2.5 min, 1.3 min of CPU)
   * - ``read_level_sweep`` (the CI run of the merged tree)
     - passes: first-tier bit-flip share 5 of 10 before the sweeps, 10 of 10 after; tracked
       offsets -4, +2, -3, -1, +2 against the cells' optima -3, +2, -2, -1, +3 (each within one
       step); result areas, word 1 and the array reads as the model predicts
     - passes: 5 of 10 before, 10 of 10 after; tracked offsets -3, +2, -3, -1, +2 against -3,
       +2, -2, -1, +3
   * - ``read_level_sweep_err`` (the CI run of the merged tree)
     - parts 0 to 4 pass (invalid sweeps, abort, offline die, behind a suspended program,
       reset under traffic); part 3 with the reports of its own read taken as the read's (it
       failed at boot-2ch on the first run of the merged tree, which counted them as unknown
       sweep reports; the test was corrected)
     - parts 0 to 4 pass
   * - ``ring_matrix`` (RTL of 20 December 2026)
     - passes (44 completions: 39 accepted with OK on the four rings, 5 unknown opcodes
       INVALID; 42 sectors and 5 pages checked; 78h polls of die 0: 3 with the chain open, 67
       while busy; 303,368 core cycles; 18 min, 3.7 min of CPU on a machine at load average
       above 20)
     - passes (the same counts; 347,064 core cycles; 4.9 min, 36 s of CPU)
   * - ``tier_code`` (RTL of 20 December 2026)
     - passes (codes 1 to 3 at tiers 0 to 3, 12 codewords checked against the decode
       history, decode counters 3, 3, 3, 3; 294,007 core cycles; 18 min, 3.7 min of CPU, same
       machine)
     - passes (code 1 at tiers 0 to 3, decode counters 1, 1, 1, 1; 476,734 core cycles; 6.7
       min, 51 s of CPU)

The randomizer and the soft reads: the decoders see the die's three read bits XORed with the
page's randomizer bit, so with the reads in the default order (centre, lower, higher) a cell
between two references selects table entry 4 or 5 where the randomizer bit is 0 and entry 3 or
2 where it is 1; entries 1 and 6 are never selected (``recovery_tiers`` hits them only with
the permuted order). The default table gives entries 2 and 3 the least reliable magnitude
(``MS_SOFT_MAG0``), not the weak one (``MS_SOFT_MAG1``) of entries 4 and 5, so half of the
weak bits enter soft decoding at magnitude 1 instead of 2; every soft decode of these tests
still succeeded where the model said it would.

``progress_same_die`` (``progress_lane`` with ``+FIRST_DIE=1``, until this release run by
hand) fails on the tree before the requeue (page "Die scheduler", "Reads in recovery", R8) at
boot-2ch, run on that tree with ``+MAX_CYCLES=1000000``: the first read holds die 1 while it
waits for slots, the re-reads of die 1 wait in the die scheduler behind it, and the first read
has no completion 1,000,000 core cycles after its submission (``first read ... without
completion: the channel waits for ever``; 7 completions, core cycle 1,151,490). With the
requeue it passes at boot-2ch: the first read of die 1 completed 239,232 core cycles after its
submission, its page read 20 times (19 requeues), every codeword's decode history as
predicted; ``progress_lane`` itself is unchanged (its first read of die 0 completed after
260,160 core cycles, one array read of its page). Before the recovery lane, ``progress_lane``
itself (then with the decoders' reset iteration limits, 12 and 20) failed the same way at
boot-2ch: the first read of die 0 held the channel's one allocation port and had not completed
2,500,000 core cycles after its submission; with the lane that version passed, the first read
completing after 635,152.

Run by hand, not part of the suite: the per-codeword checks fail ``crc_miscorrect`` at
boot-2ch, each at the first affected command, when the testbench is built with one of four
faults: the model's read-offset feature bytes off by one bit, its min-sum iteration counts off
by one, its re-read offset sets off by one, or the die model's record of set features left
empty. ``program_read`` at boot-2ch with ``+ERRORS=40`` (40 errors
in every codeword: bit-flip gives up after 12 passes, hard min-sum corrects; word 1 matched the
model bit for bit: most iterations 12, highest tier 1, 328 flips) and with ``+ERRORS=150``
(hard min-sum gives up after 20 iterations, retry step 1 at the next offset set reads clean and
corrects) both pass.

Cover points not hit by these tests: cache reads (31h, 3Fh), multi-plane reads and programs
(32h, 11h, column changes), read status enhanced (78h), stuck busy, and the
failure statuses other than FETCH_ERR, HOST_RD_ERR, HOST_WR_ERR and UNCORR. ``recovery_tiers``
and ``crc_miscorrect`` hit every tier of ``cg_dec`` and ``cg_rcv``, every step of
``cg_ladder`` and every entry of ``cg_soft_llr``. ``mixed_random`` submits the traffic that lets
the scheduler pair programs and chain cache reads; the list above was taken before the
scheduler paired and chained them (page "Die scheduler", "Multi-plane pairing", "Cache-read
chaining") and has not been measured again since; the tests of section "Multi-plane operations
and cache reads" below aim at those points. The environment supports them (die model, PHY checker,
cover points). The directed top-level tests that run on the same environment (time-outs,
program and erase failures, invalid descriptors and others) are listed with their own files
and are not part of this table.

Not yet covered at the top level by this page's tests: abort of a command offered to the
scheduler in the cycle of its broadcast, and the saturation of the program-fail, uncorrectable
and time-out counts (only the erase-fail count is driven to 255). Suspend and resume have their
own section below.

Gate-level run of the synthesized boot-2ch netlist (``make gls``): section "Gate-level run"
below.

Suspend and resume
------------------

The tests of program and erase suspend (requirements, targets and corner cases; page "Die
scheduler", "Extensions"; page "Channel sequencer", "Suspend and resume"). They run on the
environment above with these parts:

- ``bnf_nand_die`` records every suspend command (with the operation it met), every entry into
  the suspended state, every resume, every program or erase end and every array read (with the
  read offset of those served while suspended), all with their simulation times. The knob
  ``susp_cross_at`` makes a program or erase that is being suspended end that many PHY cycles
  after the suspend command instead, inside the suspend window (the sequencer's tSUSP wait, then
  its status read) or just after it.
- ``bnf_phy_protocol_chk``, per die: at most one suspend command per program or erase (from its
  confirm to the next one or a die reset); no suspend without a program or erase in progress; no
  program or erase set-up (80h, 60h) while a suspend is unresolved or the die is suspended (its
  status byte, returned on ``phy_din``, shows the suspend bit of VENDOR_OPC); a resume only for a
  suspended die, so none after a suspend that crossed the operation's completion. A suspended
  multi-plane program or erase owes its per-plane 78h status reads after its resume (or, when
  the suspend crossed its completion, after that status), not before the reads it serves.
- ``cg_susp``: operation kind (program, erase) crossed with the suspend event: held, crossing
  the completion, resume after the read count, after the time limit, or before either (nothing
  left to serve), a re-read at a non-default offset, a soft read (three offsets of one page) and
  a die reset while suspended.

The tests measure from the AXI read beat that completes a read's descriptor (a monitor of the
read channel in ``bnf_test_suspend_base``) and from the completion entry's write.

.. list-table::
   :header-rows: 1

   * - test (seed)
     - what it does
   * - ``suspend_latency`` (30)
     - a long program, then a long erase, on an otherwise idle die and channel; a host read of
       the die while each runs, AXI memory of fixed 8-cycle latency: prints ``MEASURE
       suspend_latency_program_core_cycles <n> target <= 600`` and the same for the erase, from
       the descriptor's fetch to the suspend command on the PHY bus; above 600 fails at
       enterprise-8ch (boot-2ch prints its figure only). The read is served while suspended, one
       resume, the operation ends once; the programmed page reads back correct
   * - ``suspend_read`` (31)
     - two dies on different channels: reads (host and background rings) during a program,
       during an erase, during a program and an erase on the two dies at once, and with
       SUSP_LIMIT at two reads four reads during a program (two served while suspended, the
       other two array reads after the program's end); per round one suspend, one suspended
       state, one resume, the reads served while suspended, one end of the operation; then a
       read served while a program is suspended sticks busy: its time-out's die reset ends the
       suspended program, which completes once with TIMEOUT and gets no resume, and the retried
       read is correct; every completion checked by the scoreboard and the programmed pages
       read back correct
   * - ``suspend_cross`` (32)
     - ``susp_cross_at`` swept over 0, 60, 150, 250, 330, 399, 420 and 700 PHY cycles
       (alternating programs and erases), then two reads submitted when the operation has 100 or
       40 PHY cycles left (less than the die model's suspend latency): at most one suspend (exactly one at the knob points), never the
       suspended state, no resume, one end and one successful completion of the operation, the
       read correct; the scoreboard fails a lost or duplicated completion
   * - ``suspend_bound`` (33)
     - four dies (two at boot-2ch), programs and erases kept two deep per die, random host and
       background reads, AGE_LIMIT of 16 units so that queued programs and erases pass reads;
       for each read, the programs and erases that ended on its die between its fetch and its
       completion; then reads queued behind a program of their own block (Die scheduler, "Reads
       behind a program or erase of their block"), one die at a time at boot-2ch, on the four
       dies at once at enterprise-8ch: (A) on an idle die a program, a read of its page once
       the program is fetched and an erase of another block once the read is fetched, while
       the program still stages; (B) on a die busy with a long erase, a program of another
       block, then the read's program and the read (its program behind the other in the write
       queue); (C) on an idle die a multi-plane pair of programs, a read of each page, then an
       erase (the programs must leave as one multi-plane program, the die model's count; the
       reads, both released by its done, pair only when the walk of P1 finds them in time, and
       are reported); for these reads the own program counts only when no other program or erase
       was on the die at the fetch (the die model's state, checked against each case's set-up);
       prints ``MEASURE suspend_bound_max_pe_per_read <n> target <= 1`` over all reads and fails
       a read with more than one; the pages programmed by the stream read back correct; pages
       of four codewords at boot-2ch, so that two staged programs fit the write pool
   * - ``suspend_soft`` (34)
     - a one-codeword read whose codeword (cell noise chosen with the reference model's ladder)
       needs the whole retry ladder and then soft decoding, during a long erase of the same die,
       SUSP_LIMIT at its maximum: one suspend; the first read, one re-read per retry step and the
       three soft reads (eight array reads at the retry and soft offsets) and the read-offset
       set-features all while the erase is suspended; then one resume and the erase's one end
       and successful completion; status, decode summary and data checked by the scoreboard
   * - ``die_susp_regs`` (40)
     - the suspend counters and the die state over APB (page "Registers", DIE_SUSP and
       DIE_STATE), default SUSP_LIMIT, two codewords per page, long programs and erases: on each
       of four dies (every die at boot-2ch) a program or an erase and a read of the die, the
       die model's read time long enough that the read served while suspended keeps the die
       busy (no resume, rule S4); then DIE_STATE of that die must read the read in the active
       engine (``[0]``, kind ``OPK_READ``) and the suspended program or erase in the other
       (``[5]``, ``[9:6]``), no resume pending, online, and every other die 0; programs on
       eight dies (four at boot-2ch) at once, two reads each, one held suspend per die;
       DIE_SUSP of every die after each round against the die model's records (``[15:0]``
       suspend commands that brought the die to the suspended state, ``[31:16]`` the others);
       a PERF_CTRL clear zeroes every DIE_SUSP, a held suspend after it counts from zero;
       suspends that cross the operation's end (``susp_cross_at`` 60 and 250 PHY cycles) count
       in ``[31:16]``; every DIE_STATE 0 at the end; the programmed pages read back correct
   * - ``suspend_mix`` (35)
     - the ``cg_susp`` cases the tests above leave to one kind of operation; two dies on
       different channels, pairing and chaining off. (1) SUSP_LIMIT at two reads, a long erase
       and four reads of its die: one suspend, exactly two array reads while suspended, one
       resume, the other two array reads after the erase's end (rules S4, S9), one end and a
       successful completion. (2) SUSP_LIMIT at 255 reads and 40 units of time (2,560 core
       cycles, less than one read served while suspended), a long program and four reads, then
       a long erase and four reads: one suspend, exactly one array read while suspended, one
       resume no earlier than 39 units after the suspend command, the other three array reads
       after the operation's end. (3) A
       long erase of a block holding a page, and a read of its die that sticks busy while the
       erase is suspended: one die reset (while suspended), no resume command, the erase
       completes once with TIMEOUT (page "Channel sequencer", "Suspend and resume", reset while
       suspended), the read is retried and correct; the die stays online: the block is erased
       again with success and another page reads correct. (4) A long program and a
       one-codeword read of its die that needs the whole retry ladder and soft decoding (cell
       noise chosen with the reference model's ladder), SUSP_LIMIT at its maximum: every array
       read of the page (one, a re-read per retry step at its offset, three soft reads) and at
       least one read-offset set-features per step while suspended, one resume, the program's
       one end after it; the programmed pages read back correct. The reference model takes a
       TIMEOUT erase for one whose retries are exhausted and marks its die offline; the test
       clears that mark after the erase's prediction, as the page says the die stays online
   * - ``suspend_read_left`` (67), parts 0, 1 and 2
     - a suspend decided for a read that has left is withdrawn, and a later read still gets the
       operation's one suspend in time (requirements, suspend and its target; page "Die
       scheduler", S1, S2, S5, S10; page "Channel sequencer", "Suspend and resume"). Suspend
       on, chaining off, host memory of one or two cycles' latency without backpressure, array
       time 6,000 PHY cycles (12,000 at boot-2ch), pages of four codewords (two at boot-2ch),
       one die (4; 3 at boot-2ch). The operation: a program (part 0); two programs of one page
       on both planes, pairing on (part 1); an erase, with ``t_wb`` of its channel at 255 PHY
       cycles (part 2). A host read A of another block of the die, fetched once the (first) 80h
       is on the bus (parts 0 and 1) or after D0h (part 2) and aborted (ABORT) 20 core cycles
       after its fetch; each part fails unless the abort was done before the 10h (parts 0 and
       1) or before ``t_wb`` had run out (part 2), that is before the operation's busy wait.
       Then a host read B of a third block 2,000 core cycles after the confirm (10h, D0h).
       Checks: A completes ABORTED and never reaches the die; no suspend command (VENDOR_OPC)
       on the die before B's fetch; the suspend command within 600 core cycles of the R beat
       that completes B's descriptor, printed as ``MEASURE
       suspend_read_left_<program|mp_program|erase>_core_cycles <n> target <= 600`` and failing
       above it at both configurations; one suspend, one suspended state, one resume, B the one
       read served while suspended, the operation's one end after the resume, the pair as one
       multi-plane program; every status as the reference model predicts; DIE_SUSP of the die
       one more held suspend and none more found finished (a withdrawn suspend is not counted,
       page "Registers"); the programmed pages read back correct, the erased block's page gone.
       Not built at the top level: an aborted read heading its queue while the operation is
       already in its array time (S1, the head that is to leave without an operation). The
       read would have to be aborted between its offer on ``qm_cmd_*`` and the insertion's
       update stage (rule 8), but the queue manager finds a tag only once its tag-table write
       is done and broadcasts three cycles after the request, and the scheduler takes the
       command in the cycle it is offered. Measured with the ABORT write timed from the read's
       submission (host memory latency one cycle): at enterprise-8ch the earliest abort that
       found the read was broadcast 21 core cycles after the submission, while the read was
       offered and accepted 18 cycles after it and its entry written 20 cycles after it, before
       the mark; at boot-2ch 27, 24 and 26 cycles. An ABORT write one cycle earlier did not find
       the read

Scheduler unit testbench (``make test-sched_susp``, both configurations): the ordering model
(``dv/model/bnf_sched_model.sv``) checks the suspend rules on top of the page's others: an
``OPK_SUSPEND`` only with ``cfg_susp_en`` for a die busy with a program or erase not suspended
before while a read is queued for it, and within 64 cycles (plus cycles with the channel's
operation register taken) of a read becoming eligible; reads sent only between the suspend and
the resume, one at a time, at most ``cfg_susp_reads``, each the head of its queue, host before
background; a resume only for a held operation, within 64 cycles of the die reaching its read
count or time limit with no read on it (earlier is allowed); none after a crossing; after the
resume no read before the operation's done; each operation's done reported once; once a
suspended operation has ended, no program or erase of its die ages while a read of its read
queues accepted up to that end is still queued (S9; reads accepted in the cycles after the end
may or may not count). The sequencer agent answers ``OPK_SUSPEND`` with ``susp_done`` 0 (the operation held, its time stopped) or 1
(finished in the window, or already finished: the suspend's done then follows the operation's
own), runs the reads served while suspended in a second context, and answers ``OPK_RESUME``
once that context is idle. Tests: ``sched_susp`` (seeds 1, 2: reads, re-reads and long
programs and erases on four dies, every suspend held), ``sched_susp_cross`` (half of the
suspends cross), ``sched_susp_limit`` (a phase at ``cfg_susp_reads`` = 2, a phase at
``cfg_susp_time`` = 1), ``sched_rdfirst`` (S9's reads-first state is bounded: on one die with
``cfg_susp_reads`` = 1 and an age limit of one unit, a long program is suspended by a read and
resumed, three host reads wait for its end while a second program, in a second round an erase,
has aged behind it, and from the program's done a stream of host reads keeps three reads of the
die queued; the three waiting reads must go first, then the aged program or erase, before any
read of the stream).

``sched_susp_left`` (``make test-sched``, seeds 1 and 2, both configurations; the Die scheduler page,
S1 and S2): the sequencer agent models a program's or erase's cycles before its busy wait (its
knobs ``pe_pre_min`` and ``pe_pre_max``, 0 in every other test), acts on a suspend only once the
busy wait has begun, and then withdraws it (done ABORTED, ``susp_done`` 0, no command) when the
die's ``sd_rd_wait``, as the sequencer registers it, is clear. Four rounds on one die: a program
and an erase whose suspend was decided for a read A that is aborted before the busy wait (the
suspend must be withdrawn, no command, resume, read or event must follow); a program and an
erase with two reads aborted in the cycle after their acceptance, the second behind the first
(no suspend at all, S1). In every round a later read B must suspend the operation, be issued
while it is suspended, and the operation must complete once with its own status; exactly one
suspend command and one ``sd_perf_susp`` event per round. ``bnf_sched_susp_chk`` checks that a
withdrawn suspend is not the operation's one suspend and gives no event, that no operation goes
to a die whose suspend's done has not come, and that after a withdrawal the die holds its
operation again and its done goes to that entry. On the tree before the withdrawal (the
scheduler without ``sd_rd_wait``, the test run through an internal tap of the read-waiting
register) both seeds fail at both configurations, the checker flagging the event pulse of the
withdrawn suspend; ``sched_dep`` seed 77 (now in ``make test-sched``) failed at enterprise-8ch
at cycle 16770 (below) and passes with the change.

Status of the suspend tests, run on the fixed seeds above from random initial state with
assertions on, in the CI command's run of the whole suite (``.ci/run`` on a fresh clone, the RTL
of 19 December 2026 with the scheduler's suspend, pairing and chaining; ``suspend_read`` after
its pairing and chaining were turned off, run again by ``make test-top-suspend_read-<cfg>``):

.. list-table::
   :header-rows: 1

   * - test
     - enterprise-8ch
     - boot-2ch
   * - ``suspend_latency``
     - passes: ``MEASURE suspend_latency_program_core_cycles 38 target <= 600``, erase 36
     - passes: 39 core cycles (program), 38 (erase); no target at boot-2ch
   * - ``suspend_read``
     - passes
     - passes
   * - ``suspend_cross``
     - passes
     - passes
   * - ``suspend_bound``
     - passes: ``MEASURE suspend_bound_max_pe_per_read 1 target <= 1``
     - passes: at most one
   * - ``suspend_soft``
     - passes
     - passes
   * - ``die_susp_regs``
     - passes (288 DIE_SUSP and 224 DIE_STATE reads checked; 13 held and 4 crossed suspends;
       119 completions)
     - passes (36 DIE_SUSP and 28 DIE_STATE reads; 9 held, 4 crossed; 47 completions)
   * - ``suspend_mix`` (``make test-top-suspend_mix-<cfg>``, not in that CI run)
     - passes (40 completions, 45 sectors and 19 pages checked; 807,202 core cycles)
     - passes (40 completions, 45 sectors and 19 pages checked; 1,477,494 core cycles)

``suspend_read_left`` (``make test-top-suspend_read_left-p<k>-<cfg>``, seed 67, on the RTL of 22
December 2026, before the withdrawn suspend of the Channel sequencer page and the read-waiting
change of S1 are built): every part fails at both configurations, with ``MEASURE
suspend_read_left_<case>_core_cycles none``. The suspend decided for read A goes to the bus once
the operation's busy wait starts (0.1 to 0.2 us after the 10h of the program and of the
multi-plane program, 1.3 us after the erase's D0h, after tWB), the operation is resumed about
2.4 us later with no read served, and read B, fetched 2,000 core cycles after the confirm, gets
no suspend: its array read follows the operation's end (about 14,000 core cycles after its
fetch at enterprise-8ch, 29,000 at boot-2ch). With the change (this tree; ``make
test-top-suspend_read_left-<cfg>``) every part passes at both configurations: read A's suspend is
withdrawn, no suspend command goes to the bus before B's fetch, and B's suspend comes 37 core
cycles after its fetch for the program and the multi-plane program and 38 for the erase at
enterprise-8ch, 39 for each at boot-2ch (target at most 600).

``suspend_bound`` with the reads behind a program of their own block (the RTL of 20 December
2026): at boot-2ch it passes, ``MEASURE suspend_bound_max_pe_per_read 1 target <= 1``, 32
stream reads and 8 reads of cases A, B and C (no multi-plane read in case C: the two reads
went one at a time, each after the one multi-plane program), 767,259 core cycles
(1,534 us simulated; the extension adds about 840 us), 376 s wall on a loaded machine
(154 s of processor time). On the tree before the change, with this test (which then also required a multi-plane read in
case C, a check since dropped), it fails at boot-2ch
with every one of the 8 reads waiting behind two programs or erases besides its own block's:
in case A the erase that arrived after the read and then the read's program, in case B the
erase on the die, the other block's program ahead in the write queue and the read's program,
in case C the erase and then the multi-plane program. At enterprise-8ch it passes,
``MEASURE suspend_bound_max_pe_per_read 1 target <= 1``, 40 stream reads and 16 reads of cases
A, B and C on the four dies at once (no multi-plane read in case C), 752,807 core cycles
(1,506 us simulated; the extension adds about 770 us), 1,199 s wall on a loaded machine (849 s
of processor time). The extension about doubles the test's run time (estimated from the
simulated time: about 130 s at boot-2ch and 550 s at enterprise-8ch on a quiet core, against
73 s and 269 s); not shortened yet (shorter array times in the dependent-read phase and a
case-B erase sized per configuration would cut most of it). Not run at enterprise-8ch on the
tree before the change. With the change, at boot-2ch: ``reread_erase``, ``suspend_read``,
``suspend_cross`` (parts 0 and 1), ``suspend_latency``, ``die_susp_regs`` (parts 0 and 1),
``progress_same_die``, ``multiplane_program`` (parts 0, 1, 2) and ``suspend_mix`` pass; at
enterprise-8ch ``reread_erase`` passes.

Scheduler unit tests (``make test-sched_susp``): ``sched_susp`` (seeds 1 and 2),
``sched_susp_cross`` and ``sched_susp_limit`` pass in both configurations (boot-2ch seed 2 of
``sched_susp``: 62 suspends, 59 held, 3 crossed, 108 reads while suspended, at most 8 in one
suspend; ``sched_susp_cross``: 26 of 53 suspends crossed; ``sched_susp_limit``: 12 resumes at
the read limit of two, 43 in the time-limit phase).

Cover points of ``cg_susp`` (``make cov-report-top-<cfg>``; the databases of single runs in one
build folder, not of the whole suite): at boot-2ch, the databases of ``suspend_latency``,
``suspend_read``, ``suspend_cross``, ``suspend_bound``, ``suspend_soft``, ``die_susp_regs`` and
``suspend_mix`` (with ``cache_read_timeout`` and ``cache_read_timeout_array``) merged: every
one of the 26 bins hit (16 crosses; erase by time only by ``suspend_mix``). ``suspend_mix``
alone, at boot-2ch: erase by read count (1), erase by time (1), erase with a die reset (1),
program by time (1), program re-read (6) and program soft read (6); at enterprise-8ch the
same. The other suspend tests were not run at enterprise-8ch for this read-out. ``cache_read_timeout_array`` alone hits
every bin of ``cg_cache_to`` at both configurations (cache register empty 1, array reading 1).
``cg_cache_brk`` stays at zero in these runs (it is sampled by ``cache_read``, not run here).

Scheduler unit test ``sched_pair`` (in ``make test-sched``, both configurations): multi-plane
pairing and cache-read chaining with ``cfg_mp_en`` and ``cfg_cache_en`` on. The ordering model
predicts single-plane operations only, so this directed test drives the unit itself with a
sequencer of its own and compares each die's operations, in order, with the list the page's
rules give: a program pair found at window position 2, a same-block successor of the partner
released by the multi-plane done, a pair of programs whose partner has the no-pair flag not
formed, a read pair, a chain FIRST, NEXT, LAST ended by a read with the no-cache flag, an erase
pair of two pages; each command's ``sd_done`` status is its plane's code from the done's data
(plane two failing in the program and erase pairs). Four phases then check the pairing hold
(rule P7) on a program pair of one page queued unstaged, the plane 0 program staged first: with
``cfg_pair_hold`` 1,000 nothing is issued for 60 cycles and the pair leaves within 20 cycles of
the partner's staging; with 100 the head leaves alone between 100 and 120 cycles after its
staging; with 5,000 and the partner aborted (its staging ended by an error report) the head
leaves alone within 20 cycles of the abort and the partner ends ABORTED; with 0 the head leaves
alone within 20 cycles. ``sched_cache`` (both configurations) drives the unit the same way with
chains (page "Die scheduler", C2 to C4 and C8) and checks every operation's cache field and
successor row: a chain of one block, a successor that is not the head's, the other queue's head,
a program behind two reads, three window phases (the successor two places behind the head on its
plane, issued from behind the head, then the chain of the passed reads; a successor behind the
background-read queue's head; with every entry aged, no successor named from behind the aged
entry), two re-reads queued at the front while the chain's first read is on the die (the window
leaves out the one behind the head, so the named successor stays at window position 3 and goes,
as ``CACHE_LAST``, before the re-reads), one re-read queued in front of the other queue's
first-read head, which moves the named successor out of that queue's window (it is still the
chain read, by its entry state, and goes as ``CACHE_LAST`` before the re-read), and a pair whose
issue releases reads behind both entries. The other scheduler unit tests run with ``cfg_mp_en``
and ``cfg_cache_en`` off.

Multi-plane operations and cache reads
--------------------------------------

The tests of multi-plane pairing and cache-read chaining (page "Die scheduler", "Multi-plane
pairing" and "Cache-read chaining"; page "Channel sequencer", "Multi-plane commands" and
"Cache reads") and of the requirements' last target (sequential multi-plane programs, at
least 90% of PHY data cycles busy). A blocker command keeps a die busy while the commands to
pair or chain queue behind it, since the scheduler pairs and chains only what sits in a die's
queue window. The environment parts they use:

- die model: a per-plane program fail of given rows and erase fail of given blocks (78h
  returns the addressed plane's FAIL bit, 70h either plane's), multi-plane erase (60h-D1h,
  60h-D0h), the first plane of a multi-plane command kept through 70h and 78h polls, the
  program or erase's rows kept across the reads served while it is suspended, a cache-read
  fault (the chosen cache command copies its page to the cache register, then holds
  ready/busy low until a reset), counts of multi-plane operations, of each cache-read form
  and of die resets with a chain open, and a log of every page read per plane with its
  multi-plane flag;
- reference model: the same per-plane faults, keyed by die and row (or block);
- ``bnf_phy_protocol_chk``: the multi-plane sequences (after 11h, D1h or 32h only status polls
  and the matching second plane, on the other plane, the same page for programs and reads; each
  plane's 78h status at the end of a multi-plane program or erase, a 78h byte with the die ready
  and the suspend bit clear, before the die's next program, erase or read, with the reads a
  suspend of the operation serves allowed from its suspended status to its resume; no data-out
  of a multi-plane read without a column change to one of its rows, and once its data-out has
  begun both planes' 06h-E0h before the next array command, while a multi-plane read that gives
  its die back ends without data-out and leaves the next command free), the
  cache-read sequences (31h only after a page read or 31h, random 00h-address-31h and 3Fh only
  with the chain open and on its plane, no other array command in an open chain until a 3Fh, a
  reset or an array-ready status; cache-register data-out only after 05h-E0h), tWB after D1h,
  and, in the core clock, that every slot write of a channel's PHY adapter goes to a slot its
  sequencer was granted and that was not freed or granted elsewhere since (the slot reserved
  before the die's data reached it);
- cover points: ``cg_mp`` (program, read, erase, crossed with a plane failure), ``cg_cache``
  (31h first, 31h next, 00h-address-31h, 3Fh), ``cg_cache_brk`` (chain ended by a program, by a
  suspend, by an abort), ``cg_cache_to`` (die reset with a chain open: next page in the cache
  register, array still reading).

.. list-table::
   :header-rows: 1

   * - test (seed)
     - what it does
   * - ``multiplane_program`` (41)
     - per die a blocker program, then plane pairs (same page of blocks 2b and 2b + 1; four
       codewords per page at boot-2ch, whose 12 write slots hold no two eight-codeword pages),
       in two halves of every channel's dies (parts 0 and 2), all dies of a half at once: at
       least one multi-plane program per die and at least half of the pairs of each half;
       every page read back; then a pair whose plane-1 page fails (die model's per-plane knob, and the model's),
       and one whose plane-0 page fails: only that command completes PROG_FAIL, the other page
       is programmed and reads back; then, behind a long erase, a pair whose plane-two program
       has one data bit of its first codeword flipped in the buffer (the backdoor of
       ``wcrc_err``; the model's write-path CRC fault of that row), and one whose plane-one
       program has: one multi-plane operation each, one die reset ending the corrupted page's
       data-in (after plane one's 11h for plane two; instead of 11h for plane one), no 10h,
       both commands of the pair complete INT_DATA_ERR (the model is told of both rows, the
       pair being the test's), neither page holds data, and two error-log records name the
       two commands with INT_DATA_ERR; the pool's free count back at BUF_SLOTS at the end
   * - ``multiplane_read`` (42)
     - the recovery ladder of ``recovery_tiers``, two codewords per page; the three pages of
       every die programmed on all dies at once; per die a blocker read and a plane pair of
       reads, in groups of ``NUM_TAGS`` / 3 dies (all of a group's commands hold a tag at once,
       so both reads of a pair queue behind the blocker): a multi-plane read on every die, data and each codeword's
       decode history checked; then a pair whose plane-1 page only ladder step 0 corrects: the
       pair is read once as a multi-plane read, the failing plane's re-reads are single-plane
       reads, the good plane is not read again
   * - ``multiplane_erase`` (43)
     - per die a blocker erase and two block pairs holding pages: a multi-plane erase on every
       die, blocks erased; then a pair whose plane-0 (then plane-1) block fails: only that
       command completes ERASE_FAIL and its block keeps its page (read back)
   * - ``cache_read`` (44)
     - chains of six two-codeword reads on one plane behind a blocker read: pages of six
       blocks (31h, 00h-address-31h, 3Fh); a chain ended by a program aged at once (AGE_LIMIT 1),
       followed by reads that suspend the program; a chain with two reads aborted while it runs
       (ABORTED, the rest with their data); last, six pages of one block (31h first, 31h next,
       3Fh)
   * - ``cache_read_timeout`` (45)
     - short busy time-outs; a chain of reads of pages in different blocks of one plane; the
       second read's 00h-address-31h stuck after the copy to the cache register (then, on
       another die, the last read's 3Fh): one die reset with the chain open, the stuck read
       read again from its start (00h-30h), each read completed once with its data, and the
       pool's free count back at its start
   * - ``cache_read_timeout_array`` (47)
     - the ``cg_cache_to`` states the test above does not reach: TO_READ_PROG read limit 4; per
       case a blocker read on plane 1 and a chain of three reads of plane 0 (pages in different
       blocks). (1) The die model's page-to-cache copy time is made longer than the time-out
       at the first read's 31h: the time-out comes with the chain open and the cache register
       empty. (2) The array read-ahead that the first read's 31h starts is made longer than the
       time-out: the second read's 00h-address-31h waits for it and times out with the first
       page in the cache register and the array still reading. Each: one die reset, with the
       chain open; the stuck read read again from its start (00h-30h) after the reset, and
       before it no 00h-30h of its row in case 2 (random form) and one in case 1; the reads
       before it not read again; each read completed once with its data; the pool's free count
       back at its start; the time from the stuck command to the reset printed (the window is
       checked by ``busy_timeout_window``)
   * - ``cache_close_timeout`` (50)
     - a program whose close of a chain left open times out (page "Channel sequencer", "Cache
       reads", "Busy wait, polling and time-outs"): on one die a blocker read on plane 1, then
       reads A and B of two blocks of plane 0, so that A opens a chain with B as its successor;
       once A's 31h is on the die, B is aborted, the die model's next cache command is made to
       hold ready/busy low until a reset, and a program P is submitted; RETRY.retry_max 0. P
       finds the chain left open, its 3Fh times out, the die reset ends the stall, and P
       completes with TIMEOUT, never programmed, the die offline. Expected: A OK with its data,
       B ABORTED, P TIMEOUT; one 3Fh and one die reset after A's 31h; the pool's free count
       back at its value before the reads (P's staged slots freed by the sequencer); a die
       reset command brings the die back, and a read then completes
   * - ``program_throughput`` (46)
     - sequential multi-plane programs: full pages of eight codewords per plane (four at
       boot-2ch), die-model program time 50,000 PHY cycles (ten times tR = 5,000), pages in
       order on every die, plane 0 then plane 1 of each page, the queue kept full (64 commands;
       8 at boot-2ch), no AXI backpressure beyond the memory model's latency; the firmware
       settings of a write-only phase (Architecture, "How the targets are met"): page pairs
       striped over the channels first, no tags kept for host reads (SQ0_ARB ``sq_tag_resv``
       0), no read slot minimum (POOL ``pool_read_min`` 0), the pairing hold at its reset
       value; the requirement's figure: ``PHY_WORDS`` summed over all channels over their PHY
       cycles summed, in a window that opens once every die has completed its first two
       programs and closes at the last submission: prints ``MEASURE prog_phy_data_busy_pct
       <figure> target >= 90`` with the lowest channel beside it (information) and fails below
       90% at enterprise-8ch (no target at boot-2ch); fails on a data-phase pause and, at
       enterprise-8ch, when fewer than half of the programs paired (at boot-2ch eight tags over
       four dies leave no pair queued behind a die's program). The breakdown, as MEASURE lines
       (``bnf_prog_gap_mon``): per die, the mean gap from a program's end to its next 80h split
       into status read and done, plane one's staging, plane two's staging, the scheduler's
       issue and the bus grant, and the staging of the next program split into submission to
       DMA job start and job start to staged; per channel, every PHY cycle as data-in, command
       and address, status, timing wait, idle with a die ready for its next data-in (by that
       program's state: not submitted, behind other DMA jobs, no free slot, host reads
       outstanding, encoder busy, staged but not issued, issued), idle with every die in
       program time, other; the DMA's host read rate while a read is in flight and over the
       window; and the PHY bus monitors' classes (``prog_bus_mon_*``)

``read_throughput`` (26) measures the requirement's figure: 4 KiB random reads (two codewords,
random die, page and first codeword on a fixed seed) at queue depth 64, tR 5,000 PHY cycles,
the timing registers at their reset values, four bit errors per codeword; over a steady-state
window that opens at completion 2 x QD (128) and closes at the last submission, with at least
1,024 reads completing inside it (1,240 reads in all), the PHY data cycles summed over the
eight channels divided by their PHY cycles. The PHY bus monitors (``bnf_phy_bus_mon``, one per
channel) classify every PHY cycle of the window from the pins and, for idle cycles, from the
sequencer's and adapter's state (``bnf_bus_probe_if``): data-out, data-in, command and address,
status or poll, each timing wait, SYNC hold, data pause, chip-enable change, and idle with a
page ready (micro-ops on their way, arbitration or grant, closing SYNC, read-path backpressure,
slot reservation, ready/busy detection, a command's SYNC, other) or without (array time,
nothing queued); each class is a ``MEASURE`` line, in percent of the PHY cycles and in cycles
per data transfer. The test fails below 90% aggregate at enterprise-8ch (the lowest channel is
printed as information), with fewer than 1,024 reads in the window, when a channel's
``PHY_WORDS`` count and its monitor's data cycles differ by more than 64, and on a data-phase
pause.

Runs of these tests on their fixed seeds (``make test-top-<name>-<cfg>``, or the built binary
with the same arguments; the RTL of the scheduler's pairing and chaining and the sequencer's
multi-plane and cache-read commands of 19 December 2026):

.. list-table::
   :header-rows: 1

   * - test
     - enterprise-8ch
     - boot-2ch
   * - ``multiplane_program``
     - part 1 passes with both write-path CRC mismatches failing both commands of the pair
       (14 completions, 16 sectors and 4 pages checked; 513,671 core cycles); parts 0 and 2 not
       run on the final RTL. Before: passes (64 of 64 pairs multi-plane, both plane failures; 296 completions, 1,040
       sectors and 164 pages checked; 2,967,399 core cycles); with plane one's slots held to
       plane two's confirm, part 0 passes (64 of 64 pairs multi-plane; 288 completions, 1,024
       sectors and 160 pages checked; 2,779,868 core cycles) and part 1 passes with both plane
       failures and both write-path CRC mismatches (16 completions, 32 sectors and 6 pages
       checked; 625,689 core cycles)
     - part 1 passes with both CRC mismatches failing both commands (14 completions, 8
       sectors and 4 pages checked; run before the status-read change); parts 0 and 2 not run.
       Before: passes (16 of 16 pairs multi-plane with the pairing hold, both plane failures; 76
       completions, 136 sectors and 40 pages checked); with plane one's slots held, part 0
       passes (68 completions, 128 sectors and 36 pages checked; 949,173 core cycles) and
       part 1 passes with both CRC mismatches (16 completions, 16 sectors and 6 pages;
       487,658 core cycles)
   * - ``multiplane_read``
     - not run
     - passes (a multi-plane read on every die; the failing plane: one multi-plane read, two
       single-plane re-reads, the good plane read once)
   * - ``multiplane_erase``
     - passes (64 of 64 pairs multi-plane, both plane failures)
     - passes (8 of 8 pairs multi-plane, both plane failures)
   * - ``cache_read``
     - passes: random chain (31h first 1, 00h-address-31h 4, 3Fh 1), the chain ended by a
       program, the chain with aborted reads, and the sequential chain of one block (31h first
       1, next 4, 3Fh 1)
     - passes, the same four chains (sequential: 31h first 1, next 4, 3Fh 1)
   * - ``cache_read_timeout``
     - passes (as at boot-2ch)
     - passes (both stuck cache commands: one die reset with the chain open each, the stuck read
       read again from its start, pool free count back at its start)
   * - ``cache_read_timeout_array``
     - passes (16 completions; die reset 4,727 core cycles after the stuck cache command with
       the cache register empty, 4,629 with the array reading ahead; read limit 4)
     - passes (16 completions; 4,280 and 5,101 core cycles)
   * - ``program_throughput``
     - passes: ``MEASURE prog_phy_data_busy_pct 93.4 target >= 90`` (all channels summed over
       the steady-state window; lowest channel 93.4), every program paired, 256 pages checked,
       with plane one's slots freed at its data-in and no data segment granted between a
       die's two per-plane status reads (the README gives the breakdown). The same test on
       the RTL before both changes: 89.2 (lowest channel 89.1), a die's status read and done
       12,084 of its 14,035-cycle gap. Earlier runs with the old figure (lowest channel, window
       from the 64-th completion): 89.0 (89.1 in an earlier
       run), average 89.1, every program
       paired (``prog_multiplane_pct 100.0``); 256 pages checked. Before the pairing hold
       (P7) and the write-only settings: 33.9%, no program paired; with the hold alone
       (the settings at reset, dies in index order): 41.0%, every program paired. With
       plane one's slots held to plane two's confirm (Channel sequencer, "Multi-plane
       commands"): 89.2%, average 89.2, every program paired, 256 pages checked
     - passes, no target: 27.7%, every program paired, with plane one's slots freed at its
       data-in (before the status-read change; the gap of a die 7,153 PHY cycles, of which
       3,585 plane one's staging and 3,439 plane two's); earlier: 27.7%, every program paired (before the hold: 16.8%, none
       paired); two dies per channel and 4-codeword pages bound it near 28%. With plane
       one's slots held to plane two's confirm: 15.2%, average 16.2%, 16.7% of the programs
       paired: the 16-slot pool cannot stage the next pair's second program until the
       current pair's 10h, and the pairing hold (16,384 cycles at reset) expires first; one
       run with the firmware's ``pair_hold`` at 65,535 instead: 27.7%, every program paired
   * - ``read_throughput``
     - fails: ``MEASURE phy_data_busy_pct 84.6 target >= 90`` (aggregate of the eight
       channels over the window from completion 128 to the last submission, 1,048 reads
       inside it), lowest channel 78.9 (the breakdown by class is in the README's measured
       results; 82.1 and 76.4 before the chain successors from the read windows and the read
       confirms without a bus-held tWB); over the earlier window (completion 64 to the last of 256 submissions, the
       minimum over channels as the figure): 67.9, average 81.7
     - not run

Time-out window
---------------

``busy_timeout_window`` (48), a directed test of page "Channel sequencer", "Busy wait, polling
and time-outs" ("the time-out fires between ``limit * 1024`` and ``(limit + 1) * 1024`` core
cycles after the busy wait started"): on one die, the die model's stuck-busy fault on a read
at the read limits 2 and 5 (TO_READ_PROG), an erase at the erase limit 3 and a program at the
program limit 4 (TO_ERASE_OTHER, TO_READ_PROG); the time from the confirm command (30h, D0h,
10h) to the die reset (FFh) must lie between ``limit * 1024`` core cycles (the busy wait
starts after the confirm) and ``(limit + 1) * 1024`` plus 400 cycles (tWB, the SYNC's return,
the reset's way to the bus); it prints one ``MEASURE busy_timeout_window`` line per case and
lists every case outside at the end. The read and the erase are retried and complete OK, the
program completes with TIMEOUT and holds no data. It first failed at both configurations:
every time-out came up to one limit unit early (between ``(limit - 1) * 1024`` and
``limit * 1024`` core cycles), because the busy timer timed out once its count reached the limit
while the first tick of the free-running prescaler can come in the next cycle. The sequencer now
times out when the count passes the limit (``limit + 1`` ticks), and the test passes at both
configurations in the CI run of this release:

.. list-table::
   :header-rows: 1

   * - case
     - enterprise-8ch (core cycles)
     - boot-2ch (core cycles)
   * - read, limit 2 (2,048 to 3,472)
     - 2,452
     - 2,740
   * - read, limit 5 (5,120 to 6,544)
     - 6,173
     - 5,375
   * - erase, limit 3 (3,072 to 4,496)
     - 4,168
     - 3,342
   * - program, limit 4 (4,096 to 5,520)
     - 4,497
     - 5,180

Re-reads and block order
------------------------

Tests of page "Die scheduler", "Reads in recovery" (a program or erase waits until every read
of its block submitted before it has closed; a read behind a queued program or erase waits in
that entry's queue) and page "Recovery controller", "Re-reads and block order".

Scheduler unit testbench (``make test-sched``, both configurations): the recovery driver
reports each codeword of a read whose done had status OK on ``rc_cw_*`` once the read's
re-reads have ended (the tag is reused only after the last report, as the queue manager does),
and the ordering model keeps, per tag, the read's codewords in recovery. It fails the run when a
program or erase is issued while an older read of its block has codewords in recovery, or when
one leaves while such a read is open; a program or erase is a candidate only once every older
read of its block has closed (uncertain for four cycles after the close), and a read whose
same-block predecessor is a queued program or erase (or a read placed behind one) is expected
in that entry's queue. Whether the unit saw a leaving predecessor at the read's update stage is
known to the model only from the leave's report; when the report comes more than two cycles
after the read's acceptance, the read is kept in both queues as uncertain. The bound checker
``bnf_sched_ent_chk`` runs in every scheduler test. ``sched_reread_order`` (seeds 1, 2) sends
groups on four dies, each on a block of its own: a read with one to three re-reads followed at
once by an erase of its block; a read, other commands, then the erase; two or three reads of a
block, then a program or an erase of it; a read with re-reads, a program of its block, then a
second read of the block in the same class; filler commands on other blocks. It requires that
programs and erases did wait for reads in recovery and that reads were placed.

Runs (the RTL of 19 December 2026, from random initial state with assertions on):

.. list-table::
   :header-rows: 1

   * - test
     - enterprise-8ch
     - boot-2ch
   * - ``sched_reread_order`` seed 1
     - passes: 700 commands, 652 codeword reports, 121 programs or erases issued after
       waiting for a read in recovery, 33 reads placed (1 uncertain)
     - passes: 350 commands, 324 reports, 63 waited, 18 placed (1 uncertain)
   * - ``sched_reread_order`` seed 2
     - passes: 700 commands, 632 reports, 125 waited, 35 placed (1 uncertain)
     - passes: 350 commands, 320 reports, 56 waited, 16 placed (1 uncertain)

On the tree before the rule (with this testbench and model) both seeds fail at boot-2ch: seed 2
with "Reads in recovery: tag 5 (kind 1) issued while older read tag 1 of block 3 has 3
codewords in recovery", seed 1 with a program issued that was no candidate (rule 5). The other
scheduler tests (``make test-sched``, ``make test-sched_susp``) pass in both configurations
with the codeword reports; per seed, ``sched_random`` issues 15 to 54 programs or erases after a
wait for a read in recovery and places 16 to 42 reads, and the suspend tests 3 to 142 and 11 to
431 (placed reads on dies with a suspended program or erase among them). The top-level test is
``reread_erase`` (section "Top-level tests").

Not covered: a multi-plane pair of two placed reads (``sched_pair`` queues none, and the other
scheduler tests run with ``cfg_mp_en`` off); the top-level test ``suspend_bound`` sends one
(case C).

``sched_dep`` (seeds 1, 2, and 35, 37, 60 below; page "Die scheduler", "Reads behind a program
or erase of their block"): groups on four dies, each with programs and erases of other blocks
around it: a program or erase of another block, a program of a block, a read of it, an erase
of another block; an
erase of a block and two reads of it, then a program of another block; a program, a read, a
second program and a read of one block (two links); a program of a block, two programs or erases
of other blocks, then a read of the block. Slow staging, aborts, failures and
suspend are on. The model marks the dependency entries (a placed read, or a queued write- or
erase-class entry whose same-block successor is one), takes every dependency entry that may be
eligible as a candidate wherever it sits in its queue, masks the write and erase heads that are
not (a write head stays a candidate while a dependency program stages), and fails the test when
a program, an erase or a maintenance command that is not a dependency entry is issued to a die
that holds a placed read (certain for the model: inserted more than 16 cycles before). The test
requires at least 40 placed reads (15 at boot-2ch), as many programs and erases issued as
dependency entries, and a quarter of that of dependency entries issued while an eligible other
write or erase head waited, and issued from behind their queue's head. ``bnf_sched_dep_chk``
runs in every scheduler test. Runs at boot-2ch (the RTL of 20 December 2026): seed 1 passes with 63
placed reads, 57 programs and erases issued as dependency entries, 65 dependency entries issued
while another eligible write or erase head waited and 33 issued from behind their queue's head;
seed 2 with 66, 60, 69 and 35. The other scheduler unit tests (``make test-sched-boot``,
``make test-sched_susp`` at boot-2ch) pass with the change. Not run at enterprise-8ch. On the tree before the change (this
model and test, without ``bnf_sched_dep_chk``, which needs the new signals) both seeds fail at
boot-2ch: seed 1 at cycle 200 ("dependency: tag 3 (kind 1) issued to die 3, which holds a read
behind a program or erase of its block"), seed 2 at cycle 278 (tag 4 to die 1).

Four more seeds, one for each way in which seeds 1 to 64 of ``sched_dep`` and ``sched_random``
failed at enterprise-8ch on the tree before them (of each, the seed that failed soonest):

- ``sched_dep`` seed 35: a read placed behind a program that is aborted and leaves long after
  the read's acceptance (the model keeps it placed: it was accepted before the program had to
  leave), while its die serves background reads under a suspend (S2, S3);
- ``sched_dep`` seed 37: a read that reaches its queue head and is aborted in the cycles before
  the suspend it caused reaches ``sd_op`` (S1: the suspend is decided from registered state);
- ``sched_dep`` seed 60: a dependency program whose last staging report comes in the cycle in
  which its die becomes free, with an eligible write head that is not a dependency entry (D5:
  that head is no candidate once the program no longer waits for its staging);
- ``sched_random`` seed 31: an aged erase head that becomes a dependency entry (a read of its
  block is placed behind a later erase of the block) while a re-read of its die waits (D1: the
  marks follow one link per cycle, and the head is masked until its mark is set).

On the tree before them, with its model, the four fail at enterprise-8ch (seed 35 at cycle 429,
"background tag 12 issued while host read tag 22 waited"; seed 37 at cycle 8583, "suspend on die
2 with no read queued for it"; seed 60 at cycle 5452, "rule 5: die 2 issued tag 36 (class 2)",
a write head that was no candidate; ``sched_random`` seed 31 at cycle 5298, "rule 5: die 22
issued re-read(tag 61 ctx 53)") and pass at boot-2ch. With the present model and the RTL before
the staging bit of D5 was taken from the current entry state, seed 60 still fails as before.
The four pass at both configurations, as do seeds 1 to 64 of ``sched_dep`` and
``sched_random`` and every other run of ``make test-sched`` and ``make test-sched_susp``, at
both configurations.

``sched_random`` seed 83 (page "Die scheduler", rule 6): a die whose issue is decided twice in
the cycles after aborts of other commands and dropped both times (rule 8), while the other dies
of its channel take operations; the die keeps its turn in the channel's round robin, and the
model's bound on the issues of its channel that pass over a die with a candidate and a free
context (``DIES_PER_CH``) holds. On the tree before the round robin's pointer followed only the
decisions carried out, it fails at enterprise-8ch at cycle 3753 ("rule 6: die 28 passed over by
5 picks of its channel while eligible") and passes at boot-2ch. With the change it passes at
both (at most 2 and 1 picks passed over a die), as does every other run of ``make test-sched``
and ``make test-sched_susp``. Seeds 1 to 128 of ``sched_random`` and ``sched_dep`` pass at
boot-2ch; at enterprise-8ch all pass but two, which pass on the tree before (the schedule
differs; there, of these 256 runs, only seed 83 fails): ``sched_random`` seed 113 at cycle 3461 ("rule 5: die 24 issued re-read(tag 15 ctx
54)"; the die is in dependency mode behind an aborted program that is still being staged, its
aged write and erase heads are no dependency entries, and the re-read heading its host-read
queue goes, as D2, D3 and D5 say; the model counts that program as one waiting for its staging
and keeps the aged write head as the only candidate, with its age, where D5 puts such a head
after every other), and ``sched_dep`` seed 77 at cycle 16770 ("suspend on die 1 with no read
queued for it": the read that requested the suspend was aborted in the cycle after its
acceptance, stayed at its queue's head as a read waiting for S1, and its leave was passed by
the suspend, which goes first in the channel stage). Seed 77 passes since a head that is to
leave without an operation no longer counts as a waiting read (``sched_susp_left`` above).

``sched_requeue`` (seeds 1, 2; page "Die scheduler", "Reads in recovery", R8): the sequencer
model answers a quarter of the first reads with the requeue report, at random times, with
re-reads, aborts and failures alongside; the model puts a requeued read back at the head of its
queue (behind the re-reads that lead it), expects no report for it and its later issue from there, and
applies rule 5's re-read exception; an entry aborted while on the die and then requeued leaves
with ABORTED. The test requires at least 30 requeues, all seen by the model, and 30 re-read
operations. Both seeds pass at both configurations: 83 and 70 requeues (289 and 251 re-read
operations) at boot-2ch, 126 and 131 (500 and 507) at enterprise-8ch. Two model faults were
found on the way and corrected, the RTL left as it was: an abort of a read on the die, which
the unit marks, was not carried to the requeued entry (seed 1, boot-2ch), and a requeued read
was placed in front of a re-read head when the queue's front entry might already have left
(seed 2, enterprise-8ch). Also run with the re-read exception of rule 5 in the model:
``sched_reread``, ``sched_random`` (seed 1), ``sched_cache``, ``sched_pair`` and
``sched_reread_order`` (seed 1) at boot-2ch, ``sched_reread``, ``sched_random`` (seed 1),
``sched_cache`` and ``sched_reread_order`` (seed 1) at enterprise-8ch: all pass. The other
scheduler unit runs of ``make test-sched`` and ``make test-sched_susp`` were not run for this
change.

Cross-die XOR parity unit tests
-------------------------------

``make test-xor`` (``dv/unit/xor/unit.mk``, both configurations: enterprise-8ch 4 contexts of
128-bit words, boot-2ch 2 contexts of 64-bit words) runs two unit testbenches written from the
Cross-die XOR parity page; the top-level XOR tests and the reference model's prediction of
parity pages and rebuilds are the test plan's own entries and are not in this list.

- ``bnf_xor_tb``: the context store ``bnf_xor_store`` with ``bnf_xor_store_chk`` against the
  testbench's model of the contexts (``bnf_xor_ref``). ``random`` (seeds 1, 2): member sector
  streams into one context at a time, back to back or with gaps, one in ten cut short, clears,
  and sector readouts of the other contexts with back-to-back requests and random
  ``xr_ready``; every readout word checked, a dropped write allowed only after a stream cut
  short (its context then unchecked until cleared), the empty flags and the whole store read
  out at the end. ``reset`` (seeds 1, 2): the same, then a reset at a random cycle under
  traffic; afterwards every word of every context must read zero, then the mix again.
  ``rate``: two back-to-back pages into one context (one word per cycle, no ready exists) and
  the readout of a page with ``xr_ready`` high: at most ``8 * IW + 32`` cycles (MEASURE
  ``xor_readout_cycles``).
- ``bnf_xor_dma_tb``: ``bnf_dma_h2s`` with ``bnf_xor`` and the checkers ``bnf_dma_h2s_chk``,
  ``bnf_dma_h2s_enc_chk``, ``bnf_dma_h2s_xor_chk``, ``bnf_xor_store_chk``,
  ``bnf_xor_state_chk``; the testbench plays the queue manager, buffer, AXI memory (random
  backpressure, SLVERR on chosen jobs), encoder and scheduler. Expected slot contents come from
  the page: a member's host data with the CRC-32 (the testbench's own bitwise CRC), a matching
  parity program's XOR of its stripe's members with the CRC-32 recomputed, one staging failure
  with the STRIPE_INCOMPLETE mark otherwise. ``stripe``: a fixed list of 25 jobs (matching,
  short and empty stripes, a member broken by an AXI error, interleaved contexts, a member after
  a parity starting the next stripe, plain programs between); ``mixed`` (seeds 1, 2): 200
  random jobs, one parity in five with a wrong count.

Cross-die XOR parity top-level tests
------------------------------------

Tests of page "Cross-die XOR parity", written from that page (not from the RTL). Model
(``bnf_tlm_xor``, called by ``bnf_tlm_model`` in submission order): per stripe context, CWP
sectors of 2,080 information bytes, a member count and a broken flag. A member program that
stages XORs the information parts of its sectors (data, metadata and the CRC-32 the DMA
inserts) into its context and counts, or breaks the context at a count of 31; one whose host
data read fails (HOST_RD_ERR) breaks it; an abort before its staging ends breaks it (the test
tells the model). A parity program ends STRIPE_INCOMPLETE (nothing programmed, logged) when the
context is broken or its count differs from the descriptor's, and otherwise takes bytes 0 ..
2,075 of each context sector with the CRC-32 recomputed as its page (encoded and randomized as
any program, and checked on the die); the context is free after either. A rebuild read does not
read its own die: the model reads its member list from host memory (HOST_RD_ERR on a failed
fetch, INVALID with the lowest invalid entry's index), predicts every requested codeword of
every member through the recovery ladder on the bits the die model returns (a member on an
offline die or a stuck die fails, and a stuck one takes its die offline), and predicts UNCORR
with the lowest failing entry's index and every codeword in the failed mask, or the XOR of the
members' information parts with the CRC field corrected by ``K0`` for an even list length:
REBUILT, or UNCORR with member index FFh for a rebuilt sector whose CRC-32 does not match
(its sector checked in host memory), or HOST_WR_ERR. Word 1 is the decode summary over every
member codeword. Completion word 3 ``[23:16]`` is checked for every command (FFh or the index
for rebuilds, 00h otherwise), error-log bits ``[95:88]`` likewise; REBUILT is not logged; a
member's uncorrectable codewords count in its own die's DIE_ERR. The descriptor rules of the
page's "Descriptor and completion fields" are the model's validity check. A rebuild read that
fails at its list is a valid read none of whose codewords reached the host: the model gives
it word 1 zero and, in the completion and in its error-log record, every codeword in the failed
mask after HOST_RD_ERR and none after INVALID from an entry, as for an invalid descriptor (the
Cross-die XOR parity page, "Units and interfaces", the reports of the rebuild tag). A descriptor that is
invalid with XOR mode 3 is not a rebuild read: member index 00h. A member read that times out
(a stuck die) is not counted in DIE_ERR by the model (the page counts a member's codewords,
and a time-out is not one of them); no test reads DIE_ERR after one.

The scoreboard's checks of a rebuild read besides its prediction: no array read of its own
page (die and row of word 1) while it is outstanding, when no other read of that page and no
list entry naming it overlapped it ("whose die is not read"); and, for a rebuild that
completed as predicted with a failing member (UNCORR with an index other than FFh), with an
invalid entry (INVALID) or with a list fetch error (HOST_RD_ERR), host data and metadata
buffers that still hold the fill they were given (nothing written to the host). A status
mismatch of a valid rebuild read answered INVALID with index 00h names the RTL without the
rebuild engine as its cause.

Not checked per codeword: the member reads' decoder runs (they carry tags of their own and
write no completion, so the scoreboard cannot tie their monitor events to the rebuild; the
rebuild's word 1 checks their summary). Their records are dropped: a new arrival for a tag and
codeword whose record already holds its report starts a new record, and the XOR tests clear the
records whenever nothing is outstanding. While a rebuild is outstanding, each member page counts
as read, so the array reads of another read of that page are not checked. Each test also checks
its own set-up: the model's rebuilt sectors against the data that was programmed.

Failed-die mode (``bnf_nand_err::set_die_fail``): ``DF_UNCORR`` (reads are noise; the model
predicts the whole ladder and UNCORR), ``DF_STUCK`` (every array operation busy until a die
reset; the model predicts TIMEOUT and the die offline for a read or an erase, TIMEOUT for a
program). A test marks a die failed with none of its commands outstanding.

.. list-table::
   :header-rows: 1

   * - test (seed)
     - what it does
   * - ``xor_stripe`` (51)
     - two rounds of XOR_CTX stripes across all channels (8 pages at enterprise-8ch, 4 at
       boot-2ch; round 1 one page fewer and its parity first, so that lists have even lengths),
       every parity page checked on its die and every page read back; one die then failed as
       noise and every page of it (members and parity pages) rebuilt, whole pages and one
       codeword alone, lists in either order; no error-log record, XOR_REB_CNT, XOR_ERR_CNT,
       every context free
   * - ``xor_double_fail`` (52)
     - host reads of a noise die (UNCORR through the whole ladder) and of a stuck die (TIMEOUT,
       DIE_OFFLINE, back after a die reset), then rebuilds of a failed die's page with a second
       member failed as noise, stuck, and both (the lower index); every error-log record and
       DIE_ERR compared with the model; a last rebuild with sound members
   * - ``xor_incomplete`` (53)
     - parity programs expecting more and fewer members than staged; a member with SLVERR on
       its host data (context broken, XOR_CTX_STATE); a complete stripe in the same context and
       a rebuild from it; a stripe with two pages on one die and a rebuild whose list names its
       own die (valid, REBUILT); 32 members in one context (the count stops at 31, the 32nd
       breaks it); rebuilds whose list fetch answers SLVERR or DECERR (HOST_RD_ERR, FFh) or
       whose list has invalid entries (a die not below NUM_CH * DIES_PER_CH, reserved bits of
       words 0 and 1, at boot-2ch a code not below NUM_CODES; INVALID with the lowest invalid
       index, 0, 1 or 2); descriptors against every XOR rule and with XOR disabled (INVALID);
       XOR_ERR_CNT, the error log
   * - ``xor_abort`` (54)
     - a member aborted while its host data is held (XOR_CTX_STATE accumulating with one
       member job record before; ABORTED, context broken, the parity STRIPE_INCOMPLETE); a
       parity program aborted while it waits in the DMA for a held member (XOR_CTX_STATE state
       parity with one member job record before), then that member (nothing programmed,
       context broken or free); a rebuild aborted once a member read has a min-sum job
       (ABORTED once, member index FFh, engine idle, a rebuild of the same page then REBUILT);
       every context free after each phase. Not produced: an abort during a parity program's
       readout itself (IW cycles per sector)
   * - ``xor_reset`` (58)
     - a reset of the block (``rst_n`` and every ``phy_rst_n``) while context 0 accumulates (two
       members staged), context 1's parity program waits in the DMA for a member whose host
       data is held, and a rebuild read's member reads run the whole ladder; right after it
       XOR_CTX_STATE 0 for every context, XOR_INFO (XOR_CTX, engine idle), XOR_ERR_CNT and
       XOR_REB_CNT 0; after the set-up and die resets, stripes in both contexts (parity pages
       checked on the dies, so a context left with a count, a broken flag or data fails) and a
       rebuild (REBUILT); every context and buffer slot free at the end
   * - ``xor_rebuild_tags`` (59)
     - NUM_TAGS + 4 rebuild reads of the pages of one stripe submitted back to back to the
       host-read ring, so that rebuilds waiting with their tags hold every tag the ring can
       take while the first needs tags for its member reads: every one completes REBUILT (no
       hang), XOR_REB_CNT counts them, the engine idle at the end (the rule of the Cross-die
       XOR parity page, "Tags of member reads")
   * - ``xor_mix`` (55)
     - stripe B's members with long program times on the dies of stripe A, host reads of A's
       pages and rebuilds of A's pages behind them (suspends required), B's parity; a failed
       die's page of B rebuilt among host reads of B's other pages
   * - ``xor_rebuild_latency`` (56)
     - the rebuild target: two codewords from a list of 8 pages on 8 idle dies (enterprise-8ch;
       3 on 3 at boot-2ch, no target), tR 5,000 PHY cycles, from the doorbell to the completion
       entry's commit: ``MEASURE xor_rebuild_latency_core_cycles`` against
       2 x (tR + one page of PAGE_CFG codewords of data-out) + 2,000 core cycles, "one page"
       read as the whole page (PAGE_CFG 8 codewords), tR from the die model's setting, PHY
       cycles converted by the testbench's clock periods; the terms printed as
       ``MEASURE xor_rebuild_latency_tr_phy_cycles`` and
       ``MEASURE xor_rebuild_latency_page_dout_phy_cycles``, and for information (no target)
       the figure against the bound with only the two codewords' data-out
       (``MEASURE xor_rebuild_latency_read_dout_bound_core_cycles``)
   * - ``xor_prog_throughput`` (57)
     - program_throughput's window twice in one run, without and then with every program a
       stripe member: ``MEASURE xor_member_phy_busy_drop_pts`` against at most one point
       (enterprise-8ch; three pages per plane and die in each window)
   * - ``xor_reset_decode`` (60)
     - a reset of the block while a rebuild's member reads run the ladder: the rebuild never
       completes, XOR_INFO [8] 0 and every context free before the set-up, then the same
       rebuild without read errors REBUILT, XOR_REB_CNT 1, every context free (the Cross-die
       XOR parity page, "Abort and reset")

Runs (fixed seeds, random initial state, assertions on; the RTL of this release's first XOR
landing, which has the member accumulate, the parity staging, the XOR registers and descriptor
rules, and no rebuild engine, so every rebuild read completes INVALID; wall-clock seconds on a
heavily loaded shared machine). With the rebuild reads left out (``+XOR_REBUILD=0``, run by
hand with the make target's binary and arguments): ``xor_stripe`` passes at enterprise-8ch
(60 programs, 8 parity pages and 120 sectors checked; 128,002 core cycles, 422 s) and boot-2ch
(14 pages, 28 sectors; 201,776 cycles, 99 s); ``xor_incomplete`` passes at both (45 pages,
every STRIPE_INCOMPLETE, XOR_CTX_STATE, XOR_ERR_CNT and error-log record as predicted;
96,056 cycles, 297 s; 186,501 cycles, 94 s); ``xor_mix`` passes at both (7 and 3 suspends;
298 s and 81 s); ``xor_abort`` passes its first phase and failed its second at both
configurations on a check since relaxed (after the aborts of a waiting parity program and of
its older member the design leaves the context free, the model expected it broken; the page
does not order the two events, and the test now accepts either; not re-run);
``xor_double_fail`` passes its host reads of failed dies (UNCORR through the whole ladder,
TIMEOUT, DIE_OFFLINE, the error log and DIE_ERR) and its stripe at enterprise-8ch (132,608
cycles, 266 s) and boot-2ch (278,551 cycles). ``xor_prog_throughput`` passes at boot-2ch (27.7% with and without stripes, drop 0.0
points, no target; 569 s with three pages per window, now two); not run at enterprise-8ch.
With the rebuild reads (the make targets): ``xor_double_fail``, ``xor_incomplete`` and
``xor_rebuild_latency`` fail at boot-2ch, and ``xor_rebuild_latency`` at enterprise-8ch (its
nine pages, parity included, checked on the dies; 144 s), at their first rebuild read
(INVALID, expected from the model REBUILT or UNCORR), as the other tests must until the
rebuild engine is built; ``xor_rebuild_latency`` has no figure yet.

Runs of this plan's additions (``xor_reset``, ``xor_rebuild_tags``, the further member lists
of ``xor_incomplete``, the context states of ``xor_abort``, the scoreboard's rebuild checks,
``bnf_xor_cpl_chk``), on the same RTL. boot-2ch: with ``+XOR_REBUILD=0`` (by hand, the make
target's binary and arguments) ``xor_stripe``, ``xor_double_fail``, ``xor_incomplete``,
``xor_abort``, ``xor_mix``, ``xor_reset`` and ``xor_rebuild_tags`` pass, and
``xor_rebuild_latency`` passes its stripe; the make targets
``test-top-xor_prog_throughput-boot`` and ``test-top-program_read-boot`` pass; the make targets
of ``xor_stripe``, ``xor_double_fail``, ``xor_incomplete``, ``xor_abort``, ``xor_mix``,
``xor_rebuild_latency`` and ``xor_reset``, and ``xor_rebuild_tags`` by hand, fail at their
first rebuild read (INVALID with member index 00h), with the scoreboard's note that this is
the answer of an RTL without the rebuild engine. enterprise-8ch, by hand: ``program_read``
passes; with ``+XOR_REBUILD=0`` ``xor_reset``, ``xor_incomplete``, ``xor_abort`` and
``xor_rebuild_tags`` pass and ``xor_rebuild_latency`` passes its stripe of nine pages;
``xor_reset`` and ``xor_rebuild_tags`` with their rebuilds fail as above. Not run with this
change: ``xor_stripe``, ``xor_double_fail`` and ``xor_mix`` at enterprise-8ch, and
``xor_prog_throughput`` at enterprise-8ch. ``bnf_xor_cpl_chk`` saw and checked every completion entry of these runs and
found nothing; no run made it fail, so its failure paths have not been exercised. The boot-2ch
figures of ``xor_prog_throughput`` come from a window of a few PHY cycles (with eight tags
every program is submitted before each die has completed two, when the window opens), so
they say nothing; the target is enterprise-8ch's.
Runs with the rebuild engine (the make targets, fixed seeds, on the RTL of the rebuild engine's
landing): at boot-2ch ``xor_stripe``, ``xor_double_fail``, ``xor_incomplete``, ``xor_abort``,
``xor_mix``, ``xor_rebuild_latency`` and ``xor_reset_decode`` (then named ``xor_reset``) pass (``MEASURE
xor_rebuild_latency_core_cycles 44018``, three members, no target at boot-2ch). An earlier
enterprise-8ch run of the same tests found rebuilt sectors failing their CRC check when two
member sectors followed each other in consecutive cycles (the rebuild context marked a sector
non-empty one cycle late); after that correction every one of these tests passes at
enterprise-8ch too (``MEASURE xor_rebuild_latency_core_cycles 19985 target <= 73080``, eight
members), and the boot-2ch runs above were repeated on the corrected RTL.

Simulation cost
---------------

What the CI command's time goes to, what was done about it, and what it gives. The figures are
CPU seconds on one core (``taskset``) of the shared eight-core build machine while other builds
and simulations loaded it (load average 10 to 19); under that load the enterprise-8ch top-level
testbench simulated about 570 core cycles per CPU second, against 1,400 to 2,000 on a quieter
machine (Integration page, "Build and test flow"), so the absolute figures are pessimistic and
only the ratios of runs made side by side are compared.

Profile. ``perf record -e cpu-clock -F 200`` of the enterprise-8ch top-level testbench (built as
``make test`` builds it, ``-O1``, ``--assert``, ``--coverage-user``, ``--timing``) on the first
842 CPU seconds of each of the two longest tests, ``progress_lane`` (seed 49, its first 480,000
core cycles) and ``program_throughput`` (seed 46), and on the measured window below of the third,
``multiplane_program`` part 2 (seed 41, 120,000 core cycles). Shares of the CPU samples, by the
symbol they fell in:

.. list-table::
   :header-rows: 1

   * - part
     - ``progress_lane``
     - ``program_throughput``
     - ``multiplane_program`` part 2
   * - model evaluation: the design's and the bound checkers' processes (Verilator inlines the
       checkers into the design's evaluation functions)
     - 76.0%
     - 74.8%
     - 78.2%
   * - bound checkers: the sampled values of the concurrent assertions (``eval_sample``)
     - 8.8%
     - 8.7%
     - 8.0%
   * - bound checkers: the runtime's assertion control calls
     - 1.6%
     - 1.5%
     - 1.3%
   * - testbench classes (PHY model, AXI memory, environment, firmware, die models, tests)
     - 4.9% (PHY model 2.7%)
     - 5.4% (PHY model 2.5%)
     - 4.3% (PHY model 2.3%)
   * - runtime: timing (coroutines, delay and trigger schedulers), C and C++ libraries, other
     - 7.7%
     - 9.2%
     - 7.7%
   * - DPI models (the codec model's C++)
     - 0.8%
     - 0.1%
     - 0.2%

Of the model evaluation, the statements that belong to bound checkers (assertions, their
past-value registers, the checkers' reference models) make about a seventh in the sample-weighted
evaluation functions (an estimate from the generated C++, about 10% of the total), so the bound
checkers take about 20% in all (not half, as an earlier profile was read) and the design's own
evaluation about two thirds. The sampled values are expensive out of proportion to what they
check: Verilator 5.052 copies every variable that any concurrent assertion reads into its
sampled-value store at the start of every time step, and the enterprise-8ch testbench has about
ten time steps per core cycle (both edges of the core clock, both edges of each of the eight PHY
clocks, which have their own phases, and the clocking blocks' output skews), so about 8,000
variables were copied about ten times per core cycle. A third of them were inputs of the 64
sequencer engine checkers (``bnf_chseq_ctx_chk``, two engines per die), about a fifth the
inputs, data buses and reference counts of the synchronous FIFO checkers.

Changes (the RTL is unchanged; every property, its clock, its disable condition and its
failure message are kept):

- ``bnf_chseq_ctx_chk`` (31 properties per engine), ``bnf_fifo_sync_chk`` (9) and
  ``bnf_arb_rr_chk`` (7 and one fairness bound per requester): each property reads one bit of a
  vector that the checker computes from its inputs at the clock edge (its sampled value at an
  edge is the property's expression on the inputs sampled there), so one variable per instance
  is copied at each time step instead of every input. A ``|=> ... $stable(x)`` hold property
  compares with a register of ``x`` loaded only while the request waits, and with the wait
  registered; that is what ``$stable`` compared.
- ``bnf_fifo_sync_chk``'s reference queue is a fixed array of ``DEPTH`` words with a head index
  and a count (no simulation queue allocated per word).
- ``bnf_arb_rr_chk`` already bounded fairness with a per-requester wait counter checked against
  ``N`` (no history); only its sampling changed.
- ``bnf_axi_mem`` drives the AR, AW and W readies and the R and B valids through the clocking
  block only when they change (an unchanged drive cost a time step at the output skew in every
  core cycle), as the PHY model already did; its random draws are unchanged, so every run is the
  same run.

Each rewritten checker was shown to catch what it caught: plusarg-selected faults were planted
in the RTL of two copies of the tree (never in the product), one with the checkers before and
one after the change, and the same test run against each fault: the same properties fired, the
same number of times, first at the same cycle. The common-cell tests (with their own
reference checks made non-fatal in the copies, so that the first checker failure ends the run):
``fifo_sync_w8_d4`` against ``wr_ready`` high when full (``a_full_flag``), ``rd_valid`` high when
empty (``a_no_read_empty``, ``a_empty_flag`` and the data check), the word after the head (the
data check), the head inverted every other cycle (the data check), a count one too high
(``a_count_model``), ``rd_valid`` dropped every other cycle while waiting (``a_empty_flag``)
and a source that changes its word
before ``wr_ready`` (a change of the test's driver, ``a_wr_source_hold``); ``arb_rr_n5`` against
a pointer that never moves (``a_no_starvation``), a grant to the first requester
(``a_gnt_idx``, ``a_round_robin``) and a grant to two (``a_onehot0``, ``a_gnt_idx``,
``a_round_robin``). The enterprise-8ch flash smoke test (seed 1, stopped at the first failure)
against an engine's bus request dropped every other cycle (``a_req_hold``), its done data
inverted every other cycle (``a_done_hold``), its reservation size changed every other cycle
(``a_alloc_hold``) and a reservation request also in the slot-grant state (``a_alloc_hold``),
at 49, 652,483, 15,167 and 15,173 ns in both copies. The engine checker's other properties were
given no fault of their own (their expressions were moved as they were), nor were the FIFO
checker's ``a_rd_hold``, ``a_count_bound`` and ``a_no_write_full`` (a read-side drop first
fails ``a_empty_flag``, and the run stops at the first failure).

Before and after. The same window of each test, both binaries run at once, each pinned to its
own core (``+WATCHDOG=<cycles>``, so both simulate exactly the same cycles; the runs' outputs up
to the watchdog are identical):

.. list-table::
   :header-rows: 1

   * - test (enterprise-8ch, seed), window
     - CPU s before
     - CPU s after
     - change
     - sampled values, share before and after
   * - ``progress_lane`` (49), 120,000 core cycles
     - 152.7
     - 147.2
     - -3.6%
     - 7.9%, 4.4%
   * - ``program_throughput`` (46), 120,000 core cycles
     - 153.3
     - 150.9
     - -1.6%
     - 7.6%, 4.2%
   * - ``multiplane_program`` part 2 (41), 120,000 core cycles
     - 134.6
     - 132.0
     - -2.0%
     - 8.0%, 4.1%

The sampled-value store went from about 8,100 copies per time step to about 3,800 (counted in
the generated C++) and its share of the time halved, but the evaluation of the design and
checkers grew by about half of what that saved: each checker's vector is now computed by a
combinational block whenever one of its inputs changes, where the properties were evaluated once
per clock edge before. The net gain is 2 to 4%, far short of what the CI target needs.

Not changed: the build options (``-O1``, the same ``--assert``, ``--coverage-user``, x-assign
and x-initial settings that every measurement used); each simulation model was already built
once per configuration and shared by the tests that use it (``make prebuild`` lists one model
per testbench and configuration). Not done: the other checkers' sampling (the next largest
sources of sampled copies are the PHY adapter's checkers and ``bnf_sched_ent_chk``), an
event-driven PHY model (the largest testbench class, 2.5 to 2.7%), the boot-2ch figures (not
measured), and shortening random runs: that needs two coverage runs of each candidate (same
bins, same assertions exercised), which were not made, so no run length was changed.

Shared PHY clocks. With one PHY clock per channel, each of its own phase and frequency, the
enterprise-8ch testbench has nine clocks, and every edge of each is a time step of its own: about
4.2 clock edges per ns (one of the core clock, 3.2 of the eight PHY clocks), each with its
sampled-value copies, trigger computation and scheduler work, beside the evaluation of the
clock's domain. ``bnf_tb`` now gives the channels two shared PHY clocks by default, one 90 ppm
slower and one 130 ppm faster than nominal, channel ``c`` on clock ``c % 2`` (section
"Environment"): about 1.8 edges per ns. Every channel stays asynchronous to the core clock with
a drifting phase (both clocks have a frequency offset; with eight clocks channel 0 had none), and
the channels on one clock are asynchronous to those on the other; what is lost is the mutual
asynchrony of channels on the same clock, so the eight-clock arrangement stays in the suite as
``mixed_random_clk_per_ch`` (``mixed_random`` with ``+PHY_CLK_PER_CH``, both configurations).
With ``+PHY_CLK_PER_CH`` the new testbench is the old one: ``mixed_random`` (seed 3) to core
cycle 30,000 printed the same lines and the same 314 coverage-point counts from the old and the
new build. At boot-2ch the two channels had two clocks already: only channel 0's frequency offset
changes (0 to -90 ppm), and the cost does not.

Measured on the enterprise-8ch testbench, the old build (eight clocks) and the new one (two
shared clocks) run at once on the same core, each to the same core cycle (``+WATCHDOG``), CPU
seconds (user time). The machine was heavily loaded (load average 20 to 23 on eight cores), and
two runs of the same work differ by up to 7% under that load (the control runs: the new build
with ``+PHY_CLK_PER_CH`` beside the old build), so only the direction and the size of the
change are read from these figures, not its last digit:

.. list-table::
   :header-rows: 1

   * - test (seed), window
     - eight clocks (old build)
     - eight clocks (new build, ``+PHY_CLK_PER_CH``)
     - two shared clocks (new build)
     - change against the eight-clock runs
   * - ``progress_lane`` (49), 120,000 core cycles
     - 182.1
     - not run
     - 169.8
     - -6.7%
   * - ``program_throughput`` (46), 60,000 core cycles
     - 90.4
     - not run
     - 82.3
     - -9.0%
   * - ``program_throughput`` (46), 40,000 core cycles
     - 57.0
     - 53.7
     - 47.8
     - -11% to -16%
   * - ``mixed_random`` (3), 30,000 core cycles
     - 42.1
     - 39.0
     - not run
     - (control: the same work, 7% apart)
   * - ``mixed_random`` (3), whole run (``make run-top-mixed_random-enterprise`` and
       ``make run-top-mixed_random_clk_per_ch-enterprise``, one after the other, not at once):
       CPU seconds per 1,000 core cycles
     - not run
     - 1.386 (243,863 core cycles, 338.1 s)
     - 1.366 (244,442 core cycles, 333.9 s)
     - -1.5%

The gain is about 8% (2 to 16% in these runs), not what 2.3 times fewer time steps suggest: most of the time is in the
evaluation of the clock domains (the per-unit profile below), which does not shrink when edges
coincide (each channel's PHY-side logic is evaluated once per edge of its clock either way);
the per-time-step work that does shrink (sampled values, triggers, scheduling) is a smaller
part. It is kept as the default because it removes no check and saves some 8% of an
enterprise-8ch run.

Where the evaluation goes, per unit. ``perf record -e cpu-clock -F 200`` of the new
enterprise-8ch testbench (built as ``make test`` builds it; Verilator keeps ``bnf_chseq`` as a
class of its own and inlines every other module into the top's evaluation functions), on
``progress_lane`` (seed 49, to core cycle 60,000: set-up and the first programs, all on channel
0, the other seven channels idle) and ``program_throughput`` (seed 46, to core cycle 100,000:
programs on every channel). Each generated evaluation function's samples are split over the
units whose variables its C++ body references (hierarchical names; variables of bound-checker
instances counted as checkers), so the split is an estimate; the ``bnf_chseq`` functions and the
sampled-value store are counted directly. Shares of the CPU samples:

.. list-table::
   :header-rows: 1

   * - part
     - ``progress_lane``, one channel busy
     - ``program_throughput``, eight channels busy
   * - channels (``bnf_chseq`` and ``bnf_phy_adapter``, eight instances)
     - 32.6%
     - 31.1%
   * - die scheduler (``bnf_sched``)
     - 13.6%
     - 13.6%
   * - bit-flip decoders (two, idle in both windows)
     - 8.5%
     - 8.5%
   * - min-sum decoder (idle in both windows)
     - 7.1%
     - 7.0%
   * - buffer manager (``bnf_buf``)
     - 4.3%
     - 4.3%
   * - register file, queue manager, recovery, DMA, encoder, AXI master, combiner
     - 4.3%
     - 4.2%
   * - wiring between the units (``bnf_top``)
     - 0.7%
     - 0.7%
   * - bound checkers: their statements
     - 10.0%
     - 10.0%
   * - bound checkers: the sampled values
     - 3.1%
     - 2.8%
   * - testbench classes and testbench signals
     - 4.9%
     - 6.3%
   * - runtime, libraries, scheduler and triggers
     - 11.0%
     - 11.1%

The sequencer functions of each channel take 3.2% to 4.1% of the samples in both runs, channel
0 (the busy one in ``progress_lane``) no more than the idle ones: Verilator evaluates every
block of a clock domain at every edge of its clock, whatever the unit is doing, so an idle unit
costs what a busy one does. In these windows the decoders (15.5%) and, in ``progress_lane``,
seven of the eight channels (about 28%) evaluate logic with nothing to do. The same holds for the
longest tests: ``progress_lane`` and ``progress_same_die`` keep one channel busy (die 0 and 1 of
channel 0) for about 2,000,000 core cycles, and the decoders are idle in every program phase.

Proposal, not made (a design change): gate the clocks of idle units through the common-cell clock
gate (``bnf_clk_gate``, in ``rtl/common`` and used nowhere yet): the decoders' datapaths while no
job is accepted or in flight, and a channel's sequencer engines and PHY adapter while the channel
has no operation and no transfer. A gated domain is evaluated only at its gated clock's edges,
so the simulation saves about the gated units' share in the cycles they are idle: up to about
15% of a run while the decoders idle and up to about 28% more while seven channels idle (upper
bounds from the profile above; the enable logic, the wake-up latency and the checkers of the
gated units were not built or measured). It also saves power in silicon, but it changes the
RTL, its timing (clock-tree insertion of the gated clocks) and its verification (the gate
enables need their own checks), so it is a design decision, not a simulation option.

Test lengths. The longest tests are directed, not random: their length is what their case needs,
not a number of random operations. ``progress_lane`` (about 2,007,000 core cycles at
enterprise-8ch, of which about 858,000 program its 16 pages one after the other on channel 0)
must fill 120 of the 128 buffer slots with codewords that wait in recovery for re-reads of die 1:
15 pages of 8 codewords, each corrected at retry step 1, so each codeword is read three times
(the page read and two re-reads) on the one channel bus, about 1,150 PHY words each; fewer pages
would leave a first read room to fit, and the case would not be built. ``progress_same_die`` is
the same case with the first read on die 1. What could be cut, and was not (it changes the
stimulus of the test, and its coverage was not compared): the retry step of the pages from 1 to 0
(one re-read per codeword instead of two: about 120 codeword transfers, some 345,000 core cycles
of channel 0, about 17% of each of the two tests). Of the long tests only ``mixed_random`` has a
random length (``+CMDS``, 64 commands at enterprise-8ch, 40 at boot-2ch; 170 s in the last CI
run); no run length was changed, because the coverage comparison (the coverage build of
``dv/coverage/cov.mk`` for the long and the short run of one test) was not made: an
enterprise-8ch coverage build and its runs did not fit in the time on the loaded machine.

Build options. Each simulation model is built once per configuration and shared by the tests
that use it (``make prebuild`` lists 30 models; every top-level test of a configuration runs
from ``build/tb/<cfg>/Vbnf_tb``, every unit test of a unit and configuration from its one
model). The enterprise-8ch top-level testbench took 1,225 and 1,188 CPU seconds (user) to build
(twice, ``make JOBS=2``, on the loaded machine), about a sixth of the 7,200 CPU seconds that two
cores give in an hour. ``-O2`` for the evaluation code was not measured at enterprise-8ch: at
boot-2ch it tripled the compile time for 5% faster runs (the Makefile's note), so at
enterprise-8ch it would pay only if its runs were faster by the 2,400 CPU seconds or so that
two more compiles cost, about a sixth of the 14,500 s of enterprise-8ch tests in the last CI
run, three times what was measured at boot-2ch; it was left at ``-O1``. ``--output-groups 8`` was kept: it only
balances the compile jobs. The options are the ones every figure here was measured with.

Two-core CI time, estimated and not measured: the last run of the CI command on eight cores (54
minutes, a synthesis sharing the machine, before this change) spent about 21,000 s in test runs. Run
two at a time, each as long as it took there, that is about 10,500 s, 175 minutes, before the builds
(the enterprise-8ch top-level testbench alone takes 18 CPU minutes to build, measured; the other
models were not timed) and lint and elaboration. The enterprise-8ch top-level tests make about 85%
of the test time (7,869 of the 9,274 s that ``dv/test_durations.txt`` lists); at 2 to 4% less they
save about 460 s, so the estimate stays above three hours on two cores: the target of 60 minutes is
missed by about three times, and the 120-minute landing limit too. A two-core machine without other
load may run each test faster than that shared machine did (the figures above are 2.5 to 3.5 times
slower than the quieter runs of the Integration page), which these figures cannot tell. The time is
dominated by the enterprise-8ch top-level tests over 300 s (``progress_lane``,
``program_throughput``, the three parts of ``multiplane_program``, ``suspend_mix``,
``suspend_read``, ``recovery_tiers``) and boot-2ch ``recovery_tiers``; the longest,
``progress_lane`` at enterprise-8ch (889 s in that run), also bounds the wall time from below. Since
about two thirds of the time is the design's own evaluation in every simulated cycle, reaching 60
minutes needs fewer simulated enterprise-8ch cycles (shorter runs where the coverage shows that the
length adds nothing, or set-up shared between tests), not cheaper checkers alone.

Run with the shared PHY clocks (the default; ``make run-top-<name>-<cfg>``, one core each, load
average 20 to 23): at enterprise-8ch ``read_latency`` passes (351 core cycles, as before),
``suspend_latency`` passes (36 core cycles for the program, 37 for the erase; 38 and 36 before),
``mixed_random`` passes (112 completions, 244,442 core cycles), ``mixed_random_clk_per_ch``
passes, ``program_read`` passes (75,138 core cycles) and ``basic_cmds`` passes (248
completions); at boot-2ch ``read_latency`` passes (2,543 core cycles, as before),
``suspend_latency`` passes (39 and 39 core cycles), ``mixed_random`` passes (46 completions,
344,507 core cycles), ``mixed_random_clk_per_ch`` passes, and ``program_read``, ``basic_cmds``,
``axi_errors`` and ``die_interleave`` pass. Every other top-level test runs with the shared
clocks for the first time in the next CI run; the throughput figures (``read_throughput``,
``program_throughput``) were not run again.

Two-core CI time after the shared PHY clocks, estimated and not measured (the CI command was not
run for this change): the test runs of the last full CI run add up to about 17,400 s
(``dv/test_durations.txt``: enterprise-8ch top-level tests 14,543 s, boot-2ch 2,692 s, six at a
time on a loaded eight-core machine). At about 8% less for every enterprise-8ch top-level run
and boot-2ch unchanged, with the new ``mixed_random_clk_per_ch`` at both configurations (eight
clocks, so as long as ``mixed_random`` was: 170 s at enterprise-8ch, under 60 s at boot-2ch),
the sum is about 16,500 s, about 8,200 s of wall time two at a time at that machine's speed,
before the builds (the top-level testbenches alone about 1,200 CPU seconds at enterprise-8ch
and 510 at boot-2ch, measured here). The
60-minute target is missed by far on that basis, and the 120-minute landing limit too; how much
faster a quiet two-core machine runs each test was not measured. What remains to reach the
target: fewer evaluated cycles of idle units (the clock-gating proposal above, a design
decision), shorter directed set-up (the retry step of the progress tests, above), and random
runs shortened where two coverage runs show the length adds nothing.

Formal proofs
-------------

``make formal`` (``dv/formal/formal.mk``) runs every task of every ``dv/formal/*.sby``, one make
target per task (``formal-<block>-<task>``, in parallel under ``make -j``), and fails on any task
that does not end in a PASS from SymbiYosys: a failed assertion, an error, a time-out (900 s per
task), an undecided induction, or a missing ``sby`` or solver. It is part of the CI command.
Each wrapper (``dv/formal/<block>_formal.sv``) states its properties as immediate assertions,
one expression each (Yosys takes no SVA implications or sequences); each ``a_`` property is
also a concurrent SVA property of the block's bound checker, which every simulation that holds
the block runs. The ``h_`` assertions are helpers that make a k-induction proof inductive; they
are proved like the others. Every task is a full proof: ``abc pdr``, or k-induction at depth 1
(``smtbmc`` with yices: the base case and the induction step both pass).

.. list-table::
   :header-rows: 1

   * - block, tasks, engine
     - assumed
     - proved
   * - ``bnf_fifo_sync``: DEPTH/WIDTH 4/4, 2/3, 8/2; ``abc pdr``
     - reset in the first cycle
     - the Common cells page, "Formal proofs"
   * - ``bnf_arb_rr``: N = 2, 4, 5, 8; ``abc pdr``
     - reset in the first cycle
     - the Common cells page, "Formal proofs"
   * - ``bnf_credit_cnt``: MAX/INIT 5/3, 8/8, 16/0, 1/1; ``abc pdr``
     - legal take and give
     - the Common cells page, "Formal proofs"
   * - ``bnf_fifo_async``: DEPTH/WIDTH/SYNC_STAGES 4/2/2, 4/1/3; ``abc pdr``, ``multiclock
       on`` (8/1/2 proved once by hand, not a task: 682 s on a loaded machine)
     - two free clocks (any interleaving of their edges), one reset for both sides (the cell's
       rule), asserted in the first step and free afterwards; no metastability
     - ``a_wr_gray_step``, ``a_rd_gray_step``: each registered Gray pointer changes by at most
       one bit at an edge of its clock; ``a_count_bound``: words written minus words read
       (reference counters) never exceed DEPTH, so no write into a full FIFO and no read of an
       empty one; ``a_wr_room``, ``a_rd_word``: ``wr_ready`` only while fewer than DEPTH words
       are held, ``rd_valid`` only while one is; ``a_order_head``: a written word chosen by the
       solver is ``rd_data`` when its turn comes (order and value). Checker:
       ``bnf_fifo_async_chk``.
   * - ``bnf_buf_pool`` (slot credits): 16 slots, two free ports, two allocators with
       ``PROG_MAX`` 1 and ``AGE_LIMIT`` 2, and three allocators with ``PROG_MAX`` 3 and
       ``AGE_LIMIT`` 3; k-induction
     - allocation requests and frees free every cycle within the Buffer manager page's rules:
       ``n`` from 1 to 8, a progress request a read-pool request of at most ``PROG_MAX``
       slots, a free names a granted slot (a shadow bit per slot, set when it appears on
       ``agnt``, cleared when its free is accepted); write-barrier inputs free
     - ``a_grant_fresh``: a slot on ``agnt`` is not granted (no slot given twice);
       ``a_fs_not_granted``, ``a_fs_ag_differ``: the free stage holds no granted slot and not
       the slot on ``agnt``; ``a_slots_total``: free list + free stage + ``agnt`` + granted
       slots = ``BUF_SLOTS`` once the list is filled, the slots pushed so far during the fill
       (none lost); ``a_list_room``: the free list is never pushed while full;
       ``a_agnt_onehot``. Helpers: no slot in two free-list entries, or in an entry and the free
       stage, ``agnt`` or the granted set (pairwise, so that no proof step counts distinct
       values); the free list's count agrees with its pointers and flags; the grant sequence's
       slots are in the list; the fill writes slot ``i`` into entry ``i``. Checker:
       ``bnf_buf_pool_chk``.
   * - ``bnf_qm_intake`` (tag free list): 4 tags at a 128-bit AXI, 8 tags at 64 bits;
       k-induction
     - prefetch flags and data, dispatch ready, the staging window's flag and configuration
       free every cycle; a free names a held tag (a shadow bit per tag, set by the tag-table
       write that hands it out, cleared by its free)
     - ``a_tag_fresh``: a tag handed out is not held (no tag given twice); ``a_fly_not_held``:
       the tag between its grant and its tag-table write is not held; ``a_tags_total``: free
       list + in flight + held tags = ``NUM_TAGS`` once the list is filled (none lost);
       ``a_free_room``: the free list is never pushed while full. Helpers as for the pool.
       Checker: ``bnf_qm_intake_chk`` (with ``a_free_held``, the free rule that the proof
       assumes).

Run time (``make -j2 formal`` on the shared machine while other builds ran, 19 December 2026):
423 s, all 17 tasks proved; per task ``bnf_fifo_async`` 201 s (4/2/2) and 241 s (4/1/3),
``bnf_buf_pool`` 134 s and 178 s, ``bnf_qm_intake`` 4 s and 15 s, ``bnf_fifo_sync`` 5, 2 and
20 s, ``bnf_arb_rr`` and ``bnf_credit_cnt`` 2 s each. With one job slot per core the longest
task (about four minutes) sets the time. An earlier run with a DEPTH 8 task of the asynchronous
FIFO took 861 s, that task alone 682 s; it was removed from the file.

Planted faults, each in a copy of the tree (never in the product), each property checked alone
(the others turned into cover statements) so that each is seen to fail by itself; the pool and
free-list properties by a bounded check of 25 or 30 steps on the broken copy (an induction on a
broken design ends undecided, not failed), the FIFO ones by ``abc pdr``:

- ``bnf_fifo_async``: write pointer crossing in binary (``a_wr_gray_step``), read pointer
  crossing in binary (``a_rd_gray_step``), full flag a word late (``a_count_bound``,
  ``a_wr_room``), empty flag from the old read pointer (``a_count_bound``, ``a_rd_word``), a
  stored word corrupted by the pointer's wrap bit (``a_order_head``);
- ``bnf_buf_pool``: the free stage pushing its slot again and again (the entry helpers),
  the grant sequence not popping the free list (``h_ent_not_granted``, ``h_ent_not_ag``), the
  free stage overwritten while full (``a_slots_total``), one slot too many in the fill
  (``a_list_room``), ``agnt`` to every allocator (``a_agnt_onehot``), the ``agnt`` register
  loaded only at acceptance (``a_grant_fresh``), the free stage loaded from port 0's slot
  (``a_fs_not_granted``) or from the free-list head (``a_fs_ag_differ``);
- ``bnf_qm_intake``: the tag register loaded with the head's neighbour (``a_tag_fresh``,
  ``a_fly_not_held``), the free list not popped at a grant (``h_ent_not_held``,
  ``h_ent_not_fly``), the fill writing tag ``i/2`` (``h_ent_differ``), a free lost in the
  tag-table write cycle (``a_tags_total``), a fill that does not end (``a_free_room``).

The checkers' concurrent twins, each seen to fire in simulation on a copy with a planted fault
(``make test-fifo_async-w8_d4``, ``make test-buf_pool-aging-1``, ``make test-host_smoke_boot``):
``bnf_fifo_async_chk`` ``a_count_bound`` (full flag a word late, with the testbench's stop at
the first error turned off in the copy so that the overflow happens), ``a_wr_room`` (the same,
and ``wr_ready`` raised while ``wr_valid`` is low), ``a_rd_word`` (empty flag from the old read
pointer), ``a_rd_order`` (a read word corrupted by the pointer's wrap bit); ``bnf_buf_pool_chk``
``a_grant_fresh`` and ``a_slots_total`` (``agnt`` register loaded only at acceptance),
``a_fs_not_granted`` and ``a_fs_ag_differ`` (free stage loaded from the free-list head),
``a_agnt_onehot`` (``agnt`` to every allocator); ``bnf_qm_intake_chk`` ``a_tag_fresh``,
``a_fly_not_held`` and ``a_tags_total`` (the free list not popped at a grant), ``a_tags_total``
(a free lost in the tag-table write cycle). Not seen to fire: ``a_free_held`` (a rule of the
completion writer, no fault planted). The same faults left the unchanged tests passing where
the fault is not reached: the tag register loaded with the head's neighbour passes
``host_smoke_boot`` (its few commands never free a tag that is then handed out again) and the
free stage overwritten while full passes ``buf_pool`` ``aging`` (the stage never waits there);
the proofs fail on both.

Code-table writes around a job's acceptance
-------------------------------------------

Tests of page "Register file", "Code-table window" (the refusal and the units' acceptance are
one decision) and page "LDPC codec: formats and algorithms", "Code-table image". The bit-flip
unit testbench's ``bf_ctab_race`` (``make test-bf-<cfg>-bf_ctab_race-1``) runs the real
register file: for each offset ``k`` from -4 to +4 the decoder is idle with code 0 loaded, one
sparse job on code 0 is offered in cycle ``v`` and a CTAB_DATA write of code 0's header word 0
with ``n_b = 0`` has its setup phase in cycle ``v + k`` (the test checks that it reached that
offset). For ``k >= 0`` the write must be refused (PSLVERR, ERR_STATUS[9], no broadcast) and the
job, accepted in ``v``, must decode as the model predicts with the loaded code; for ``k < 0``
the write must be accepted, the job accepted no earlier than two cycles after the broadcast,
and its result that of a code not loaded (ok 0, iter 0, flips 0, no read request). After each
offset the header is written back (or ERR_STATUS[9] cleared); two more jobs follow. The
register file's bound checker asserts, in every test with a register file, that no broadcast
word meets a unit holding its code from its broadcast cycle to two cycles later, and that the
code is held meanwhile; the combiner's checker that no job is accepted while its code is held.

Runs (from random initial state with assertions on): boot-2ch and enterprise-8ch pass, each
with 5 writes refused and 4 accepted, 11 jobs checked. On the tree before the change (its RTL and checkers, this test and
the testbench top without the hold connection), run one offset at a time (``+offset=<k>``):
offsets -4 and +1 to +4 pass; offset 0 fails ("header word 0 with n_b = 0 accepted, expected
refused"); offsets -3, -2 and -1 fail in the column-major copy's checker ("read of code 0, which
is not loaded": the job was accepted before the word landed and kept reading the code after it).

Mutants
-------

The mutant check measures whether the tests catch faults of the kind a designer makes. It is the
make target ``make mutants`` (``dv/mutants/mutants.mk``, not yet part of the per-landing CI
command); ``make mutants MUTANTS=M03,M13`` runs some rows only.

Drawing. ``dv/mutants/draw.py`` lists the candidate lines of every ``rtl/**/*.v`` file at one
committed revision: the first line of each statement of logic (continuous and procedural
assignments, ``if``, ``else if`` and ``case`` conditions, case items), not comments,
declarations, module headers and port lists, instance connections, ``for`` loops, generate
conditions, the asynchronous reset test of a register block, lint sinks, elaboration checks or
the technology branch of a wrapper (the RTL holds no assertion code: the assertions are in bound
checkers). A condition, a case header and a bare case item are control; an assignment is control
when a word of its target's name (without the unit prefix and stage suffix) names a state, valid,
ready, request, grant, enable, counter, pointer, credit or sequence flag (the script's list),
datapath otherwise. The 6,459 candidates of revision ``6cba687`` (3,098 control, 3,361 datapath,
112 files) were shuffled once by ``shuf --random-source`` on a fixed byte stream (SHA-256 in
counter mode of a fixed seed string) and the first 15 control and the first 15 datapath lines in
drawn order were taken (they are the first 36 drawn lines). The draw is kept, not repeated: the
table ``dv/mutants/mutants.tsv`` is its record, and ``draw.py`` reproduces it from that revision.

Mutants. One per line, written before any run: an inverted or changed condition, an operator
swap, a changed constant or reset value, a wrong index or source, a dropped term. The table
gives for each row the file, line, class, old and new text, the configuration and the make
target of the existing suite that is run against it (a unit testbench where the unit has one,
boot-2ch where the line exists there; M05 runs at enterprise-8ch, where the write-back lane it
changes is not constant), the result, and a waiver reason (at most two rows).

Running. ``dv/mutants/run.py`` copies the tree with ``git archive`` into
``$(BUILD)/mutants/<id>`` (the product files are never edited), checks that the row's line holds
exactly the old text and replaces it, builds the test's simulation models in the copy and runs
the test under a wall-clock limit. First every test named in the table runs on an unmutated copy
and must pass. A row is KILLED when its test fails (including the testbench's cycle watchdog),
SURVIVED when it passes, ERROR when the copy, the edit or the build fails or the wall-clock limit
is reached. The check fails on any ERROR and on any survivor that is not waived.

Results. First run of all 30 rows (``make mutants`` at revision ``3b8236f``, two rows at a time,
``JOBS=2``): 26 killed, 4 survived (M03, M13, M18, M29). The survivors:

- M03 (``bnf_chseq_done``: the multi-plane flag of an immediate suspend or resume done set to 1):
  the scheduler takes such a done as two halves of which neither ends an entry, so the
  top-level behaviour changes by a cycle only, but the done breaks the Interfaces page (``mp``
  names a multi-plane operation). The channel-sequencer smoke test now checks the ``mp`` of every
  done against its operation (``bnf_flash_smoke_done_mp.svh``), and kills it.
- M13 (``bnf_sched_rpt``: the first half of a multi-plane done also ends the die's busy state):
  ``sched_pair`` never fills the done FIFO between the two halves, and its sequencer keeps the
  context busy while a done waits. The new unit test ``sched_pair_done`` holds the done sink,
  shows the context free while the done waits (as the Channel sequencer page allows) and requires
  the die's next operation after the second half (Die scheduler page, P5); it kills it.
- M18 (``bnf_ldpc_ms_node``: every circulant shift of the min-sum decoder lowered by one): waived
  as equivalent. The shift is used for both rotations of a layer, so each check row of a block
  row meets the columns of its neighbour row with the true shift: the same checks, renumbered
  within the block row; every boot-2ch min-sum unit test run against it passed bit-exact against
  the codec model. The argument is the table's; no eqy or mcy proof (the check-message state is
  permuted, so there is no state matching for eqy).
- M29 (``bnf_chseq_die``: a pending resume dropped from ``cs_ctx_busy``): the smoke test's
  driver did not look at the flag. The smoke test now requires ``cs_ctx_busy`` high from the
  second cycle after an accepted ``OPK_RESUME`` until the resume's done
  (``bnf_flash_smoke_ctx_busy.svh``), and kills it (the row's line re-pointed after the flag
  was made to count a resume in the op register; the kill not run again since). The bound
  checker ``bnf_chseq_die_chk`` checks the second cycle for every operation but a suspend; on
  the tree before that change the smoke test at boot-2ch fails with it (``a_ctx_busy_cycle``
  after kind 9, and ``cs_ctx_busy low 2 cycles after its OPK_RESUME``), and passes after it
  (814 resume cycles of the flag checked).

Second run of all 30 rows with those tests (``make mutants`` at revision ``5f1ed5f``, two rows
at a time, ``JOBS=2``, on a machine shared with other builds and a synthesis, about 45 minutes
with the baseline runs): every baseline test passed; 29 killed, 0 survived, 1 waived (M18), 0
errors; ``mutants: passed``. The table's result column is this run's. ``sched_pair_done`` passes
at both configurations on the unmutated tree, and so does the channel-sequencer smoke test with
its two new checks (167 dones and 793 resume cycles checked at enterprise-8ch).

The first version of ``sched_pair_done`` drove its sequencer hooks from a forked process; with
that fork in the testbench package, ``sched_random`` seed 3 at enterprise-8ch failed its rule 6
check (a channel idle for 33 cycles, one past the bound of ``2 * NUM_CH + 16``) although no line
of that test changed: the simulation's process structure changes its random stream. The test
now runs its own phase loop without a fork, and every scheduler unit test passes at both
configurations (22 runs each). The rows on the scheduler testbench (M13, M22, M23, M25) were run
again on that tree (``make mutants MUTANTS=M13,M22,M23,M25``): all four killed. That rule 6 sits
one cycle from failing on another random stream is not yet understood.

Third run, on the tree of this release after the last merges (``make mutants``, two rows at a
time, ``JOBS=2``, on a machine shared with a synthesis): every baseline test passed; 26 killed,
1 waived (M18), 3 errors (M10, M15, M24: their lines had moved with later changes of their
files, so the old text was not at the table's line). Those three rows were re-pointed to the
same statements' new lines (the table's header lists every re-pointed row) and run again
(``make mutants MUTANTS=M10,M15,M24``): all three killed. So on this tree 29 rows are killed
and one is waived.

Fourth run, on the tree of this release with the rebuild engine, the outer BCH read path and
the read-level sweep merged (``make mutants MUTANT_PAR=3 JOBS=2``, on a fresh clone, 21 minutes
of wall time beside other jobs), after M07, M08, M10, M14, M15, M19, M26 and M30 were re-pointed
to their statements (the table's header): every baseline test passed; 29 killed, 0 survived, 1
waived (M18), 0 errors.

Gate-level run
--------------

``make gls`` (``dv/gls/gls.mk``) simulates the synthesized netlist of boot-2ch, the whole
``bnf_top`` as ``make synth SYNTH_CFG=boot SYNTH_MODE=top`` writes it
(``build/synth/bnf_top/results/asap7/bnf_top/base/1_2_yosys.v``; ``GLS_NETLIST`` names another).
It is not part of the per-landing CI command (its run time is given below). How to run::

    make gls                         # the reset check, then every test of GLS_TESTS
    make gls-xcheck                  # the reset check only (Icarus)
    make gls-cells                   # the netlist rewritten for Verilator (Yosys)
    make gls-tb                      # the top-level testbench built against it (Verilator)
    make gls-top-program_read        # one top-level test against the netlist (Verilator)

Netlist forms. The two parts simulate the same netlist in two forms:

- the reset check (Icarus) simulates the netlist as synthesized, each standard cell an instance
  of the platform's own Verilog model, read where it lies
  (``$FLOW_HOME/platforms/asap7/verilog/stdcell``: the ``*RVT*.v`` files and ``empty.v``). The
  requirements ask for the synthesized netlist started from X in Icarus, and these models are
  the platform's four-state view of each cell (user-defined primitives for the flops), so the
  X that leaves reset or not is the cells' own;
- the top-level tests (Verilator) simulate the netlist rewritten by ``make gls-cells``: each
  cell replaced by the logic function of its Liberty view, flattened into one module of assigns
  and always blocks (``dv/gls/gls_cells.ys``, below). Verilator did not finish verilating the
  cell-model form (one module instance per cell, 475,232 of them, with specify blocks and
  primitives): stopped unfinished after 92 minutes at 5.0 GB, and after 39 minutes with module
  inlining off. Verilator is two-state, so the cells' X behaviour is not what this part checks;
  each flop keeps a random start value (``--x-initial unique``).

Both forms are zero-delay (the cell models' specify blocks are ignored, the Liberty form has no
timing): the runs check the netlist's function, not its timing.

Models. The fakeram7 and fakeregfile macros are black boxes of the flow, in both forms; the
project's own simulation models (``dv/gls/fakeram``) were written from the macros' pin lists and
timing arcs in the platform's Liberty and LEF views: one read/write port (``ce_in``, ``we_in``,
``addr_in``, ``wd_in``, ``rd_out``) or one write port with a bit mask and one read port, each
sampled at its rising clock edge. The views give no read-during-write or hold behaviour, so the
models make every such output X: a word never written, the read output after a write or an idle
cycle, a read of the word written at the same edge, and every word that an unknown enable or
address may have written (in Verilator's two-state simulation each X is a random value). The RAM
wrappers keep their own copy of a read (Common cells page, "RAM wrappers and the ASAP7
mapping"), so the design must never use those values. (The unit test of the wrappers' ASAP7 path
uses the two-state models of ``dv/common``, which scramble the output where these give X.)
``gls-netlist`` fails, with the command to run, when the netlist is missing; it also fails when
the netlist is not boot-2ch (port widths of ``phy_clk``, ``m_axi_wdata`` and ``phy_ce_n``), or
when it instantiates a macro without a model; it counts the netlist's cells. ``gls-xcheck``
fails when a cell model is missing.

Reset from X (``make gls-xcheck``, Icarus, four-state, ``dv/gls/bnf_gls_xcheck_tb.v``). Every
flop and macro word starts X; no random initial state. The top of its own drives the core clock
(2 ns) and both PHY clocks (5 ns, own phases), holds ``rst_n`` and ``phy_rst_n`` low from time
zero for 40 core cycles and releases them; every input is known and idle (APB idle, no AXI
ready or response, no PHY data, every ready/busy line high, ``test_mode`` low). From the fourth
core cycle of the reset to 2,000 core cycles after its release, every control output must be 0
or 1 at each falling edge of its clock, and the run fails naming each output that was X or Z
with its first cycle. Control outputs, from the port list (Interfaces page): the APB handshake
and response ``pready`` and ``pslverr``; the AXI handshakes ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid`` and ``m_axi_rready``; the interrupts
``irq_cmpl`` and ``irq_err``; per channel the PHY pins ``phy_cle``, ``phy_ale``, ``phy_wen``,
``phy_ren`` and ``phy_ce_n`` (19 signals, 21 bits). Not control, so counted and printed but not
failed: ``prdata`` (read only with ``pready`` and ``psel``), the AW and AR address and
attribute fields, ``m_axi_wdata``, ``m_axi_wstrb`` and ``m_axi_wlast`` (each read only while
its valid is high; the AXI protocol checker fails an unknown payload under valid in the
top-level runs), and ``phy_dout`` (read by the dies only with a strobe). Two runs of the same
top against the RTL (Icarus, the boot-2ch parameters, the RTL in place of the netlist, made by
hand in the build folder): with the reset as above it passed; with the core reset never asserted
it failed and named the seven core-clock control outputs, X from the first checked cycle, so
the check can fail.

Result on the netlist of the RTL at revision ``956feea`` (``make synth SYNTH_CFG=boot
SYNTH_MODE=top`` on a clean copy of that revision; 475,232 standard cells and 218 macros, 70
``fakeram7_128x64``, 19 ``fakeram7_256x32`` and 129 ``fakeregfile_128x64``, counted by
``make gls-netlist``): ``make gls-xcheck`` passed, no control output X or Z from core cycle 4
to 2,040; every sample of the data outputs had an X bit (the datapath registers behind them
are not reset, and nothing was loaded). Icarus build 125 s, run 693 s, on the shared machine
(load average about 20 on eight cores).

Netlist for Verilator (``make gls-cells``, Yosys, ``dv/gls/gls_cells.ys``). The build links
the inputs into ``build/gls/cells``: the platform's standard-cell Liberty files of the
libraries the netlists use (AO, INVBUF, OA, SIMPLE and SEQ, RVT, typical corner: a cell's
function is the same in every corner's view; ``GLS_LIB_DIR``), the fakeram7 and fakeregfile
Liberty files and the netlist. Yosys reads the standard cells with ``read_liberty
-ignore_miss_func``, so that each cell becomes a module of its function in Yosys's internal
gates and each flop cell one flop with its asynchronous reset or set as the Liberty ``ff``
group gives it; the macros with ``-lib``, as black boxes (they simulate through
``dv/gls/fakeram``, as in the reset check). Then ``hierarchy -check`` on ``bnf_top``,
``flatten``, ``opt_expr``, ``opt_dff -nodffe -nosdff -keepdc`` (it removes a reset or set input
tied inactive; with ``-keepdc`` it keeps a flop whose input is constant, so that flop still
starts random, and it adds no enables or synchronous resets), ``opt_clean``, ``check -assert``,
and the module is written as ``bnf_top_netlist`` (``write_verilog -noattr``) with no initial
values. The conversion fails, so no cell is dropped in silence: on a cell whose Liberty view
lacks the function of an output (``-ignore_miss_func`` leaves such a cell unread, and the
hierarchy check then fails on its instances), on any cell other than the macros left after
flattening, on an undriven wire, and (``gls.mk``) when the flops written are not exactly as
many as the netlist's flop cells. Of the five libraries only the clock-gate cells (``ICGx1``
to ``ICGx8DC``, ten cells of SEQ, whose output function is a state table) have no function;
the netlist has none of them. A netlist of two cells, one of them ``ICGx1``, fails the
conversion at the hierarchy check, which names the cell; so does a cell of no library. It runs
again only when the netlist, its path or the script changed.

Checks of the conversion, run by hand in the build folder before the whole netlist (their
comparison tops are not part of the project). Cell by cell, Icarus: each of the 47 cell types
of the boot-2ch netlist in its platform model beside its Liberty form as Yosys reads it; the 45
combinational cells over every input value, no mismatch; the two flops (``DFFHQx4``,
``DFFASRHQNx1``) over 20,000 random steps that each change one input (clock, data, reset or
set), every known output of the model equal. Changing two inputs at once gives mismatches that
are races of the two models, not of the function: data with the clock edge, and
``DFFASRHQNx1`` with both asynchronous inputs released together, where the platform's
primitive takes them one after the other; no ``DFFASRHQNx1`` of the netlist has both on
non-constant nets (each has one tied high). Small block: the 477-cell netlist of a wrapper holding a
synchronous FIFO (8 bits, 4 deep), a two-port RAM of 128 x 64 on ``fakeregfile_128x64`` and a
one-port RAM of 256 x 32 on ``fakeram7_256x32`` (Yosys with the ASAP7 Liberty files, abc
mapping), in its cell-model form and converted by the script above, side by side in one top
with the same random inputs for 40,000 cycles and resets at the start, in the middle and at
random. Icarus, four-state: every output bit that is known in the cell-model form must be equal
in the converted form; seeds 1, 2 and 3 compared 4,143,472, 4,148,040 and 4,146,744 bits with
no mismatch (the unknown bits, about 2%, are the macro models' X reads). The same top with one
AND of the converted form changed to an OR: 19,132 and 18,601 mismatches (seeds 1, 2), so the
comparison can fail. Verilator (``--x-assign unique --x-initial unique``,
``+verilator+rand+reset+2``, seeds 1 to 6), where the two forms start from different random
states: the FIFO's flags after the first reset and its read data while not empty matched on
every cycle (about 360,000 bits per seed; the RAM outputs are not compared there, as the
macro models' X reads give different random values in the two forms).

Top-level tests (``make gls-top-<test>``, Verilator). The testbench ``bnf_tb`` of the top-level
tests is built (``make gls-tb``) with ``BNF_GLS`` and the converted netlist behind a gate-level
shell of ``bnf_top`` (``dv/gls/bnf_top.sv``: the RTL's parameter and port list, every parameter
checked at elaboration against the netlist's configuration, every port wired to the netlist,
which the conversion names ``bnf_top_netlist``). Random initial state as at RTL (``--x-assign unique
--x-initial unique``, ``+verilator+rand+reset+2``, the test's seed), assertions on, the same
environment, reference model, scoreboard and watchdog. The tests of ``GLS_TESTS``:
``program_read`` (seed 1) and, for the recovery ladder, ``suspend_soft`` (seed 34), the shortest
top-level test that walks the whole ladder at boot-2ch: one codeword read while an erase of
its die is suspended fails bit-flip (tier 0), hard min-sum (tier 1) and every one of the
default four retry steps (tier 2) and is corrected by soft min-sum on three reads (tier 3);
the scoreboard checks its completion, decode summary and data, and the test its eight array
reads, offsets and the one suspend and resume. (``recovery_tiers`` runs 543 s at RTL; no
part of it is run here.) A run fails on a test failure, a build failure, a missing result line
or ``GLS_TIMEOUT`` (5,400 s).

Status on the netlist of revision ``956feea`` above (20 December 2026, the shared machine with
other builds and test runs, load average about 11 on eight cores; ``GLS_NETLIST`` set to that
netlist, ``JOBS=2``). That revision predates the rebuild reads of the cross-die XOR engine and
their parameter ``RB_PAR``, which the testbench now passes to ``bnf_top``: the gate-level shell
takes it, checked at boot-2ch's value (2) like the others, and the netlist has no logic for
it; neither test makes a rebuild read.

.. list-table::
   :header-rows: 1

   * - step (make target)
     - result
   * - conversion (``make gls-cells``)
     - passes: ``MEASURE gls_cells_time 186 s, peak memory 5249 MB``; ``MEASURE gls_cells_gates
       1089836 internal gates and flops, 68262 of them flops (from 68262 flop cells)``; 218
       macros left as black boxes; no cell without a function in the netlist
   * - testbench build (``make gls-tb``)
     - passes: ``MEASURE gls_tb_build_time 979 s: Verilator 356 s, C++ compile 623 s``; peak
       memory of the largest process (GNU time) 5,813 MB (Verilator), 1,670 MB (one C++
       compile, two at a time); the summed resident memory of the build, sampled every 10 s,
       at most 5,831 MB; 196 MB of C++ in 591 files
   * - ``program_read`` (``make gls-top-program_read``, seed 1)
     - passes: ``MEASURE gls_program_read_time 49 s``; 2 completions, 8 sectors and 1 page
       checked, 110,017 core cycles (as at RTL)
   * - ``suspend_soft`` (``make gls-top-suspend_soft``, seed 34)
     - passes: ``MEASURE gls_suspend_soft_time 353 s`` (338 s of processor time, against 91 s
       at RTL); 3 completions, 1 sector and 1 page checked, 8 array reads checked, 602,010 core
       cycles (as at RTL)
   * - reset check (``make gls-xcheck``, the cell-model form)
     - passes, as before: no control output X or Z from core cycle 4 to 2,040; ``MEASURE
       gls_xcheck_time build 43 s, run 347 s``
   * - the whole (``make gls``, after the steps above, so with the conversion and the build up
       to date)
     - passes: ``gls: 3 passed, 0 failed``, 17 minutes 3 seconds of wall clock, from 09:57 UTC
       with the CI command's run on the machine from 10:00: reset check build 48 s and run
       324 s, ``program_read`` 125 s, ``suspend_soft`` 522 s (the same results as above)

So a clean ``make gls`` takes about 3 minutes of conversion, 16 minutes of build and 10 to 17
minutes of runs on this machine; it is not part of the CI command.

The tests can fail on a faulty netlist: a copy of the netlist with one inverter added before
the flop of bit 6 of the DMA's host-write address (``u_dma.u_s2h.ds_aw_addr[6]``), converted
(475,233 cells, the same 68,262 flops) and built in a build folder of its own (``make gls-tb
BUILD=...``: ``MEASURE gls_tb_build_time 991 s: Verilator 327 s, C++ compile 664 s``,
``MEASURE gls_tb_build_peak_memory Verilator 5813 MB, C++ compile 1670 MB``), fails
``program_read`` at core cycle 89,348: the AXI protocol checker reports an AW burst at
``0x20005fe8`` of 11 beats crossing 4 KiB. A first try of this check, with that flop's input
tied to 1, stopped at the conversion: the logic that had fed the input, one flop among it, was
left without a load and removed, and the flop count check failed (68,261 flops against 68,262
flop cells); so that check also fails on a netlist with a flop that nothing reads.

The build of the testbench against the cell-model form was stopped unfinished after 92
minutes of wall clock, still verilating (55 CPU minutes on the loaded machine, 5.0 GB
resident, no C++ written yet), and a second one with ``GLS_VL_FLAGS=-fno-inline`` after 39
minutes (18 CPU minutes): that form is not used for the top-level tests. What was
run of the testbench side before the netlist: the same build with ``BNF_GLS`` and the
gate-level shell, with the RTL instead of the netlist behind a module named
``bnf_top_netlist`` (made by hand in the build folder): ``program_read`` (seed 1, 110,017 core
cycles) and ``suspend_soft`` (seed 34, 602,010 core cycles) passed with the checks below left
out, ``crc_miscorrect`` (seed 32) passed, and ``wcrc_err`` (seed 24), whose step looks for its
codeword in the buffer RAM, failed with that step's reason, as it should.

Checks left out at gate level, because they read names inside ``bnf_top`` that a flattened
netlist does not have:

- every checker bound to a unit inside ``bnf_top`` (``dv/checkers/checkers.f``: the common
  cells', the units' and the RAM wrappers' checkers), and the PHY protocol checker
  ``bnf_phy_protocol_chk``, which follows slot grants and frees inside the top as well as the
  pins. Kept: the AXI and APB protocol checkers, which read the ports only;
- the decoder monitor ``bnf_dec_mon``: no per-codeword records, so the scoreboard leaves out
  its comparison of each codeword's decoder runs (success, iterations, flips), read attempts,
  re-read requests and codeword report with the model's decode history, and
  ``bnf_test_rcv_base`` its check that the monitor saw events (``bnf_dec_track::MON_BOUND``).
  Kept: the completion entries (status, decode summary of word 1, failed-codeword mask), the
  sectors and records in host memory, the page images on the dies, and the die's array reads
  with their offsets and feature bytes against the model;
- the ones-count monitor ``bnf_ones_mon`` (read-level tracking tests only);
- the PHY bus probes (``bnf_bus_probe_if``) and the bus engine's execute flag of the PHY
  interface, read only by the PHY bus monitors' idle classes of the throughput tests; they stay
  undriven and low;
- test steps that read internal signals (``buf_find_slot`` and ``buf_flip_bit`` of
  ``bnf_test_base``, the watches of ``ctab_window``, ``read_throughput``,
  ``bnf_test_phy_busy_base`` and the program-gap monitor, ``abort``'s re-read stage and
  ``multiplane_program``'s CRC pair): under ``BNF_GLS`` each fails its test with that reason,
  so those tests do not run at gate level.

