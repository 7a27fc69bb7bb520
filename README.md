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

    make -k lint test elab     # the test command; .ci/run installs what it needs and runs it
                               # with make -j (one job slot per core)

- `make lint`: Verilator `-Wall` on the RTL and slang on the RTL with every bound checker, per
  configuration; Verible format check of every RTL and testbench source (waivers with their
  reasons in `lint/`).
- `make test`: every self-checking unit, model and top-level test; prints `N passed, N failed`
  and the `MEASURE` lines. Tests listed in `dv/known_failures.txt` run but do not fail the target.
  The simulation models build and the tests run in one make with `JOBS` job slots (default:
  the number of cores), longest test first; each test's output is in `build/logs/<test>.log`.
- `make elab`: Yosys (`read_slang`) reads the design per configuration and checks for latches,
  combinational loops, undriven and multiply driven nets (`syn/elab.ys`).
- `make formal`: SymbiYosys proofs of the synchronous FIFO, the round-robin arbiter and the
  credit counter (not yet part of the CI command).
- `make synth`: the OpenROAD flow's synthesis on ASAP7 of each unit of enterprise-8ch and static
  timing at the slow and fast corners before placement (`syn/`, the Integration page, "Synthesis
  and timing"); `FLOW_HOME` names the flow. Not part of the CI command.
- `make test-<name>` runs one test; `make list-tests` lists them.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys, g++, Python 3 with
NumPy and galois.

## Layout

`rtl/` (one folder per unit, `rtl/include` shared encodings and the two configurations,
`rtl/common` common cells, `rtl/bnf.f` the file list), `dv/` (`tb` and `env` top-level
environment, `model` reference models, `tests` top-level tests and generated code tables in
`tests/cases`, `checkers` bound SVA checkers, `unit` unit testbenches, `formal`), `doc/`
(specification), `syn/` (SDC, elaboration script, the flow's design configuration, synthesis
and timing scripts), `lint/`, `sw/` (register header and driver).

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

## Features as they stand

- Queue manager: four submission rings with tail doorbells, prefetch of up to 8 descriptors per
  ring in multi-descriptor bursts, weighted ring arbitration, tag table with free list and per-ring
  reserve, descriptor validation, out-of-order completion ring with phase bit and full-ring
  backpressure, fetch-error completions, abort by command id.
- AXI master: descriptor fetch, DMA reads and writes, completion writes; INCR bursts of at most
  16 beats inside 4 KiB, 16 IDs by source, per-source outstanding limits, SLVERR/DECERR routed to
  the owning command, register slices on all five channels.
- Die scheduler: die state table, per-die class queues (host read, background read, write,
  erase/maintenance), same-block submission order, reads first with aging of writes and erases,
  two-level pipelined arbitration, program staging, re-read entries for the recovery controller,
  offline dies and die reset; program and erase suspend for reads (one suspend per operation,
  resume by read count, time or no read waiting, retry and soft re-reads served while
  suspended, a suspend that crosses the operation's completion); multi-plane pairing over a
  four-entry window of each queue (one window walker per channel), with a bounded hold of a
  staged program head while its plane partner stages (`SCHED_CTRL.pair_hold`); cache-read
  chaining (first, next, last) per die, reads of one block released at their predecessor
  read's issue so that they chain, the chain successor's row sent with each chained read; a
  command aborted while it is being issued, or aborted behind its queue's head, never reaches
  its die.
- Channel sequencer and PHY adapter per channel: micro-programs for reset, read ID, read status
  (70h, 78h), get/set features, page read, page program, block erase, multi-plane program, read
  and erase (11h, 32h, D1h, 06h-E0h column changes, per-plane status by 78h), cache reads
  (the array reads ahead the chain's next row, by 31h or 00h-address-31h, while the cache
  register's page is output; 3Fh ends the chain, also before an operation that finds a chain
  left open), vendor suspend and resume; register-held timing parameters;
  ready/busy watching or status polling; busy time-out with die reset and retry (also during a
  cache read and while an operation is suspended); per-die state of both engines for software;
  asynchronous FIFOs to the PHY clock, randomizer, gearbox, write-path CRC-32 check.
- Buffer manager and DMA: banked one-port slot RAMs with per-bank arbiters, slot credits with a
  read pool, aging of allocation requests and a reserve for the re-reads of waiting recovery
  contexts (so a large request is not starved and the hold cannot deadlock the pool),
  host-to-slot with CRC-32 insertion, slot-to-host with CRC-32 check, in any order.
- Codec: code-table copies written by broadcast, encoder (two circulants per cycle at
  enterprise), bit-flip decoders, layered offset min-sum decoder with two codewords in flight and
  hazard forwarding, soft-read combiner, recovery controller (bit-flip, hard min-sum, retry
  ladder, soft decode); an abort stops a bit-flip ingest's reads and ends a min-sum load at once,
  and a decode at its next pass or iteration boundary; the min-sum decoder's code-table copy
  rejects a code it cannot decode (CTAB_STATUS), and a job on a rejected or never-loaded code
  ends at once (the combiner streams nothing for a never-loaded one).
- Register file: the register map of the Registers page, 16-entry error log, per-die error and
  suspend counters, per-die sequencer state, completion interrupt with count and time-out
  coalescing, error interrupt, performance counters (PHY data words and data-phase pauses per
  channel, decoder tiers, min-sum edge updates).

## Measured results

Figures printed by the tests (`MEASURE` lines), from `make test` on the committed tree, fixed
seeds. Targets are the requirements' (enterprise-8ch).

| figure | target | measured | make target |
|---|---|---|---|
| clean 4 KiB read on an idle die: last PHY data beat to completion written | at most 1,000 core cycles | 351 core cycles | `make test-top-read_latency-enterprise` |
| 4 KiB random reads, queue depth 64, 32 dies, tR 5,000 PHY cycles, sparse errors: PHY data cycles busy | at least 90% on every channel | 67.9% (lowest channel), 81.7% (average of 8 channels): missed | `make test-top-read_throughput-enterprise` |
| read to a programming or erasing die: suspend opcode on the bus after the descriptor's fetch | within 600 core cycles | 38 core cycles (program), 36 (erase) | `make test-top-suspend_latency-enterprise` |
| no read waits behind more than one program or erase | at most one | at most one (`MEASURE suspend_bound_max_pe_per_read 1`) | `make test-top-suspend_bound-enterprise` |
| sequential multi-plane programs, full pages of eight codewords per plane, program time 50,000 PHY cycles: PHY data cycles busy | at least 90% on every channel | 89.0% (lowest channel), 89.1% (average), every program paired: missed | `make test-top-program_throughput-enterprise` |
| min-sum edge updates per cycle, two codewords in flight, rate-0.903 code | at least 230 of 256 | 254.6 of 256 | `make test-ms-enterprise-ms_edge_rate-1` |
| encoder cycles per codeword, back to back | at most 330 | 285 | `make test-enc-enterprise-enc_cycles-1` |
| 2,000 fixed-seed codewords per resident code at the specification's error counts, corrected | at least 99% per code | bit-flip 99.25% to 99.85%, hard min-sum 99.70% to 100%, soft min-sum 100% | `make test-codec_stats` |

Synthesis and static timing (`make synth`, enterprise-8ch, ASAP7, stock OpenROAD flow
synthesis, unit by unit: the units add up to about 1.5 million cells, far past one run on this
machine; each repeated unit once; timed before placement on data pins after the flow's
electrical repair, ideal clocks, no wire parasitics; core clock 500 MHz, PHY clocks 200 MHz):

| figure | measured | make target |
|---|---|---|
| setup, slow corner (WC), core clock | `bnf_sched` fails: -227 ps, 5,772 of 34,835 endpoints, every one from its `cs_done_*` input ports (500 ps input delay) through the done arbiter into the entry and recovery-count registers; its flop-to-flop paths pass with at least 493 ps (`make synth-unit-bnf_sched`, on the tree of this release). Every other unit: no failing endpoint; least slack 113 ps (`bnf_ldpc_ms`), 234 ps (`bnf_buf`) (`make synth`, on the tree before this release's scheduler, sequencer and codec changes) | `make synth` |
| setup, slow corner, PHY clock | no failing endpoint; least slack 1,276 ps (`bnf_phy_adapter`) | `make synth` |
| setup, fast corner (BC) | no failing endpoint (`bnf_sched`: 669 ps least slack) | `make synth` |
| hold, slow corner | no failing endpoint | `make synth` |
| hold, fast corner, `bnf_sched` | no failing endpoint (34.5 ps least slack) | `make synth-unit-bnf_sched` |
| hold, fast corner, core clock | fails: -2.0 ps at 3,290 endpoints (`bnf_ldpc_ms` 2,988, `bnf_qm` 302), each a flop straight into a macro data pin | `make synth` |
| cells, area, macros (each unit times its instances) | about 1.54 million cells and 350,600 um^2 without `bnf_sched` (tree before this release), plus 719,302 cells and 77,022 um^2 of the scheduler (this release; 206,000 cells before the suspend, pairing and chaining logic); 288 fakeram7_128x64, 38 fakeram7_64x21, 162 fakeregfile_128x64, 48 fakeregfile_32x46, 6 fakeregfile_64x64 | `make synth` |

Other figures: boot-2ch clean read latency 2,543 core cycles (`make test-top-read_latency-boot`,
no target at boot; the boot bit-flip decoder reads one circulant per cycle); one channel of four
dies in the sequencer and PHY adapter smoke test, 96.4% PHY data cycles busy (`make
test-flash_smoke-enterprise`). Last full run of the CI command (`.ci/run` on a fresh clone of
the committed tree, empty HOME, eight cores, while one scheduler synthesis shared the machine):
31 minutes 25 seconds; lint and elab passed on both configurations; 237 tests passed, 0 failed,
and the 2 listed known failures failed as listed; the longest tests were `multiplane_program`
part 0 (1,401 s) and `multiplane_read` part 0 (1,057 s) at enterprise-8ch.
`make pnr` (layout) does not exist yet and has not been run.

## Known issues

- PHY data-busy on 4 KiB random reads at queue depth 64 misses its 90% target: 67.9% on the
  lowest channel, 81.7% on average (`make test-top-read_throughput-enterprise`, listed in
  `dv/known_failures.txt`). Three attempts: 61.5% lowest before cache-read chaining, 69.7% with
  chaining, 67.8% (average 76.0% to 81.7%) with the read-ahead of the chain successor's row for
  any page. The channels are loaded unevenly by the random die choice (the lowest channel had 13
  reads in the window against 17 on another); the per-channel spread was not broken down
  further.
- Sequential multi-plane programs miss the 90% PHY data-busy target: 89.0% on the lowest
  channel, 89.1% on average, every program paired (`make test-top-program_throughput-enterprise`,
  listed). Two attempts: 33.9% with no pair formed; 89.0% with the pairing hold and the
  firmware settings of a write-only phase that the test makes (no tags kept for host reads, no
  read slot minimum, page pairs striped over the channels first; Architecture page, "How the
  targets are met"). A die's cycle is about 12,000 PHY cycles longer than its data-in, program
  time, staging and fetch; not yet broken down.
- Hold at the fast corner before clock-tree synthesis misses by 2.0 ps at 3,290 endpoints
  (`bnf_ldpc_ms`, `bnf_qm`; `make synth`): flops wired straight into macro data pins whose hold
  time (50 ps) is above a flop's fastest clock-to-output with ideal clocks; hold repair after
  clock-tree synthesis is the layout flow's, and no layout has been run.
- The scheduler misses setup at the slow corner by 227 ps at 5,772 endpoints
  (`make synth-unit-bnf_sched`), all on paths from its `cs_done_*` input ports, which the
  unit-by-unit SDC gives 500 ps of the 2 ns period: the done arbiter, the multi-plane done split
  and the entry release sit in one cycle behind the port (the ports are driven by a flop of the
  sequencer's done stage, so the same path inside the whole chip has about 440 ps more, but the
  whole chip has not been timed). A register stage on the done inputs is the fix; not yet made.
  The scheduler is 719,302 cells: its multi-plane pairing windows were one per queue (1.56
  million gates, a synthesis the machine's memory stopped after 2 hours 12 minutes) and are now
  one walker per channel.
- CI is over its ten-minute aim: 31 minutes 25 seconds on eight cores (was 40 at the last
  landing, 51 before). Two attempts: one make with every build and test run longest first; then
  the rotators' next-state logic under their enable and a quieter PHY model drive (about 30%
  faster enterprise-8ch simulation, same logic, proved equivalent by Yosys) and six long tests
  split into two parts each. The longest part, `multiplane_program` part 0, still simulates
  about 23 minutes at enterprise-8ch (its program times dominate); the bound checkers and the
  assertions' sampled values are the next largest simulation costs.
- `make pnr` (layout of the smallest configuration, gate-level test) is not written; the
  coverage (90% of lines and branches) and mutant targets are not written; `make formal` exists
  but is not in the CI command. The covergroup bins can be read with `make cov-report-top-<cfg>`
  after the top-level runs; it is not part of `make test`.
- A channel presents one slot request at a time: a first read that does not fit holds that
  channel's re-reads back, so if every slot in use belonged to contexts whose re-reads queue
  behind it on the same channel the channel would wait for ever (the pool's progress reserve
  serves the other channels; Buffer manager page, "Not implemented").
- The soft-read combiner and the min-sum decoder each decide at their own acceptance of a pair
  whether its code was ever loaded; a code-table header write between the two acceptances of a
  job on a code never loaded is not refused and would make them disagree (Soft-read combiner
  page, "Not implemented").
- An abort does not cut a bit-flip pass or a min-sum iteration short (the job ends at the next
  boundary), and the combiner still reads and streams the rest of an aborted min-sum load, which
  the decoder drops.
- A write-path CRC mismatch in plane two of a multi-plane program fails both planes with
  INT_DATA_ERR (the die reset drops plane one, whose slots were already released).
- A read aborted behind a same-block predecessor that is not a read completes only after the
  predecessor's array operation ends (Die scheduler page, rule 7), later than "queued operations
  removed" suggests (behind a read it leaves once that read is issued).
- At a 128-bit AXI the completion phase bit relies on the interconnect writing a 16-byte beat in
  one piece (at 64 bits the phase half is written last, after the other half's response); a
  completion entry whose write failed is left without a phase bit, so software steps over it.
- The scheduler's staging count relies on an ordering of the queue manager and the DMA (no
  staging report precedes its program's acceptance; Die scheduler page, rule 4).
- With the randomizer on, the default soft-read table gives half of the weak bits the least
  reliable magnitude (entries 2 and 3 are used by weak bits, entries 1 and 6 never in the
  default read order; Test plan page); every predicted soft decode still succeeds.
- The per-codeword decode checks of the scoreboard run only in `recovery_tiers` and
  `crc_miscorrect` (they need one outstanding command per page).
- `bnf_sched` and `bnf_chseq` have about 720 and 690 lines without comments, past the
  600-line mark, but almost all of it is the port list and the wiring of their submodules
  (about 45 and 130 lines of logic); `bnf_top` is wiring, grouped by unit.
- The write-path CRC test reaches the buffer RAM through hierarchical names: renaming those
  instances breaks the test.
- Testbench sources are formatted and elaborated by slang but not linted with Verilator `-Wall`.
- A re-read can reach a block after a same-block erase: a read's done releases its same-block
  successor (Die scheduler page, rule 9), but a codeword of that read that fails bit-flip
  decoding is re-read later, and re-reads take no part in same-block order; an erase behind the
  read can run first, and the codeword then fails as UNCORR. Found by reading the rules, not by
  a test; the fix would hold a program or erase successor until its predecessor read has no
  codeword left in recovery.
- The channel-sequencer smoke test's NAND model (`flash_smoke`) answers a sequential 31h with
  the page after the last completed array read, not after the read-ahead; the test does not
  drive chained reads with a successor row (the top-level die model has the ONFI behaviour).
