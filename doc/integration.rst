Integration
===========

This page is for the SoC integrator: the top module, its parameters and configurations, clocks
and resets, the memories, the constraints and how to build.

Top module
----------

``bnf_top`` (``rtl/top/bnf_top.v``); the file list is ``rtl/bnf.f`` (use ``-F``, include path
``rtl/include``). Every port is listed in the Interfaces page ("Top-level ports"). All
outputs are registered.

Parameters and configurations
-----------------------------

.. list-table::
   :header-rows: 1

   * - parameter
     - legal values
     - enterprise-8ch
     - boot-2ch
   * - ``NUM_CH``
     - 1 .. 8
     - 8
     - 2
   * - ``DIES_PER_CH``
     - 1 .. 8, ``NUM_CH * DIES_PER_CH <= 32``
     - 4
     - 2
   * - ``NUM_PLANES``
     - 1, 2
     - 2
     - 2
   * - ``NUM_TAGS``
     - power of two, 4 .. 64
     - 64
     - 8
   * - ``PREFETCH``
     - 1 .. 8
     - 8
     - 4
   * - ``AXI_DW``
     - 64, 128
     - 128
     - 64
   * - ``AXI_IDW``
     - 4
     - 4
     - 4
   * - ``AXI_AW``
     - 32 .. 64
     - 48
     - 48
   * - ``NUM_BF``
     - 1 .. 4
     - 2
     - 1
   * - ``CPC``
     - 1, 2
     - 2
     - 1
   * - ``BF_COL_PER_CYC``
     - 0 (one circulant per cycle), 1 (one block column per cycle)
     - 1
     - 0
   * - ``Z_MAX``
     - 32, 64, 128
     - 128
     - 32
   * - ``BC_MAX``, ``BR_MAX``
     - up to 576, 56
     - 144, 14
     - 576, 56
   * - ``NUM_CODES``
     - 1 .. 4
     - 4
     - 2
   * - ``BUF_SLOTS``
     - power of two, >= 8
     - 128
     - 16
   * - ``BUF_BANKS``
     - 1, 2, 4
     - 4
     - 2

A configuration is a localparam include file, ``rtl/include/bnf_cfg_<name>.vh``, one line per
parameter. The testbench includes it; the Makefile turns it into ``-G`` overrides for lint,
elaboration and synthesis. Illegal values stop elaboration with an error naming the check
(``g_chk_<what>``).

Clocks and resets
-----------------

- ``clk``: core clock, 500 MHz target. APB4 and AXI4 are synchronous to it.
- ``phy_clk[c]``: one PHY clock per channel, 200 MHz target, asynchronous to ``clk`` and to each
  other.
- ``rst_n``, ``phy_rst_n[c]``: active-low asynchronous resets, synchronized inside
  (``bnf_rst_sync``). Assert both domains' resets together; the block leaves reset with every
  queue empty, every die idle and every register at its reset value.
- ``test_mode``: high during scan; forces the clock gates on and passes the raw resets through
  the reset synchronizers.
- Clock-domain crossings are only inside ``bnf_phy_adapter`` through ``bnf_fifo_async`` and
  ``bnf_sync_bit``; for CDC sign-off, the Gray pointers and ready/busy levels are the only signals
  that cross.

Memories
--------

All RAMs are behind ``bnf_ram_1p`` (one port) and ``bnf_ram_2p`` (one read, one write port).
The behavioural models are the default; with ``BNF_ASAP7`` defined, arrays of more than 4,096
bits tile the ASAP7 fakeram (one-port) and fakeregfile (two-port) macros
(the Common cells page). To map to another technology, replace the bodies of these two wrappers
and of ``bnf_clk_gate``.

Constraints
-----------

``syn/bnf_top.sdc``: ``clk`` at 2.0 ns, each ``phy_clk[c]`` at 5.0 ns, input and output delays
of a quarter period on every port relative to its own clock (the PHY interface of channel ``c`` to
``phy_clk[c]``, everything else to ``clk``). Every path between ``clk`` and a PHY clock (the
Gray-coded FIFO pointers, the synchronizer inputs and the FIFO storage read by the other side) has
a maximum delay of one core period, so the bits of a pointer arrive within one destination cycle
of each other; hold is not checked between the unrelated clocks, and the PHY clocks are
asynchronous to each other. These constraints have not yet been run through the layout flow.

Software
--------

``sw/bnf_regs.h`` gives the register offsets and fields, ``sw/bnf_drv.c`` a small driver (ring
set-up, submission, completion polling, code-table loading, error-log reads).

Build
-----

``make lint``, ``make test``, ``make elab`` are the per-landing checks; ``make synth`` and
``make pnr`` run the flow (``README.md`` says what has been run).

- Simulation models: one per configuration for the top-level testbench and for each unit
  testbench, each a make file target rebuilt when a source changes. Verilator writes the C++
  and a sub-make compiles it (evaluation code at ``VL_OPT_FAST``, the rest at
  ``VL_OPT_SLOW``, both ``-O1`` by default), so its compile jobs share the job slots of the
  make that runs it.
- ``make test`` runs every test as a make target ``run-<name>`` (output in
  ``build/logs/<name>.log``) in one make with ``JOBS`` job slots (default: the number of
  cores), longest first by the durations in ``dv/test_durations.txt``; each run depends only on
  its own models. Each unit-testbench run (configuration, test, seed) and each resident code of
  the decoding statistics is a test of its own.
- ``make lint`` runs its checks (Verilator and slang per configuration, the Verible format
  check) in parallel; ``make elab`` has one target per configuration.
- The CI command (``.ci/run``) is ``make -k -j<slots> lint test elab``: lint, elaboration,
  builds and test runs share one set of job slots, one per core, fewer when the machine has
  less than 2 GB of memory per core (a top-level testbench compile job takes up to about
  1.4 GB).
