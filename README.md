# Basalt-NFC

An eight-channel NAND flash back-end controller IP with a tiered quasi-cyclic LDPC codec, in
Verilog-2005 (RTL) and SystemVerilog (testbench and bound checkers). It takes commands from four
submission rings in system memory over an AXI4 master, schedules them on up to 32 dies, corrects
2 KiB sectors with bit-flip, hard min-sum and soft min-sum decoding, and writes completions to one
completion ring. Registers sit behind APB4. The specification is in `doc/` (start at
`doc/index.rst`).

```
   APB4 --> regs --> irq_cmpl, irq_err            AXI4 master (fetch, completions, DMA)
              | cfg                                          ^
              v                                              |
   qm (rings, tags, completions) --cmd--> sched (die table, class queues, same-block order)
     ^                 ^                         | die ops
     | cw reports      | staged, slot frees      v
    rcv (tiers) <---- dma <--> buf (slot banks, credits) <--> chseq x N --> phy adapter x N --> PHY
     | jobs                        ^                          (micro-sequencer)  (phy_clk[c])
     v                             |
    codec: encoder, bit-flip x NUM_BF, soft-read combiner, layered min-sum
```

## Build and test

    make -k lint test elab formal   # the test command; .ci/run installs what it needs and
                                    # runs it with make -j (one job slot per core)

- `make lint`: Verilator `-Wall` on the RTL, Verilator `-Wall` on the top-level testbench with
  the RTL and every bound checker, Verilator `-Wall` on every unit testbench model with the
  sources, defines and parameters of its own build (read from the build's `make -n`), and slang
  on the RTL with every bound checker, per configuration; Verible format check of every RTL and
  testbench source (waivers with their reasons in `lint/verilator.vlt`,
  `lint/verilator_tb.vlt`, `lint/verilator_unit.vlt`, `lint/slang.flags`); the register
  header and driver of `sw/` compiled as C99 with every warning an error.
- `make test`: every self-checking unit, model and top-level test; prints `N passed, N failed`
  and the `MEASURE` lines. Tests listed in `dv/known_failures.txt` run but do not fail the target.
  The simulation models build and the tests run in one make with `JOBS` job slots (default:
  the number of cores), longest test first; each test's output is in `build/logs/<test>.log`.
- `make elab`: Yosys (`read_slang`) reads the design per configuration and checks for latches,
  combinational loops, undriven and multiply driven nets (`syn/elab.ys`).
- `make formal`: SymbiYosys proofs, one make target per task: the synchronous and
  asynchronous FIFOs (the latter with two free clocks), the round-robin arbiter, the credit
  counter, the buffer manager's slot credits and the queue manager's tag free list (no slot or
  tag given twice, none lost); fails on any task that is not proved (the Test plan page,
  "Formal proofs").
- `make coverage`: line and branch coverage of the RTL over the suite's tests on coverage
  models of their own, per unit and in total against 90%, with the exclusions of
  `dv/coverage/exclusions.txt` and the covergroup total (the Test plan page, "Code coverage";
  not yet part of the CI command).
- `make mutants`: the 30 one-line RTL faults of `dv/mutants/mutants.tsv` (deliberate test
  bugs, drawn with shuf; the Test plan page, "Mutants"), each applied to a copy of the tree and
  run against its test (not yet part of the CI command).
- `make synth`: the OpenROAD flow's synthesis on ASAP7 of each unit of enterprise-8ch and static
  timing at the slow and fast corners before placement (`syn/`, the Integration page, "Synthesis
  and timing"); `FLOW_HOME` names the flow. Not part of the CI command.
- `make pnr`: the OpenROAD flow on ASAP7 lays out boot-2ch unit by unit through detailed
  routing, every module that `bnf_top` instantiates once (`PNR_UNITS`, by default the units of
  `make synth`), one unit at a time, and reads the routed timing at both corners, the router's
  DRC and antenna checks, area and power (`syn/pnr.mk`, the Integration page, "Layout"); it
  fails while any unit of `bnf_top` has no layout, also when `PNR_UNITS` names fewer. Not part
  of the CI command.
- `make gls`: the gate-level run of boot-2ch on the netlist of `make synth SYNTH_CFG=boot
  SYNTH_MODE=top` (run that first; `GLS_NETLIST` names another): the reset check from unknown
  state in Icarus with the ASAP7 cell models and the project's fakeram models (`make
  gls-xcheck`), then the top-level testbench against the netlist (`program_read`,
  `suspend_soft`; the Test plan page, "Gate-level run"). Not part of the CI command (it runs far
  over ten minutes).
- `make test-<name>` runs one test; `make list-tests` lists them.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys, g++, Python 3 with
NumPy and galois.

## Layout

`rtl/` (one folder per unit, `rtl/include` shared encodings and the two configurations,
`rtl/common` common cells, `rtl/bnf.f` the file list), `dv/` (`tb` and `env` top-level
environment, `model` reference models, `tests` top-level tests and generated code tables in
`tests/cases`, `checkers` bound SVA checkers, `unit` unit testbenches, `formal`), `doc/`
(specification), `syn/` (SDC, elaboration script, the flow's design configuration, synthesis,
layout and timing scripts), `lint/`, `sw/` (register header and driver).

## Configurations

| | enterprise-8ch | boot-2ch |
|---|---|---|
| channels x dies | 8 x 4 | 2 x 2 |
| tags, prefetch per ring | 64, 8 | 8, 4 |
| AXI data width | 128 | 64 |
| bit-flip, min-sum decoders | 2, 1 | 1, 1 |
| circulants per cycle | 2 | 1 |
| Z, block columns x rows (densest code) | 128, 144 x 14 | 32, 576 x 56 |
| resident codes | 4 | 2 |
| buffer slots, banks | 128, 4 | 16, 2 |

Each configuration is a localparam file in `rtl/include`; the build turns it into parameter
overrides of `bnf_top`.

## Release 1.0

The VERSION register reads 1.0 (`BNF_VERSION_VALUE` in `sw/bnf_regs.h`). Release 1.0 is the first
release's feature set: the queue manager, AXI master, die scheduler (suspend and resume, multi-plane
pairing, cache-read chaining, reads bound behind programs and erases), channel sequencers and PHY
adapters, buffer manager and DMA, the codec (encoder, bit-flip, soft-read combiner, layered min-sum,
recovery ladder) and the register file, at both configurations, with the figures of "Measured
results" (each with the make target that measured it) and the list of "Known issues". The tree also
carries the next release's units, wired into `bnf_top` and tested at the top level but not part of
1.0's scope: cross-die XOR parity with rebuild reads, the outer BCH code with its read path, and
read-level tracking with the sweep command. Sign-off state of 1.0: `make lint`, `make test`, `make
elab` and `make formal` in the CI command; `make synth` of enterprise-8ch and of boot-2ch unit by
unit with the unit-port budgets of `syn/bnf_top.sdc` (setup met at both corners in every unit at
boot-2ch and in every unit but `bnf_sched` at enterprise-8ch, whose run did not finish; hold missed
before clock-tree synthesis by 30 ps at macro pins of `bnf_ldpc_ms` and, at enterprise-8ch,
`bnf_qm`); `make pnr` of 4 of the 18 boot-2ch units (each routed clean, no negative slack); `make
gls` on a boot-2ch netlist of an earlier tree; `make mutants` on an earlier tree (29 killed, one
waived; the rows whose lines moved since are re-pointed, and only those of the last changes run
again: M22 and M23, then M11, M13, M15, M22 and M29 after the suspend withdrawal: killed);
`make coverage` complete at boot-2ch on an earlier tree and not run at enterprise-8ch (see "Known
issues").

## Features as they stand

- Queue manager: four submission rings with tail doorbells, prefetch of up to 8 descriptors per
  ring in multi-descriptor bursts, weighted ring arbitration, tag table with free list and per-ring
  reserve, descriptor validation, a staging queue of one entry per tag (a program waiting for its
  host data holds only its tag) with a window of 8 staging jobs (while it is full, a ring whose
  oldest descriptor is a program waits and the other rings' descriptors are taken in, so a host
  read with a reserved tag is never held back by programs), out-of-order completion ring with
  phase bit (taken when the entry issues) and full-ring backpressure, fetch-error completions,
  abort by command id.
- AXI master: descriptor fetch, DMA reads and writes, completion writes; INCR bursts of at most
  16 beats inside 4 KiB, 16 IDs by source, per-source outstanding limits, SLVERR/DECERR routed to
  the owning command, register slices on all five channels.
- Die scheduler: die state table, per-die class queues (host read, background read, write,
  erase/maintenance), same-block submission order (across rings, the order in which the block
  takes commands in, not that of the doorbell writes), reads first with aging of background
  reads, writes and erases (an aged head before every head of its die accepted after it, the
  oldest first), two-level pipelined arbitration (the channel's round robin moves on an issue
  or leave only, so a dropped decision keeps its die's turn), program staging, re-read entries
  for the
  recovery controller, offline dies and die reset; program and erase suspend for reads (one
  suspend per operation, resume by read count, time or no read waiting, retry and soft re-reads
  served while suspended, a suspend that crosses the operation's completion; a suspend decided
  while the operation is still in its data-in or first cycles is withdrawn by the sequencer,
  with no command sent and the operation's one suspend kept for a later read, when no read waits
  for the die by the time the command could go to the bus (an aborted read at a queue head is no
  waiting read; `suspend_read_left`, `sched_susp_left`, the channel sequencer's smoke test);
  after a suspended
  operation ends, the reads accepted up to then go before any program or erase, later ones
  do not hold the die's aged programs and erases back); multi-plane pairing over a
  four-entry window of each queue (one window walker per channel), with a bounded hold of a
  staged program head while its plane partner stages (`SCHED_CTRL.pair_hold`), and a partner
  that waited for its predecessor paired once the predecessor's done releases it (sequential
  pages of a block pair queued at once); cache-read
  chaining (first, next, last) per die, reads of one block released at their predecessor
  read's issue so that they chain, the chain successor's row sent with each chained read; a
  command aborted while it is being issued, or aborted behind its queue's head, never reaches
  its die; a program or erase waits until every earlier read of its block has closed (no
  codeword left in recovery, so a re-read never reads an erased or reprogrammed page), and a
  read behind a queued or running program or erase of its block waits in that entry's queue
  (so it holds back no other read and no suspend), and that
  operation goes next on its die, ahead of any other program or erase, none of which is
  issued there until the read has been (dependency mode, taken from anywhere in the queue); the
  sequencers' dones enter a two-word FIFO per channel before the done arbiter; re-reads go to
  the front of their queue, behind the re-reads already there; a first read that gives its
  die back (refused its slots while a re-read of the die is queued) is requeued at its queue's
  head, behind those re-reads, reads its page again later, and no first read of the die is
  issued until the die's queued re-reads have been; re-reads heading the background-read
  queue go before first reads.
- Channel sequencer and PHY adapter per channel: micro-programs for reset, read ID, read status
  (70h, 78h), get/set features, page read, page program, block erase, multi-plane program, read
  and erase (11h, 32h, D1h, 06h-E0h column changes, per-plane status by 78h), cache reads
  (the array reads ahead the chain's next row, by 31h or 00h-address-31h, while the cache
  register's page is output; 3Fh ends the chain, also before an operation that finds a chain
  left open), vendor suspend and resume; register-held timing parameters;
  ready/busy watching or status polling; busy time-out with die reset and retry (also during a
  cache read and while an operation is suspended); per-die state of both engines for software;
  asynchronous FIFOs to the PHY clock, randomizer, gearbox, write-path CRC-32 check (a
  mismatch in either plane of a multi-plane program resets the die and fails both commands;
  every program slot frees as its codeword leaves the buffer); two slot-request lanes per
  channel (first reads; re-reads and soft reads of recovery contexts); a first read whose
  reservation is refused while a re-read of its die waits withdraws it and gives the die back
  (requeue report); a program whose close of a chain left open takes the die offline frees its
  staged slots.
- Buffer manager and DMA: banked one-port slot RAMs with per-bank arbiters, slot credits with a
  read pool, aging of allocation requests and a reserve for the re-reads of waiting recovery
  contexts (so a large request is not starved and the hold cannot deadlock the pool), program
  staging that leaves the read minimum on top of that reserve (so a first read that holds a die
  fits whatever dies the staged programs wait for),
  host-to-slot with CRC-32 insertion, slot-to-host with CRC-32 check, in any order.
- Codec: code-table copies written by broadcast, encoder (two circulants per cycle at
  enterprise), bit-flip decoders, layered offset min-sum decoder with two codewords in flight and
  hazard forwarding, soft-read combiner, recovery controller (bit-flip, hard min-sum, retry
  ladder, soft decode); an abort stops a bit-flip ingest's reads and ends a min-sum load at once,
  and a decode at its next pass or iteration boundary; the min-sum decoder's code-table copy
  rejects a code it cannot decode (CTAB_STATUS), and a job on a rejected or never-loaded code
  ends at once (the combiner streams nothing for a never-loaded one; its decision at its
  acceptance reaches the min-sum decoder with the pair, so a code-table write between the two
  units' acceptances cannot split it); a code-table write and the units' job acceptance are one
  decision (the write is decided in its one APB wait state, and no job of its code is accepted
  until the word is in every copy; `make test-bf-boot-bf_ctab_race-1`); one code-table rule
  (`rtl/include/bnf_ctab_rule.vh`) shared by every copy and the register file: a code that fails
  it is not loaded (CTAB_STATUS shows it rejected) and its commands complete INVALID.
- Outer BCH code (`rtl/bch`, in `rtl/bnf.f`): GF(2^15) with x^15 + x + 1, t from 0 to 8 (4 at
  boot-2ch, `BCH_T_MAX`) per code in header word 2 of the code table, kept and checked by the
  register file (BCH_STATUS); one BCH-enabled code per configuration (131 + 13 block columns
  of 128 bits at enterprise-8ch, 524 + 52 of 32 at boot-2ch), generated and checked with the
  resident codes; the parallel-LFSR encoder runs in the DMA's write path after the CRC insertion
  and writes the parity word (`make test-top-bch_write-<cfg>`). Read path in `bnf_top`
  (`bnf_bch_rd`): syndrome checks on each bit-flip decoder's ingest and write-back and on the
  min-sum decoder's write-back (which now also writes at its iteration limit), a result stage
  per decoder, inversionless Berlekamp-Massey, Chien search of 16 (4) positions per cycle, one
  shared correction engine with a 4-job queue and single-word read-modify-write on the buffer's
  agent port `bc`; the recovery step (engine success: to the DMA with the "corrected by BCH"
  flag, completion word 1 bit 13, error log bit 87; failure: the decoder's next tier) and
  BCH_CTRL, BCH_SYN_NZ, BCH_CORR, BCH_FAIL, BCH_BITS (`make test-bch` for the units; the Outer
  BCH code page). The reference model runs the same BCH step on the decoders' hard decisions
  (`bnf_tlm_bch`, with the C++ BCH model); top-level tests `bch_write`, `bch_read_smoke`,
  `bch_floor` (the same sectors read with BCH off and on at low iteration limits) and
  `bch_miscorrect` (a BCH miscorrection, a zero syndrome and too many errors, each caught as
  uncorrectable by the CRC or the engine).
- Read-level tracking (`rtl/rlt`, in `bnf_top`; the Read-level tracking page): ones count of the
  raw read words of every codeword on its report from the PHY adapter's read path;
  tracked-offset table per die and block group (16 groups, flops, one table per channel in the
  sequencer) looked up as the sequencer takes each read; tracked first reads send the sweep-list
  set of their entry and the retry ladder starts at its neighbours, through the existing offset
  step (set features only when the die's set differs); update on retry success (register
  enable); registers at 0x0E00 (sweep list, enables, table access through RLT_TRK_SEL/RLT_TRK,
  clear) and driver calls; the sweep command (opcode 09h on the erase/maintenance ring: one
  codeword read at up to 8 sweep-list sets, its ones counts through the sweep controller
  `bnf_rlt_sweep` to the valley search, the chosen entry applied to the table, a 32-byte result
  area through the DMA's write port, completion word 1 with index, flags, n and the smallest
  difference; driver call `bnf_desc_sweep`). Unit testbench of the units (`make test-rlt`);
  the reference model predicts a sweep's ones counts, valley, result area and table entry from
  the die model's cells (`bnf_tlm_rlt`); top-level tests `read_level_track`,
  `read_level_retry`, `read_level_sweep_smoke`, `read_level_sweep` (tracked offsets from sweeps
  against the cells' optimum, the first-tier bit-flip share before and after) and
  `read_level_sweep_err` (sweeps refused, aborted, to an offline die, behind a suspended
  program, cut by a reset).
- Cross-die XOR parity (`rtl/xor`, in `bnf_top` at both configurations; the Cross-die XOR
  parity page): 4 stripe contexts at enterprise-8ch, 2 at boot-2ch, each a page of information
  parts in two banks of one-port SRAM; member programs XOR their staged words into their context
  with no stall of the DMA; parity programs wait for their context's earlier members, check the
  member count (STRIPE_INCOMPLETE on a mismatch or a failed member) and stage the context with
  the CRC-32 recomputed; XOR registers and driver calls. Unit testbenches (`make test-xor`);
  the die model's failed-die mode (every read noise, or the die stuck busy), the reference
  model's parity pages, rebuilt sectors and statuses, and the top-level tests `xor_stripe`,
  `xor_double_fail`, `xor_incomplete`, `xor_abort`, `xor_mix`, `xor_rebuild_latency` and
  `xor_prog_throughput`, `xor_reset`, `xor_reset_decode`, `xor_rebuild_tags` and
  `xor_rebuild_reserve` (the Test
  plan page, "Cross-die XOR parity top-level tests"); a bound checker of every completion's
  XOR fields at the AXI port (`bnf_xor_cpl_chk`) and one of the rebuild engine
  (`bnf_xor_rb_chk`). Rebuild reads (`bnf_xor_rb`): the member list fetched over AXI, one internal read per
  member through the queue manager's tags, the die scheduler and the whole recovery ladder (8 in
  flight at enterprise-8ch, 2 at boot-2ch), the corrected information parts XORed into a
  rebuild context of one-port SRAM as the DMA takes them from the slots, the rebuilt sectors
  written to the host through the DMA's slot-to-host path with its CRC check, REBUILT or UNCORR
  with the failing member index.
- Register file: the register map of the Registers page, 16-entry error log, per-die error and
  suspend counters, per-die sequencer state, completion interrupt with count and time-out
  coalescing, error interrupt, performance counters (PHY data words and data-phase pauses per
  channel, decoder tiers, min-sum edge updates).

## Measured results

Figures printed by the tests (`MEASURE` lines), fixed seeds, from the CI run of this tree
described below (the channels on two shared PHY clocks, the Test plan page, "Environment"),
except where a row says otherwise. Targets are the requirements' (enterprise-8ch).

| figure | target | measured | make target |
|---|---|---|---|
| clean 4 KiB read on an idle die: last PHY data beat to completion written | at most 1,000 core cycles | 356 core cycles (351 before the outer BCH result stage, which adds two register cycles to every decoder result) | `make test-top-read_latency-enterprise` |
| 4 KiB random reads, queue depth 64, 32 dies, tR 5,000 PHY cycles, sparse errors: PHY data cycles busy (data cycles of the eight channels over their PHY cycles, window from completion 128 to the last submission, 1,048 reads inside it) | at least 90% | 84.6% (lowest channel 78.9%, information): missed | `make test-top-read_throughput-enterprise` |
| read to a programming or erasing die: suspend opcode on the bus after the descriptor's fetch (from the R beat that completes the read's descriptor to the suspend opcode on the PHY bus) | within 600 core cycles | 38 core cycles (program), 37 (erase) | `make test-top-suspend_latency-enterprise` |
| no read waits behind more than one program or erase (counted from the read's tag allocation; a read waiting in its ring for a tag is not yet the scheduler's) | at most one | at most one (`MEASURE suspend_bound_max_pe_per_read 1`) | `make test-top-suspend_bound-enterprise` |
| sequential multi-plane programs, full pages of eight codewords per plane, program time 50,000 PHY cycles: PHY data cycles busy (data cycles of all channels over their PHY cycles, steady-state window) | at least 90% | 93.4% (93.4% on the lowest channel), every program paired | `make test-top-program_throughput-enterprise` |
| sequential multi-plane programs with every program a member of a cross-die XOR stripe: drop of PHY data-busy against the same run without stripes | at most one point | 0.0 points (93.4% with and without stripes, lowest channel 93.3%) | `make test-top-xor_prog_throughput-enterprise` |
| cross-die XOR rebuild of one 4 KiB read (two codewords) from a stripe of 8 members on 8 idle dies, tR 5,000 PHY cycles: doorbell to completion entry | at most 2 x (tR + one page of data-out) + 2,000 core cycles (73,080) | 19,985 core cycles | `make test-top-xor_rebuild_latency-enterprise` |
| rebuild of one 4 KiB read (two codewords) from a stripe of 8 members on 8 idle dies, tR 5,000 PHY cycles: doorbell to completion entry | at most 2 x (tR + one page of data-out) + 2,000 core cycles = 73,080 (one page read as the whole page of 8 codewords, 9,216 PHY cycles) | 19,987 core cycles (also inside 38,520, the bound with only the two codewords' data-out, for information) | `make test-top-xor_rebuild_latency-enterprise` |
| outer BCH code at the error floor: 16 fixed-seed codewords with 56 bit errors each, bit-flip limit 2 passes, min-sum limit 3 iterations, uncorrectable with BCH off and on | every codeword that LDPC left with 1 to t residual errors returned correct | 16 off, 3 on (13 left with 1 to 8 residual errors, all 13 returned correct); at 64 errors 16 off, 11 on (5 of 5 returned correct); boot-2ch (t 4) 16 off, 4 on at 56 errors | `make test-top-bch_floor-enterprise` |
| read-level sweep: first-tier bit-flip share of reads of five drifted block groups before and after one sweep each; tracked offset against the cells' optimum | share rises; within one offset step | 50.0% before, 100.0% after; every tracked offset within one step (both configurations) | `make test-top-read_level_sweep-enterprise` |
| min-sum edge updates per cycle, two codewords in flight, rate-0.903 code: updates counted over one iteration of both codewords (550 cycles, from the code's 550 row-major entries) against 256 possible per cycle; the test fails below the target | at least 230 of 256 | 254.6 of 256 | `make test-ms-enterprise-ms_edge_rate-1` |
| encoder cycles per codeword, back to back | at most 330 | 285 | `make test-enc-enterprise-enc_cycles-1` |
| RTL lines and branches covered by the suite, boot-2ch (10 exclusions, 218 lines of constant functions), per unit and in total | at least 90% each | 99.2% of lines, 98.4% of branches in total, every unit at least 92.2% (the lowest: `rtl/xor` branches); 246 of 282 covergroup bins, 17 ignored: one complete run of all 161 boot-2ch tests on the tree of this release's start (before the rebuild engine, BCH read path, sweep and the two stimulus tests `ring_matrix` and `tier_code`, which hit 23 of the 36 bins left and were run with coverage on their own); enterprise-8ch not run | `make coverage COV_CFGS=boot` |
| SymbiYosys proofs (FIFOs, arbiter, credit counter, slot credits, tag free list) | every task a full proof | 17 of 17 tasks proved (abc pdr or k-induction), 423 s for `make -j2 formal` on the shared machine, longest task 241 s | `make formal` |
| one-line RTL faults (mutants) caught by their tests | 30, at most two waived | 29 killed, 1 waived as equivalent by argument (M18), 0 survived, on an earlier tree (21 minutes with three rows at a time); the rows' lines re-pointed to their statements after the later changes, and the rows in the files changed last run again on this tree (M11, M13, M15, M22, M29, after M22 and M23 on the tree before): all killed | `make mutants`, `make mutants MUTANTS=M11,M13,M15,M22,M29` |
| 2,000 fixed-seed codewords per resident code at the specification's error counts, corrected | at least 99% per code | bit-flip 99.25% to 99.85%, hard min-sum 99.70% to 100%, soft min-sum 100% | `make test-codec_stats` |

Sequential multi-plane programs, breakdown (`make test-top-program_throughput-enterprise`, its
MEASURE lines, window of 157,853 PHY cycles per channel). Per die, the gap from the end of a
program to the next data-in averages 10,244 PHY cycles (58 gaps): 4,967 status read and done
(the two 78h reads wait for the page transfer on the bus), 2,110 plane one's staging, 946 plane
two's staging (the pairing wait), 5 the scheduler's issue, 2,215 the bus grant (another die's
transfer); the staging of the next program: 733 from submission to the DMA job, 1,364 from there
to the last codeword staged. Per channel, of all PHY cycles: data-in 93.4%, command and address
0.1%, status 0.01%, timing waits 1.5%, idle with a die ready for its next data-in 4.9% (encoder
busy 2.5%, plane one staged but the pair not issued 2.4%, host reads outstanding 0.07%, issued
0.04%; no free slot, staging order and not submitted 0.00%), idle with every die in program time
0.00%, other 0.04%. The DMA's host reads run at 8.6 bytes per core cycle while a read is in
flight (the 3.2 GB/s of eight channels need 6.4), 5.4 on average over the window; the AXI
master's outstanding limit and the burst size were left as they are. Before the status-read
change of the channel sequencer (same test, plane one's slots still held): 89.2% (89.1% lowest
channel), gap 14,035 PHY cycles of which 12,084 status read and done: a data segment granted
between a die's two 78h reads put the second one behind a whole page transfer.

Where the PHY bus time goes in `make test-top-read_throughput-enterprise` (the PHY bus
monitor's classes, summed over the eight channels: percent of the PHY cycles of the window and
PHY cycles per data transfer of two codewords; the test's fixed seed; "before": the RTL before
the chain successors from the read windows and the read confirms without a bus-held tWB, whose
monitor counted every bus-held wait as tRR; "after": this tree, in the CI run below):

| class | before: share | before: per transfer | after: share | after: per transfer |
|---|---|---|---|---|
| data-out | 82.05% | 2,310.5 | 84.59% | 2,306.6 |
| command and address | 0.32% | 9.1 | 0.34% | 9.3 |
| timing waits with the bus held | 3.32% | 93.4 | 2.74% (tRHW 1.43%, tCCS 1.18%, tRR 0.13%, tWB 0) | 74.7 |
| SYNC hold, data pause, chip-enable change | 0.26% | 7.0 | 0.22% | 5.9 |
| idle with a page ready: micro-ops on their way (grant, generator, FIFOs) | 0.22% | 6.2 | 0.24% | 6.6 |
| idle with a page ready: arbitration, closing SYNC, slot reservation, ready/busy detection, other | 0.08% | 2.4 | 0.18% | 4.4 |
| idle with a page ready: read-path (decoder or DMA) backpressure | 0.00% | 0 | 0.00% | 0 |
| idle, no page ready, dies in array time | 13.50% | 380.3 | 11.48% | 312.9 |
| idle, nothing queued | 0.25% | 7.1 | 0.23% | 6.1 |

The loss is still array time: with uniform random dies a channel's four dies often all sit in
tR with no page ready. More reads chain now (in the window: 651 page reads 00h-30h, 430
read-aheads 00h-address-31h, 170 3Fh, for 1,047 transfers; before: 715, 366 and 169 for 1,044),
and no wait holds the bus through tWB, but each chained read's cache data-out pays a column
change (tRHW and tCCS, about 71 PHY cycles per transfer between them). A chain's successor must
be on the same plane (the die model's cache register is per plane). The bit-flip decoders were
busy 28.8% and 17.6% of the window's core cycles, and a codeword waited with both busy in 0.6%
of them. The run took 946 s in the CI run below.

Synthesis and static timing (`make synth`, enterprise-8ch, and `make synth SYNTH_CFG=boot`,
ASAP7, stock OpenROAD flow synthesis, unit by unit, each repeated unit once: the enterprise-8ch
units add up to about 2 million cells, far past one run on this machine; timed before placement
on data pins after the flow's electrical repair, ideal clocks, no wire parasitics; core clock
500 MHz, PHY clocks 200 MHz; every unit port with the arrival budget of `syn/bnf_top.sdc`,
Integration page, "Port budgets of the units"), every unit synthesized with the RTL of this tree:

| figure | measured | make target |
|---|---|---|
| setup, slow corner (WC), core clock | no failing endpoint in any unit of either configuration; least slack at enterprise-8ch 7.3 ps (`bnf_chseq`, its `cfg_poll_mode` input to its `cs_sw_start` output, inside the ports' budgets), 7.9 ps (`bnf_buf`), 13.5 ps (`bnf_dma`), in the 17 units other than `bnf_sched`, whose enterprise-8ch synthesis did not finish in this release's flow time (see the known issues); at boot-2ch 84.7 ps (`bnf_qm`), every unit | `make synth`, `make synth SYNTH_CFG=boot` |
| setup, slow corner, PHY clock | no failing endpoint; least slack 1,291.2 ps (`bnf_phy_adapter`, enterprise-8ch) | `make synth` |
| setup, fast corner (BC) | no failing endpoint; least slack 136.8 ps (`bnf_bch_rd`, both configurations) | `make synth` |
| hold, both corners | fails in two units only, each by 30.0 ps at macro input pins: `bnf_ldpc_ms` (its `ctab_wr_data` port straight into the code-table macros' data pins, hold time 50 ps against the 20 ps minimum input delay, and flops wired straight into macro data pins; 646 endpoints at WC and 3,634 at BC at enterprise-8ch, 323 and 803 at boot-2ch) and, at enterprise-8ch, `bnf_qm` (its `ds_tt_tag` port and flops into the tag table's and prefetch RAM's macro pins; 12 at WC, 227 at BC); every other unit passes (least 1.1 ps at WC, 10.0 ps at BC, a flop sampling an input port) | `make synth` |
| cells, area, macros (each unit times its instances) | enterprise-8ch 1,767,473 cells, 412,685 um^2 for the 17 units other than `bnf_sched` (376 fakeram7_128x64, 38 fakeram7_64x21, 162 fakeregfile_128x64, 48 fakeregfile_32x46, 8 fakeregfile_64x64); boot-2ch 555,611 cells, 146,455 um^2 (88 fakeram7_128x64, 19 fakeram7_256x32, 129 fakeregfile_128x64) | `make synth` |

`make synth` fails on these hold figures (its check counts every failing endpoint): hold repair
at macro pins is the layout flow's, after clock-tree synthesis, and neither unit has been laid
out (see the known issues). Flow time of the runs of this tree (three units at a time, beside the
CI run or another synthesis): 30 minutes for the 17 units at enterprise-8ch other than `bnf_sched`
(`bnf_chseq` taken from its own run of 3 minutes), 13 minutes for boot-2ch (`bnf_chseq` and
`bnf_sched` taken from their own runs of 2 and 4 minutes). `bnf_sched` at enterprise-8ch: with the
default stack limit of 8 MB Yosys crashed in a clean-up pass, so `syn/synth.mk` raises the limit
for each unit's flow; with it, the run passes that point and spends hours in technology mapping
(see the known issues).

Synthesis of the whole boot-2ch top as one run (`make synth SYNTH_CFG=boot SYNTH_MODE=top`,
same flow and corners, timed before placement, on the tree of this release's start, 26 minutes
of wall time): 475,450 cells, 129,626 um^2, 19% sequential; 70 fakeram7_128x64, 19
fakeram7_256x32 and 129 fakeregfile_128x64 macros. Setup passes at both corners (least slack
382.6 ps on the core clock at WC, from the min-sum decoder's issue stage into its sign store's
macro address pins; 1,260.1 ps on the PHY clocks); hold passes at WC (47.7 ps) and fails at BC
on the core clock by 2.0 ps at 480 endpoints (TNS -656.9 ps; the paths the report lists are
flops of the min-sum decoder wired straight into its Q store's macro data pins, as in the known
issues). This netlist is the one the gate-level run uses: `make gls` passed (3 of 3: the reset check
from unknown state in Icarus with the ASAP7 cell models and the project's fakeram models, every
one of 19 control outputs 0 or 1 from reset to 2,000 cycles after its release; `program_read`,
110,017 core cycles, and `suspend_soft`, 602,010 core cycles, the same counts as at RTL, on the
netlist converted to the cells' Liberty functions, 1,089,836 gates and flops, with the same
testbench, scoreboard and model; 186 s of conversion, 979 s of build at 5.8 GB, 17 minutes for
the three runs on the loaded machine).

Other figures: boot-2ch sequential multi-plane programs 27.7% PHY data-busy (both channels),
every program paired (`make test-top-program_throughput-boot`, no target at boot; run with plane
one's slots freed at data-in, before the status-read change); boot-2ch clean read latency 2,543 core cycles (`make test-top-read_latency-boot`,
no target at boot; the boot bit-flip decoder reads one circulant per cycle); one channel of four
dies in the sequencer and PHY adapter smoke test, 96.4% PHY data cycles busy (`make
test-flash_smoke-enterprise`). Outer BCH units (`make test-bch`, unit testbench, not wired):
encoder and syndrome check one bus word per cycle, results 4 cycles after the stream's last
word; Berlekamp-Massey 3 t + 3 cycles; Chien search 1,048 cycles per codeword at enterprise-8ch
(16 positions per cycle) and 4,176 at boot-2ch (4 per cycle); engine at most 1,140 and 4,224
cycles from a job to its result. Read-level tracking units (`make test-rlt`, unit testbench):
ones count 4 cycles after a codeword's last word, valley 5 cycles after its sweep, table
response the cycle after its read.

Last full run of the CI command (`.ci/run` on a fresh clone of this tree before its last
documents, empty HOME, `CI=true`, a PATH whose `python3` is the system Python, so the run put NumPy
and galois into a virtual environment of its own; `taskset -c 0-6`, seven job slots on the
eight-core machine, beside a synthesis run): lint (39 checks), elab and formal (17 proofs) passed;
416 tests passed, 0 failed, 1 known failure (`read_throughput` at 84.6%). The test runs added up to
about 30,500 s (enterprise-8ch 22,400 s, boot-2ch 7,900 s); the longest were `progress_same_die`
(1,603 s) and `progress_lane` (1,574 s) at enterprise-8ch, `xor_prog_throughput` (1,318 s),
`read_throughput` (1,006 s) and `program_throughput` (876 s), each about 1.7 times its time in the
run before (17,400 s in all; both runs beside a synthesis run), with the same tests and seeds;
the tests added since (`suspend_read_left`, `sched_susp_left`, `sched_dep` seed 77) and the
sequencer smoke test's withdrawal cases account for about 500 s of it. The run took 91 minutes of wall time. On
two cores (`taskset -c 0,1 bash .ci/run`) the CI command has not been run: from those test seconds
it would take over four hours, against a target of 60 minutes (Test plan page, "Simulation cost").

Layout (`make pnr`, boot-2ch, ASAP7, stock OpenROAD flow through detailed routing, unit by unit,
a repeated unit once: boot-2ch synthesizes whole to 446,405 cells, past one layout run on this
machine; core clock 500 MHz, PHY clocks 200 MHz; the unit-port budgets of `syn/bnf_top.sdc`,
port delays counted from a clock pin of the unit's own flops; routed timing with the extracted
parasitics and propagated clocks; power from the flow's default activity). Four units, laid out
with the RTL they have in this tree and the SDC before its last budget change, which moved only
one input group of these units, `ctab_wr_*` of `bnf_ldpc_soft`, to an earlier arrival (less
input delay, the minimum delay unchanged); 2, 8, 15 and 23 minutes of flow and routed timing,
detailed routing ending with 0 violations in each:

| unit | cells (after layout) | die, utilization | setup worst slack WC / BC | hold worst slack WC / BC | DRC, antenna | power WC / BC | make target |
|---|---|---|---|---|---|---|---|
| `bnf_rst_sync` | 66 | 125.3 um^2, 6% (`BNF_UTIL_bnf_rst_sync` 2) | 396.1 / 451.8 ps | 8.6 / 11.6 ps | 0, 0 | 0.003 / 0.004 mW | `make pnr PNR_UNITS="bnf_rst_sync bnf_axi_mst bnf_ldpc_soft bnf_rlt_sweep"` |
| `bnf_axi_mst` | 4,106 | 1,404.2 um^2, 46% | 149.4 / 238.8 ps | 22.5 / 19.4 ps | 0, 0 | 1.86 / 3.00 mW | `make pnr PNR_UNITS="bnf_rst_sync bnf_axi_mst bnf_ldpc_soft bnf_rlt_sweep"` |
| `bnf_ldpc_soft` | 4,573 | 1,497.2 um^2, 43% | 100.6 / 180.6 ps | 16.0 / 17.6 ps | 0, 0 | 0.41 / 0.64 mW | `make pnr PNR_UNITS="bnf_rst_sync bnf_axi_mst bnf_ldpc_soft bnf_rlt_sweep"` |
| `bnf_rlt_sweep` | 7,727 | 3,101.5 um^2, 42% | 136.0 / 341.5 ps | 10.4 / 13.1 ps | 0, 0 | 3.48 / 5.60 mW | `make pnr PNR_UNITS="bnf_rst_sync bnf_axi_mst bnf_ldpc_soft bnf_rlt_sweep"` |
Laid out before, under the earlier SDC (a quarter period of input and output delay at every unit
port, the same as its minimum delay) and on trees that predate later RTL changes of theirs:
`bnf_phy_adapter` (one channel, both clocks: 15,426 cells, setup 535.0 ps on `clk` and 1,141.9 ps
on `phy_clk_0` at WC, hold 27.0 ps at BC, 0 DRC and antenna violations) and `bnf_chseq` (one
channel: 21,232 cells, setup 544.5 ps at WC, hold 37.1 ps at BC, 0 violations). Not laid out:
see the known issues.

## Known issues

- PHY data-busy on 4 KiB random reads at queue depth 64 misses its 90% target: 84.6% over the
  eight channels (lowest channel 78.9%), over the requirement's window from completion 128 to
  the last submission (`make test-top-read_throughput-enterprise`, listed in
  `dv/known_failures.txt`; the breakdown is in "Measured results"). Attempts: 61.5% lowest
  before cache-read chaining, 69.7% with chaining, 67.8% (average 76.0% to 81.7%, old window)
  with the read-ahead of the chain successor's row; over the requirement's window 82.1%; the
  next data segment queued in the PHY adapter with a high-priority micro-op queue (81.8%, not in
  this tree); then the chain successor from anywhere in the die's read windows on the chain's
  plane and read confirms that free the bus during tWB: 84.6%. The rest is array time with
  every die of a channel in tR (11.5% of the PHY cycles) and the cache data-out's column change
  (tRHW and tCCS, about 71 PHY cycles per chained transfer). An event model of the controller
  (not committed) puts this design at about 84% and even chaining with no plane rule at 88 to
  90%, so the target looks out of reach with uniform random dies and a per-plane cache
  register; the miss is listed here after these attempts.
- Sequential multi-plane programs meet the target (93.4%, `make
  test-top-program_throughput-enterprise`), but plane two of a pair is staged before the pair is issued:
  the architecture allows it to stage while plane one transfers, which is not built (it costs
  946 PHY cycles per die gap at enterprise-8ch and about half of the gap at boot-2ch, 3,439 of
  7,153).
- Hold before clock-tree synthesis misses by 30.0 ps at macro input pins in `bnf_ldpc_ms` (both
  configurations: its `ctab_wr_data` input drives the code-table macros' data pins, whose hold
  time of 50 ps is above the 20 ps minimum input delay, and flops feed macro data pins
  directly) and in `bnf_qm` at enterprise-8ch (its `ds_tt_tag` input and flops into macro
  pins), so `make synth` fails on hold; hold repair after clock-tree synthesis is the layout
  flow's, and neither unit has been laid out. Setup meets every unit-port budget of
  `syn/bnf_top.sdc` in both configurations (the budgets were moved once, from both
  configurations' synthesis, after the first enterprise-8ch run missed by up to 138.9 ps at
  four units' port paths), but at enterprise-8ch by little: 7.3 ps (`bnf_chseq`), 7.9 ps
  (`bnf_buf`), 13.5 ps (`bnf_dma`) before placement, which layout may use up.
- `bnf_sched` at enterprise-8ch has no synthesis of this tree: its run (`make
  synth-unit-bnf_sched`, the scheduler's RTL of this tree) was still in technology mapping after
  more than four hours, five hours into the flow, when this release landed: the flattened
  scheduler reaches the mapping as about 1.16 million gates (the netlist the flow hands to ABC),
  which the flow maps in one ABC process with its speed script. The run before it, on the
  previous tree, was stopped in ABC after 80 minutes. Its last enterprise-8ch timing is of an
  earlier tree and the earlier budgets (setup met by 11.8 ps). At boot-2ch it meets setup (128.5
  ps) and hold. A hierarchical synthesis of the scheduler's modules was not tried.
- CI is over its ten-minute aim and over the 60 minutes targeted on a two-core machine: 91
  minutes on seven job slots at the last run (about 30,500 s of test runs, each test about 1.7
  times its time at the landing before, so over four hours estimated on two cores, not run),
  after 49 minutes (17,400 s), 64 minutes (23,100 s), 82 minutes (24,100 s) and 86 minutes on six
  slots (19,600 s) at the landings before. Attempts: one make with every build and
  test run longest first; the rotators' next-state logic under their enable and a quieter PHY
  model drive; long tests split into parts; the multi-plane tests' dies given their commands
  channel first; the sequencer-engine, FIFO and round-robin checkers sampled through one vector
  each and an AXI model that drives only changes (2 to 4% less CPU); then the channels given two
  shared PHY clocks by default instead of eight (`+PHY_CLK_PER_CH` keeps one per channel, run as
  `mixed_random_clk_per_ch`): about 8% less CPU per enterprise-8ch run. A per-unit profile shows
  why these levers are small: an idle unit costs what a busy one does (each channel's sequencer
  3.2 to 4.1% of the samples whether its channel is busy or not, the idle decoders 15.5%).
  Gating the clocks of idle units would save up to about 15% of a run while the decoders idle and
  up to about 28% more while seven channels idle, but it is a design change and was not made;
  shortening the random and progress tests needs a coverage comparison that has not been run
  (Test plan page, "Simulation cost"). The miss is listed here after these attempts.
- Cross-die XOR parity: the rebuild engine `bnf_xor_rb` has no unit testbench (it runs in the
  top-level XOR tests with its bound checker); rebuild reads are served one at a time, and while
  one waits in the engine's job register a ring whose oldest descriptor is a further rebuild
  read is not granted; member completions pass through the completion writer and wait behind a
  full completion ring; a rebuild's completion word 1 bit 13 (corrected by BCH) is not taken
  from its members (the Cross-die XOR parity page, "Not implemented"). A member aborted after it
  was staged stays in its stripe's parity.
  `bnf_xor_rb.v` is 720 lines and `bnf_dma_h2s.v` 976 (the staging path with the stripe and the
  outer BCH stages), past the 600-line mark (to be split). Possible long paths, not timed: the
  open-tag lookup of up to 8 member tags into the abort-by-tag request, the member-tag lookups
  in the completion writer and the DMA, the 31-to-1 list-entry select into the intake: they meet
  setup in `make synth` (no failing path in `bnf_xor_rb`, `bnf_qm`, `bnf_dma`), not laid out.
- Read-level sweep: an abort in the few cycles while a sweep sits in the sequencer's operation
  register, or after the result writer's tag lookup, does not stop its apply (the completion is
  ABORTED); the sequencer takes `sweep_num` when its engine loads the sweep, a few cycles after
  issue; a sweep waiting for its channel's sweep token keeps its die busy; the result-area burst
  waits for a cycle with no slot-to-host AW presented. Untested: a sweep that times out, a
  `sweep_num` of 0 or above 8, an abort after the last read, a tie in the top-level counts (the
  tie rule runs in the unit vectors only). No bound checker for the sweep controller or the
  DMA's result writer. A cache-read chain across block groups reads at its first read's set.
- The outer BCH code: the result stage adds two register cycles to every decoder result, with
  BCH off too (`read_latency` 351 to 356 core cycles at enterprise-8ch); BCH_CTRL.en resets to
  1, so a min-sum stop at the limit on a BCH-enabled code costs one engine job before the next
  tier; the correction engine takes about 1,100 cycles per codeword at enterprise-8ch (4,200
  at boot-2ch), so it keeps up with at most about one codeword in three; `bnf_bch_join` and
  `bnf_bch_rd` have no unit testbench (bound checker and top-level tests); `bnf_bch_rd` is
  synthesized, not laid out (the Outer BCH code page, "Not implemented").
- `make pnr` (boot-2ch, unit by unit, a repeated unit once) has not passed as a whole: of the
  18 units of `bnf_top`, four are routed with no DRC or antenna violation and no negative setup
  or hold slack at either corner (`bnf_rst_sync`, `bnf_axi_mst`, `bnf_ldpc_soft`,
  `bnf_rlt_sweep`; "Measured results"); the other 14 are not laid out. `bnf_ldpc_bf` (99,669
  cells at boot-2ch), `bnf_ldpc_ms` (88,848), `bnf_qm` (64,319), `bnf_sched` (49,688) and `bnf_buf`
  (38,129) are each past what one layout run routes here (about 7,500 to 30,000 cells an hour,
  one flow run at a time); `bnf_xor` (its layout at 40% utilization failed: the detailed placer
  found no site for a buffer of the repair after global routing), `bnf_xor_rb`,
  `bnf_phy_adapter`, `bnf_rcv`, `bnf_ldpc_enc`, `bnf_dma`, `bnf_bch_rd`, `bnf_chseq` and
  `bnf_regs` did not fit this release's flow time, which went to the four layouts and to `make
  synth` of both configurations with the present budgets. `bnf_phy_adapter` and `bnf_chseq` had
  been laid out under the earlier SDC (a quarter period at each unit port, the same as its
  minimum delay). `make pnr`'s report fails while any unit has no layout.
- The gate-level run (`make gls`) passed on the boot-2ch netlist of this release's start (the
  whole top synthesized before this release's rebuild engine, BCH read path and sweep were
  merged), not on the netlist of this tree; it runs `program_read` and `suspend_soft` (a
  program suspended for a read, the ladder's soft tier on the suspended die) and no rebuild,
  BCH or sweep command. Its top-level tests simulate the netlist with each cell as its Liberty
  function (two-state, zero delay, random initial state); unknown values are checked only by
  the Icarus reset check on the cell-model netlist. Off in the gate-level run: every bound
  checker of internal signals, the PHY protocol checker, the decoder and ones-count monitors'
  per-codeword comparisons and the bus probes (the Test plan page, "Gate-level run"). It takes
  about 17 minutes after a 16-minute build, so it is not in the CI command.
- `make coverage` has had one complete run at boot-2ch only (all 161 tests, on the tree of this
  release's start, with a time limit of 7,200 s per test for the shared machine: the default
  3,600 s cut `recovery_tiers` off, which took 5,136 s; the run stopped once with its runner
  and was resumed, keeping the 28 finished runs): 99.2% of lines, 98.4% of branches, every
  unit at least 90%. Enterprise-8ch has had no coverage run (about 17,500 s of test runs
  without coverage, more than a session's machine time beside the CI run). The units built
  since (rebuild engine, BCH read path, sweep) have no coverage figure. Covergroups: 246 of 282
  bins; of the 36 left, the 23 opcode-by-ring bins, status polls with a chain open and code 1
  at the soft tier are hit by `ring_matrix` and `tier_code` (run with coverage on their own,
  not in the complete run); not hit and not yet aimed at: seven tier-by-iteration crosses of
  `cg_dec`, resume on an idle die, and the erase and program re-reads before a first read of
  `cg_susp_rd` (the Test plan page, "Code coverage"). `make coverage` and `make mutants` are not
  in the CI command.
- An abort does not cut a bit-flip pass or a min-sum iteration short (the job ends at the next
  boundary), and the combiner still reads and streams the rest of an aborted min-sum load, which
  the decoder drops.
- A read aborted behind a same-block predecessor that is not a read completes only after the
  predecessor's array operation ends (Die scheduler page, rule 7), later than "queued operations
  removed" suggests (behind a read it leaves once that read is issued).
- At a 128-bit AXI the completion phase bit relies on the interconnect writing a 16-byte beat in
  one piece (at 64 bits the phase half is written last, after the other half's response); a
  completion entry whose write failed keeps the phase bit of its last successful write: software
  that steps over a lost entry (CQ_TAIL lost count, ERR_STATUS completion-write error) first
  writes the current pass's phase into that entry's phase bit.
- Die scheduler: an aged program or erase closes an open cache-read chain even when the chain's
  next reads are older than it (throughput only, at short age limits). `sched_random` seed 113 at
  enterprise-8ch (not registered) fails in the ordering model, which counts an aborted program
  still staging as a staging dependency entry; the RTL follows the page there. Of seeds 1 to 128
  of `sched_random` and `sched_dep` at both configurations, run on the tree before the reads-first
  bound, only it and `sched_dep` seed 77 failed (77 passes since the suspend withdrawal and is now
  in `make test-sched`); the 128 seeds were not run again.
- Suspend withdrawal: a read that leaves in the last few cycles before the sequencer's check
  (the read-waiting flag's lag: the scheduler's candidate stage and two registers), or after it,
  still has the suspend sent and spends the operation's one suspend; after the check the command
  can still wait behind the non-data segments already queued for the bus, whose longest waits are
  another die's reset (`cfg_t_rst`) or suspend latency (`cfg_t_susp`). A suspend waits for a data
  segment of another die granted in the cycle its engine enters the busy wait (the 600-cycle
  bound's "no other transfer holds the channel"); every suspend decision takes one cycle more than
  before the withdrawal (the hold on the data grants).
- Tag reserves with XOR rebuild reads: a ring's reserve can be one tag short while a rebuild's
  first member read holds a tag, when the rebuild read was taken inside its ring's reserve with
  two or more of it unused, or when a reserve is raised while tags are held (Queue manager page,
  "Tag allocation and decode"); every rebuild still completes.
- Code-table rule: a code is loaded only if its information part is the sector's (16,640 bits,
  16,768 with the outer BCH code), so with BC_MAX 144 only Z = 128 codes are usable at
  enterprise-8ch (and Z = 32 at boot-2ch), though the RTL takes Z from 32 to 128.
- Slot pool at boot-2ch: the reset read minimum (`pool_read_min` 4) guarantees first reads of
  up to 4 codewords while staged programs hold slots; a larger first read needs a larger read
  minimum, which 16 slots cannot give beside an 8-codeword program (Buffer manager page,
  "Progress reserve and freedom from deadlock"). Enterprise-8ch's reset value covers every
  first read.
- Test cases that one configuration cannot build: `read_behind_staging` at boot-2ch (the
  host-read reserve leaves the programs fewer tags than the staging window's 8 jobs, so it
  checks the bound only), `mp_read_giveback` at enterprise-8ch (its decoders fail the die's
  codewords while the page is still on the bus, so the pair finds free slots; boot-2ch only),
  `progress_behind_reads` (needs boot-2ch's 16 slots; boot-2ch only), `ctab_unusable` at
  enterprise-8ch (a different refused code: Z 64 with too short an information part). The
  completion-writer checker would flag a ring that wraps past the top of the AXI address space.
- The scheduler's staging count relies on an ordering of the queue manager and the DMA (no
  staging report precedes its program's acceptance; Die scheduler page, rule 4).
- With the randomizer on, the default soft-read table gives half of the weak bits the least
  reliable magnitude (entries 2 and 3 are used by weak bits, entries 1 and 6 never in the
  default read order; Test plan page); every predicted soft decode still succeeds.
- The scoreboard's check of a read's array reads (read offsets and feature bytes on the die)
  is the page's, not the command's: it runs only for a read that had its page to itself from
  submission to completion (each test's summary line counts the others); the per-codeword
  decode checks (decoder runs, read attempts, re-read requests, report) run for every read.
  The reference model predicts the array reads of a read whose busy wait timed out (one more
  per retry after an attempt that had read its page, and a chain's read-ahead dropped by the
  reset), from the time-outs the test injects; `cache_read_timeout`,
  `cache_read_timeout_array`, `busy_timeout` and `busy_timeout_window` pass with the checks at
  boot-2ch. Not yet run with the checks: `program_throughput` and `suspend_mix` at boot-2ch and
  all but four tests at enterprise-8ch (Test plan page, "Checks").
- `bnf_sched` and `bnf_chseq` have about 780 and 700 lines without comments, past the
  600-line mark, but almost all of it is the port list and the wiring of their submodules
  (about 45 and 130 lines of logic); `bnf_top` is wiring, grouped by unit.
- Some tests reach internal names: the write-path CRC tests (`wcrc_err`, `error_log`,
  `multiplane_program` part 1) the buffer RAM, `multiplane_program` a counter of the pairing
  checker, `ctab_window` the codec's job handshakes and code-table writes, the scheduler unit
  testbench's monitor the done input stage's handshake; renaming those breaks the tests.
- The mutant check's one waived row (M18, every min-sum circulant shift lowered by one) is
  waived as equivalent by argument (the same checks, renumbered within a block row), not by an
  eqy or mcy proof.
- `sched_random` seed 3 at enterprise-8ch passed its idle-channel bound (rule 6) by one cycle
  before the channel round robin moved on carried-out decisions only; not re-examined since.
- A read queued behind a queued program or erase of its block waits for that operation, which
  then goes next on its die (Die scheduler page, "Reads behind a program or erase of their
  block"); the read can still wait behind a second program or erase in the cases listed there
  (D6): a program staged before its own program when that one was not yet staged as the die
  became free (holding it could stop the write pool), placed reads of two blocks on one die at
  once, and a program or erase decided in the few cycles before the read's die enters the mode.
  `suspend_bound` measures such reads, a multi-plane pair of them included, in the cases where
  the bound holds. An aborted program or erase that waits for reads of its block in recovery
  completes only once their codewords are reported.
- The channel-sequencer smoke test's NAND model (`flash_smoke`) answers a sequential 31h with
  the page after the last completed array read, not after the read-ahead; the test does not
  drive chained reads with a successor row (the top-level die model has the ONFI behaviour).
