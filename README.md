# Basalt-NFC

An eight-channel NAND flash back-end controller IP with a tiered quasi-cyclic LDPC codec, in
Verilog-2005 (RTL) and SystemVerilog (testbench and bound checkers). It takes commands from four
submission rings in system memory over a 128-bit AXI4 master, schedules them on up to 32 dies,
corrects 2 KiB sectors with bit-flip, hard min-sum and soft min-sum decoding, and writes
completions to one completion ring. Registers sit behind APB4.

```
   APB4 ──> regs ──> irq_cmpl, irq_err            AXI4 master (fetch, completions, DMA)
              │ cfg                                          ▲
              ▼                                              │
   qm (rings, tags, completions) ──cmd──> sched (die table, queues, ordering, suspend)
     ▲                 ▲                         │ die ops
     │ cw reports      │ staged                  ▼
    rcv (tiers) ◄──── dma ◄──► buf (slot banks, credits) ◄──► chseq x N ──► phy adapter x N ──> PHY
     │ jobs                        ▲                             (micro-sequencer)  (phy_clk[c])
     ▼                             │
    codec: encoder, bit-flip x 2, soft combiner, layered min-sum
```

## Build and test

    make -k lint test elab     # the test command; .ci/run installs what it needs and runs it

- `make lint`: Verilator `-Wall` and slang on each configuration, Verible format check
  (waivers with their reasons in `lint/`).
- `make test`: every self-checking unit and top-level test; prints `N passed, N failed`.
- `make elab`: Yosys (`read_slang`) reads the design per configuration and checks for latches,
  combinational loops, undriven and multiply driven nets.
- `make test-<name>` runs one test; `make list-tests` lists them.

Requirements: Verilator 5, slang, Verible, Yosys with `read_slang`, g++, Python 3 with NumPy and
galois.

## Layout

`rtl/` (one folder per unit, `rtl/include` shared definitions and configurations,
`rtl/common` common cells, `rtl/bnf.f` the file list), `dv/` (environment, model, tests,
checkers, unit testbenches, formal), `doc/` (specification), `syn/` (SDC, flow settings),
`lint/`, `sw/` (register header and driver).

## Configurations

| | enterprise-8ch | boot-2ch |
|---|---|---|
| channels x dies | 8 x 4 | 2 x 2 |
| tags, prefetch per ring | 64, 8 | 8, 4 |
| AXI data width | 128 | 64 |
| bit-flip, min-sum decoders | 2, 1 | 1, 1 |
| circulants per cycle | 2 | 1 |
| Z, block columns x rows | 128, 144 x 14 | 32, 576 x 56 |
| resident codes | 4 | 2 |
| buffer slots, banks | 128, 4 | 16, 2 |

## Features and status

The status of each feature and the measured results are listed at the end of this section as
they land.

## Measured results

None yet.

## Known issues

- The unit RTL is being written; `bnf_top` has its final ports but no units wired in yet.
