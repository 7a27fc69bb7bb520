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
- `make test-<name>` runs one test; `make list-tests` lists them.

Tools: Verilator 5, slang, Verible, Yosys with `read_slang`, SymbiYosys, g++, Python 3 with
NumPy and galois.

## Layout

`rtl/` (one folder per unit, `rtl/include` shared encodings and the two configurations,
`rtl/common` common cells, `rtl/bnf.f` the file list), `dv/` (`tb` and `env` top-level
environment, `model` reference models, `tests` top-level tests and generated code tables in
`tests/cases`, `checkers` bound SVA checkers, `unit` unit testbenches, `formal`), `doc/`
(specification), `syn/` (SDC, elaboration script), `lint/`, `sw/` (register header and driver).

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
  offline dies and die reset.
- Channel sequencer and PHY adapter per channel: micro-programs for reset, read ID, read status
  (70h, 78h), get/set features, page read, page program, block erase; register-held timing
  parameters; ready/busy watching or status polling; busy time-out with die reset and retry;
  asynchronous FIFOs to the PHY clock, randomizer, gearbox, write-path CRC-32 check.
- Buffer manager and DMA: banked one-port slot RAMs with per-bank arbiters, slot credits with a
  read pool, host-to-slot with CRC-32 insertion, slot-to-host with CRC-32 check, in any order.
- Codec: code-table copies written by broadcast, encoder (two circulants per cycle at
  enterprise), bit-flip decoders, layered offset min-sum decoder with two codewords in flight and
  hazard forwarding, soft-read combiner, recovery controller (bit-flip, hard min-sum, retry
  ladder, soft decode).
- Register file: the register map of the Registers page, 16-entry error log, per-die error
  counters, completion interrupt with count and time-out coalescing, error interrupt,
  performance counters (PHY data words per channel, decoder tiers, min-sum edge updates).

Not yet in RTL (the specification marks them): multi-plane pairing, cache-read chaining, and
suspend and resume in the die scheduler (the sequencer has the suspend and resume micro-programs;
nothing issues them yet); true multi-plane and cache-read commands in the sequencer.

## Measured results

Figures printed by the tests (`MEASURE` lines), from `make test` on the committed tree, fixed
seeds. Targets are the requirements' (enterprise-8ch).

| figure | target | measured | make target |
|---|---|---|---|
| clean 4 KiB read on an idle die: last PHY data beat to completion written | at most 1,000 core cycles | 350 core cycles | `make test-top-read_latency-enterprise` |
| 4 KiB random reads, queue depth 64, 32 dies, tR 5,000 PHY cycles, sparse errors: PHY data cycles busy | at least 90% | 61.5% (lowest channel), 76.9% (average of 8 channels): missed | `make test-top-read_throughput-enterprise` |
| min-sum edge updates per cycle, two codewords in flight, rate-0.903 code | at least 230 of 256 | 254.6 of 256 | `make test-ms-enterprise` |
| encoder cycles per codeword, back to back | at most 330 | 285 | `make test-enc-enterprise` |
| 2,000 fixed-seed codewords per resident code at the specification's error counts, corrected | at least 99% per code | bit-flip 99.25% to 99.85%, hard min-sum 99.70% to 100%, soft min-sum 100% | `make test-codec_stats` |
| read to a programming or erasing die: suspend on the bus after fetch | within 600 core cycles | not measured (suspend not in RTL) | none |
| sequential multi-plane programs: PHY data cycles busy | at least 90% | not measured (multi-plane pairing not in RTL) | none |

Other figures: boot-2ch clean read latency 2,542 core cycles (`make test-top-read_latency-boot`,
no target at boot; the boot bit-flip decoder reads one circulant per cycle); one channel of four
dies in the sequencer and PHY adapter smoke test, 96.5% PHY data cycles busy (`make
test-flash_smoke`). Last full run of `make -k lint test elab` (`.ci/run` on a fresh clone),
before the builds and runs shared one make: lint and elab passed on both configurations, tests
59 passed, 0 failed, in 34 minutes on eight cores. With every build and run in one make of one
job slot per core (and every unit-testbench run, and each resident code of `codec_stats`, a
test of its own) the CI is estimated at 9 to 11 minutes on eight cores, from single-job CPU
times on a shared, loaded machine (not yet run end to end): simulation builds about 2,000 CPU
seconds (the enterprise-8ch top-level testbench 448 s, boot-2ch 194 s, peak 1.4 GB per compile
job), top-level runs about 2,600 s (the longest, `read_throughput` at enterprise-8ch, 213 s),
the other runs about 700 s, lint 48 s, elaboration under a minute. Synthesis and layout (`make synth`, `make pnr`) have not been run: there is no timing
figure at 500 MHz and 200 MHz yet.

## Known issues

- PHY data-busy on 4 KiB random reads at queue depth 64 misses its 90% target: 61.5% on the
  lowest channel, 76.9% on average (`make test-top-read_throughput-enterprise`). A die takes its
  next read only after the previous read's data-out (no cache-read chaining yet), so one die keeps
  the bus at most 31.5% busy and a channel reaches 90% only while all four of its dies have queued
  reads; a channel model of the test's random die choice gives about 83% average at best.
- Multi-plane pairing, cache-read chaining, suspend and resume are not in the die scheduler, and
  true multi-plane and cache-read commands are not in the sequencer: these features of the
  requirements are missing, and the suspend-latency and multi-plane-program targets are not
  measured.
- The coverage (90% of lines and branches) and mutant targets are not written; `make formal`
  exists but is not in the CI command; no cover point of cache reads, multi-plane, suspend or the
  soft tier is hit.
- Synthesis and layout have not been run (`make synth`, `make pnr` do not exist yet), so the
  500 MHz and 200 MHz clocks are not shown; the SDC's crossing constraints are untried.
- The CI time of about 10 minutes is an estimate (see the measured results); it needs eight
  cores, and the builds are done before the first runs start, so the longest enterprise-8ch
  runs end the CI.
- A command offered to the scheduler before its abort broadcast but accepted after it still
  executes (it completes ABORTED).
- At a 128-bit AXI the completion phase bit relies on the interconnect writing a 16-byte beat in
  one piece (at 64 bits the phase half is written last, after the other half's response).
- A codeword whose re-read the scheduler drops (time-out, offline die) reports UNCORR, not the
  die's status: the drop report carries no status.
- The scheduler's staging count relies on an ordering of the queue manager and the DMA (no
  staging report precedes its program's acceptance; Die scheduler page, rule 4).
- The bit-flip decoder has no abort input: an aborted codeword's job runs to its end.
- Buffer allocation has no aging: a large allocation can wait while smaller ones keep fitting.
- The min-sum decoder would hang on a code whose layer holds one block column twice or whose
  iteration has four layer pairs or fewer; no resident code is such (its checkers report it).
- Several modules are past about 600 lines of logic and not yet split: `bnf_chseq`,
  `bnf_chseq_ctx`, `bnf_chseq_gen`, `bnf_regs`, `bnf_rcv`, `bnf_rcv_evt`, `bnf_dma_h2s`,
  `bnf_sched` (and `bnf_top`, which is wiring).
- The write-path CRC test reaches the buffer RAM through hierarchical names: renaming those
  instances breaks the test.
- Testbench sources are formatted and elaborated by slang but not linted with Verilator `-Wall`
  (the scheduler testbench gives about 300 warnings, the protocol checkers 44 BLKSEQ).
