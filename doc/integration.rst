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
  other. ``clk`` runs at 2.5 to 3 times each PHY clock (nominal 500 and 200 MHz: 2.5).
- ``rst_n``, ``phy_rst_n[c]``: active-low asynchronous resets, synchronized inside
  (``bnf_rst_sync``). Assert both domains' resets together; the block leaves reset with every
  queue empty, every die idle and every register at its reset value. After a reset with dies in
  operation, send every die a reset command before any other command to it.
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

``syn/bnf_top.sdc``: ``clk`` at 2.0 ns, each ``phy_clk[c]`` at 5.0 ns. Every port of ``bnf_top``
has an input or output delay of a quarter period of its own clock (the PHY interface of channel
``c`` to ``phy_clk[c]``, everything else to ``clk``); a unit timed on its own keeps that budget
on the ports it shares with ``bnf_top`` and has an arrival budget on every other port. The
minimum delays, and the flop clock pin from which every port delay counts, are in section
"Synthesis and timing", "Port budgets of the units". ``clk`` and each PHY clock are asynchronous
clock groups that keep their paths timed (``-allow_paths``), and every path between them (the
Gray-coded FIFO pointers, the synchronizer inputs, the FIFO storage read by the other side, the
reset and test-mode levels the PHY side synchronizes) has a maximum delay of one core period of
data path alone (``-ignore_clock_latency``), so the bits of a pointer arrive within one
destination cycle of each other; hold is not checked between the unrelated clocks, and the PHY
clocks are asynchronous to each other. These constraints are those of synthesis and pre-placement
timing ("Synthesis and timing" below) and of the layout ("Layout" below); the exceptions and
their reasons are listed there.

Software
--------

``sw/bnf_regs.h`` gives the register offsets and fields, ``sw/bnf_drv.c`` a small driver (ring
set-up, submission, completion polling, code-table loading, error-log reads).

For a phase of sequential programs without host reads, firmware sets the host-read ring's tag
reserve to 0 (SQ0_ARB ``sq_tag_resv``), the read slot minimum to 0 (POOL ``pool_read_min``;
the progress reserve stays), and stripes consecutive page pairs over the channels before the
dies; the reset values keep tags and slots for reads ("How the targets are met" on the
Architecture page gives the numbers). The reserve and the minimum are set back before reads
resume.

Build
-----

``make lint``, ``make test``, ``make elab`` are the per-landing checks; ``make synth`` and
``make pnr`` run the flow (``README.md`` says what has been run).

- Simulation models: one per configuration for the top-level testbench and for each unit
  testbench, each a make file target rebuilt when a source changes. Verilator writes the C++
  and a sub-make compiles it (evaluation code at ``VL_OPT_FAST``, the rest at
  ``VL_OPT_SLOW``, both ``-O1`` by default), so its compile jobs share the job slots of the
  make that runs it. Verilator writes eight C++ files of evaluation code and eight of the rest
  per model (``VL_GROUPS``); with its default of one file of each per verilation thread, the
  compile of the enterprise-8ch top-level testbench could use at most four job slots.
- ``make test`` runs every test as a make target ``run-<name>`` (output in
  ``build/logs/<name>.log``) in one make with ``JOBS`` job slots (default: the number of
  cores), longest first by the durations in ``dv/test_durations.txt``; each run depends only on
  its own models. Each unit-testbench run (configuration, test, seed) and each resident code of
  the decoding statistics is a test of its own, and so is each part of the long top-level tests
  that are sequences of independent phases (``top-<test>-p<k>-<cfg>``; Test plan, "Top-level
  tests", "Parts").
- ``make lint`` runs its checks (Verilator and slang per configuration, Verilator on every
  unit testbench model with the sources and options of its build, the Verible format check) in
  parallel; ``make elab`` has one target per configuration.
- The CI command (``.ci/run``) is ``make -k -j<slots> lint test elab formal``: lint,
  elaboration, builds, test runs and the proofs (one make target per SymbiYosys task, the
  longest about four minutes; Test plan, "Formal proofs") share one set of job slots, one per
  core, fewer when the machine has
  less than 2 GB of memory per core (a top-level testbench compile job takes up to about
  1.4 GB).
- Where the time goes: the enterprise-8ch top-level testbench simulates about 1,400 to 2,000
  core cycles per second on one core of a loaded machine. A profile (``perf`` on a
  ``multiplane_program`` run) puts most of it in the evaluation of the design and its bound
  checkers in every core cycle, whatever the units are doing (Verilator evaluates every
  combinational block in every cycle of its clock); the sampled values of the concurrent
  assertions, copied at every time step (every edge of the nine clocks), took about 8% and, since
  the sequencer-engine, FIFO and round-robin checkers read one vector each, about 4%; the
  testbench classes (PHY, die and AXI models, firmware, scoreboard) with their coroutines about
  5%, the codec model's C++ under 1% (Test plan, "Simulation cost", for the profile of the three
  longest tests and the before and after figures). The longest tests therefore bound the CI
  time: the first part of ``multiplane_program`` and ``program_throughput`` at enterprise-8ch,
  about 2.7 and 2.5 million core cycles.
- CI time, projected and not measured: the last CI run took 40 minutes on eight cores, its tests
  14,300 s of simulation (``dv/test_durations.txt``), the longest 1,800 s. The rotator computed only
  under its enable takes 21 to 25% off the enterprise-8ch top-level runs and the PHY model's
  change-only drives about 3% more (CPU time of the same window, both builds run at once; together,
  on a quiet machine, ``multiplane_program`` 1,511 to 2,028 core cycles per second and
  ``ctab_reject`` 1,600 to 2,054), so the enterprise-8ch tests, 11,700 s in that run, go to about
  9,000 s (with the repeated set-up of the parts); with the boot-2ch and unit tests unchanged (at
  boot-2ch, where the rotators are 32 elements wide, ``multiplane_program`` and ``recovery_tiers``
  run 300,000 core cycles within 3% of their time before, either way) the total is about 11,600 s,
  24 minutes over eight slots, and the longest test, the first part of ``multiplane_program``, takes
  about 1,300 s after the enterprise-8ch build: about 30 minutes. The requirements' ten minutes are
  not reached.

Synthesis and timing
--------------------

``make synth`` synthesizes the design on ASAP7 with the stock OpenROAD flow (ORFS in
``$FLOW_HOME``, which must be set) and times the netlists before placement (OpenSTA inside
OpenROAD). ``syn/config.mk`` is the
flow's design configuration, ``syn/synth.mk`` the make rules, ``syn/synth_sta.tcl`` the timing
script and ``syn/synth_report.py`` the report reader.

How to run::

    make synth                           # enterprise, unit by unit, two units at a time
    make synth SYNTH_CFG=boot            # another configuration
    make synth-unit-bnf_ldpc_ms          # one unit: flow and STA only
    make synth-report                    # re-read the reports of the last run
    make synth SYNTH_MODE=top            # the whole bnf_top as one run (see below)

``SYNTH_JOBS`` (2) sets how many units run at a time, ``SYNTH_CORES`` (3) the flow's
``NUM_CORES``. Everything is written under ``build/synth/<module>/`` (the flow's ``logs``,
``objects``, ``reports``, ``results``; ``flow.log``; the STA reports in ``sta/``), and the
summary to ``build/synth/summary.txt``. ``make synth`` fails if a flow or STA run fails, if a
unit of ``bnf_top`` has no result (``syn/synth_report.py`` reads the units from
``rtl/top/bnf_top.v``, so a ``SYNTH_UNITS`` that leaves one out fails too, unless ``bnf_top`` was
synthesized whole), if a report is missing or unreadable, or if any timed endpoint misses setup
or hold at either corner. A change of the SDC that keeps the clock period reruns only the STA:
the flow's synthesis reads nothing else of the SDC, and ``syn/synth.mk`` passes its clock-period
file to the flow as up to date while the period is unchanged.

What it does, per run:

1. The flow's ``synth`` step with ``DESIGN_NAME`` the module, the Slang front end
   (``SYNTH_HDL_FRONTEND = slang``, ``SYNTH_ARGS = -noabc``), the files of ``rtl/bnf.f``, the
   include folders ``rtl/include`` plus the ``+incdir+`` entries of the lists, the define
   ``BNF_ASAP7`` (the RAM wrappers tile fakeram7 / fakeregfile macros for arrays over 4,096
   bits; the flow refuses larger inferred memories), and the macros' LEF and Liberty files in
   ``ADDITIONAL_LEFS`` / ``ADDITIONAL_LIBS``. Corners ``WC`` (synthesis corner) and ``BC``.
2. OpenROAD on the netlist (``results/asap7/<module>/base/1_2_yosys.v``) with the platform's
   LEF files and ``syn/bnf_top.sdc``, once with the WC Liberty files (SS, 0.63 V, 100 C) and
   once with the BC ones (FF, 0.77 V, 25 C), macros included: ``repair_design`` (the electrical
   repair that the flow makes before any timing-driven step: buffers for the libraries' slew,
   capacitance and fan-out limits, with the platform's don't-use cells, no sizing for timing),
   then the timing checks below.
3. ``syn/synth_report.py``: per unit cell count, area and macros; per corner, clock and check
   the worst and total negative slack and the failing endpoints; the 20 worst setup paths per
   clock with the RTL register names behind the netlist names; then the total, each unit
   counted as many times as ``bnf_top`` instantiates it.

Unit by unit. The enterprise configuration does not fit one run: its units add up to about 2.3
million cells (one channel sequencer alone is about 39,000, the min-sum decoder about 330,000),
far past what one synthesis run does in reasonable time and memory and what the machine lays out
(about 60,000 cells take 18 GB). ``make synth`` therefore synthesizes each module that
``bnf_top`` instantiates, once, with the parameter values ``bnf_top`` gives that instance
(each ``.P (expr)`` of the instance becomes ``P`` = the value of ``expr`` in ``bnf_top`` at the
configuration, its own localparams such as ``WORD_W``, ``SLOT_W`` and ``CNT_W`` included;
``syn/unit_params.py`` reads them from ``rtl/top/bnf_top.v``, so the list follows the RTL, and
stops the run on an expression it cannot evaluate):

===================  ==========  =======================================================================================
Unit                 Instances   Parameters
===================  ==========  =======================================================================================
``bnf_rst_sync``     1           STAGES = 2
``bnf_regs``         1           NUM_CH, DIES_PER_CH, NUM_TAGS, AXI_DW, NUM_BF, CPC, Z_MAX, BC_MAX, BR_MAX, NUM_CODES,
                                 BUF_SLOTS, BCH_T_MAX, XOR_CTX
``bnf_axi_mst``      1           AXI_DW, AXI_IDW, AXI_AW
``bnf_qm``           1           NUM_CH, DIES_PER_CH, NUM_TAGS, PREFETCH, AXI_DW, AXI_IDW, AXI_AW, NUM_CODES, XOR_CTX
``bnf_sched``        1           NUM_CH, DIES_PER_CH, NUM_PLANES, NUM_TAGS, BUF_SLOTS
``bnf_chseq``        ``NUM_CH``  DIES_PER_CH, NUM_TAGS, BUF_SLOTS, NUM_CODES
``bnf_phy_adapter``  ``NUM_CH``  DIES_PER_CH, NUM_TAGS, BUF_SLOTS, AXI_DW, Z_MAX, BC_MAX
``bnf_buf``          1           NUM_CH, NUM_BF, AXI_DW, Z_MAX, BC_MAX, BUF_SLOTS, BUF_BANKS
``bnf_dma``          1           XOR_CTX, NUM_TAGS, AXI_DW, AXI_AW, Z_MAX, BC_MAX, BUF_SLOTS, NUM_CODES, BCH_T_MAX
``bnf_xor``          1           XOR_CTX, AXI_DW, Z_MAX, BC_MAX
``bnf_xor_rb``       1           NUM_CH, DIES_PER_CH, NUM_TAGS, AXI_DW, AXI_AW, NUM_CODES, RB_PAR, Z_MAX, BC_MAX, BUF_SLOTS
``bnf_rcv``          1           NUM_CH, DIES_PER_CH, NUM_TAGS, NUM_BF, BUF_SLOTS
``bnf_ldpc_enc``     1           Z_MAX, BC_MAX, BR_MAX, NUM_CODES, AXI_DW, CPC, BUF_SLOTS, NUM_TAGS
``bnf_ldpc_bf``      ``NUM_BF``  Z_MAX, BC_MAX, BR_MAX, NUM_CODES, AXI_DW, BF_COL_PER_CYC, BUF_SLOTS
``bnf_ldpc_soft``    1           Z_MAX, BC_MAX, NUM_CODES, AXI_DW, BUF_SLOTS
``bnf_ldpc_ms``      1           Z_MAX, BC_MAX, BR_MAX, NUM_CODES, AXI_DW, CPC, BUF_SLOTS
``bnf_bch_rd``       1           NUM_BF, NUM_CODES, AXI_DW, T_MAX = BCH_T_MAX, P = BCH_P, WORD_W = $clog2(BC_MAX * Z_MAX /
                                 AXI_DW), SLOT_W = $clog2(BUF_SLOTS), CTX_W = SLOT_W
``bnf_rlt_sweep``    1           NUM_CH, DIES_PER_CH, NUM_TAGS, CNT_W = $clog2(BC_MAX * Z_MAX + 1)
===================  ==========  =======================================================================================

The glue left in ``bnf_top`` itself (the OR of the code-busy flags, the pool-free padding) is
not synthesized on its own. ``SYNTH_MODE=top`` runs the whole ``bnf_top`` instead, for a
configuration small enough.

Port budgets of the units. The ports of ``bnf_top`` keep their system budget, a quarter of their
clock's period outside the block (500 ps on ``clk``, 1,250 ps on a PHY clock), also where they
are ports of a unit (the APB and interrupt ports of ``bnf_regs``, the AXI ports of
``bnf_axi_mst``, the PHY interface and ``test_mode`` of ``bnf_phy_adapter``, ``rst_n_in`` and
``test_mode`` of ``bnf_rst_sync``). Every other unit port is an internal net of ``bnf_top`` and
has an arrival budget: the time after the ``clk`` edge by which the driving unit has it settled
(its output delay is the period less the arrival) and from which the receiving units count (their
input delay is the arrival). A flop-to-flop path from one unit to another thus gets the arrival
in the driver and the rest of the period in the receiver, one period in all; the default arrival
is half a period, 1,000 ps. A unit with a combinational path from an input to an output adds its
part in the middle: the path gets the output's arrival less the input's in that unit, the driver
of the input and the receiver of the output the two ends, again one period in all, however many
units the chain crosses. ``syn/bnf_top.sdc`` gives the arrival of every port that differs from
the default, unit by unit (``bnf_port_budget``), and names in its comments every
input-to-output path of every unit. The minimum (hold) delay is 20 ps on every input and 0 on
every output, so hold is checked on each side of a port (an input changes no sooner than the
clock to output of the neighbour's flop, at least 27 ps at BC; 20 ps is above a flop's hold
time at both corners). Every port delay counts from the arrival of the port's clock at the
clock pin of one of the design's own flops (``-reference_pin``): the flops at the other end of a
port, a neighbouring unit's or the SoC's, sit on the same balanced clock tree once integrated.
Before clock-tree synthesis (ideal clocks) that is the clock edge; after it, the tree's insertion
delay, so a unit laid out on its own meets hold and setup at its ports against a neighbour
clocked as late as its own flops (an ideal clock at the port would ask hold repair to delay
every input by the whole insertion delay).

The input-to-output paths are all those that OpenSTA finds from an input port to an output port of
each unit synthesized in both configurations (every input timed to every output; both have the same
paths, only deeper at enterprise-8ch). The arrivals were chosen, per net, from the synthesis of both
configurations (``make synth`` and ``make synth SYNTH_CFG=boot``), so that every part of every chain
(driver's flops to the port, the paths below, the port to the receiver's flops) meets its budget at
WC and BC in both before placement, with at least 100 ps to spare at WC at boot-2ch; at
enterprise-8ch the least left was 13.5 ps (``bnf_dma``'s ``dh_xe_staged`` from ``enc_done_slot``),
and is 7.9 ps in ``bnf_buf`` synthesized later with the slot pool's present write-pool rule. "logic"
is the worst path at WC of the two configurations, "left" the least, over both, of the output's
arrival less an input's arrival less that input's path. Buses are named without their index.
``bnf_qm`` and ``bnf_sched`` were synthesized after the arrivals were chosen: their rows give the
boot-2ch figures of the earlier synthesis, and their own paths meet the budgets (``bnf_qm`` in both
configurations, ``bnf_sched`` at boot-2ch; below). ``bnf_qm``'s ``qm_pc_open`` at 500 ps, like
``qm_ab_aborted`` at 500 ps, comes straight from a register (the open-tag bits of the queue
manager's pieces).

.. list-table::
   :header-rows: 1
   :widths: 14 18 48 8 8

   * - unit
     - output (arrival, ps)
     - inputs (arrival, ps)
     - logic, ps
     - left, ps
   * - ``bnf_axi_mst``
     - ``dh_ar_ready`` (1000)
     - ``qf_ar_valid`` (500); ``dh_ar_valid`` (690)
     - 179
     - 143
   * - ``bnf_axi_mst``
     - ``ds_aw_ready`` (1000)
     - ``ds_aw_valid``, ``qc_aw_valid`` (500)
     - 216
     - 284
   * - ``bnf_axi_mst``
     - ``qc_aw_ready`` (1000)
     - ``ds_aw_valid``, ``qc_aw_valid`` (500)
     - 102
     - 398
   * - ``bnf_axi_mst``
     - ``qf_ar_ready`` (1000)
     - ``qf_ar_valid`` (500); ``dh_ar_valid`` (690)
     - 129
     - 206
   * - ``bnf_bch_rd``
     - ``ev_corr`` (1100)
     - ``bc_res_ready`` (950)
     - 26
     - 124
   * - ``bnf_bch_rd``
     - ``ev_fail`` (1100)
     - ``bc_res_ready`` (950)
     - 26
     - 124
   * - ``bnf_bch_rd``
     - ``ev_nz`` (1200)
     - ``bf_res_ready``, ``ms_res_ready`` (1000)
     - 98
     - 102
   * - ``bnf_buf``
     - ``cs_alloc_ready`` (1250)
     - ``cfg_pool_read_min``, ``cs_alloc_n``, ``cs_alloc_pool``, ``dh_alloc_pool`` (250); ``dh_alloc_n`` (490); ``cs_alloc_valid``, ``cs_rc_alloc_n``, ``cs_rc_alloc_valid``, ``dh_alloc_valid`` (500)
     - 846
     - 18
   * - ``bnf_buf``
     - ``cs_rc_alloc_ready`` (1250)
     - ``cfg_pool_read_min``, ``cs_alloc_n``, ``cs_alloc_pool``, ``dh_alloc_pool`` (250); ``dh_alloc_n`` (490); ``cs_alloc_valid``, ``cs_rc_alloc_n``, ``cs_rc_alloc_valid``, ``dh_alloc_valid`` (500)
     - 846
     - 18
   * - ``bnf_buf``
     - ``dh_alloc_ready`` (1200)
     - ``cfg_pool_read_min``, ``cs_alloc_n``, ``cs_alloc_pool``, ``dh_alloc_pool`` (250); ``dh_alloc_n`` (490); ``cs_alloc_valid``, ``cs_rc_alloc_n``, ``cs_rc_alloc_valid``, ``dh_alloc_valid`` (500)
     - 780
     - 34
   * - ``bnf_buf``
     - ``dh_free_ready`` (1000)
     - ``ph_free_valid`` (350); ``dh_free_valid``, ``ds_free_valid``, ``rc_free_valid``, ``sd_free_valid`` (500)
     - 498
     - 152
   * - ``bnf_buf``
     - ``ds_free_ready`` (1000)
     - ``ph_free_valid`` (350); ``dh_free_valid``, ``ds_free_valid``, ``rc_free_valid``, ``sd_free_valid`` (500)
     - 520
     - 130
   * - ``bnf_buf``
     - ``ph_free_ready`` (1000)
     - ``ph_free_valid`` (350); ``dh_free_valid``, ``ds_free_valid``, ``rc_free_valid``, ``sd_free_valid`` (500)
     - 524
     - 126
   * - ``bnf_buf``
     - ``rc_free_ready`` (1000)
     - ``ph_free_valid`` (350); ``dh_free_valid``, ``ds_free_valid``, ``rc_free_valid``, ``sd_free_valid`` (500)
     - 462
     - 188
   * - ``bnf_buf``
     - ``sd_free_ready`` (1250)
     - ``ph_free_valid`` (350); ``dh_free_valid``, ``ds_free_valid``, ``rc_free_valid``, ``sd_free_valid`` (500)
     - 727
     - 173
   * - ``bnf_chseq``
     - ``cs_sw_start`` (1500)
     - ``cfg_to_erase``, ``cfg_to_other``, ``ph_st_valid`` (500); ``cfg_to_prog``, ``cfg_to_read`` (750); ``cfg_poll_mode``, ``cfg_retry_max``, ``ph_rb_n``, ``ph_st_data`` (1000)
     - 720
     - 7
   * - ``bnf_dma``
     - ``da_data`` (1250)
     - ``ds_rdat_data``, ``xo_rdat_data`` (1000)
     - 182
     - 68
   * - ``bnf_dma``
     - ``da_valid`` (1000)
     - ``ds_rdat_valid``, ``xo_rdat_valid`` (750)
     - 130
     - 120
   * - ``bnf_dma``
     - ``dh_r_ready`` (1000)
     - ``dh_wr_ready`` (750)
     - 116
     - 134
   * - ``bnf_dma``
     - ``dh_xa_valid`` (1000)
     - ``dh_wr_ready`` (750)
     - 98
     - 152
   * - ``bnf_dma``
     - ``dh_xe_clear`` (1530)
     - ``dh_stg_ready``, ``enc_done_slot``, ``enc_done_valid`` (500); ``ctab_hold``, ``dh_xr_req_ready``, ``qm_h2s_code``, ``qm_h2s_valid`` (1000); ``dh_alloc_ready`` (1200)
     - 646
     - 52
   * - ``bnf_dma``
     - ``dh_xe_mfail`` (1000)
     - ``dh_stg_ready``, ``enc_done_valid`` (500)
     - 196
     - 304
   * - ``bnf_dma``
     - ``dh_xe_sinc`` (1250)
     - ``xs_broken``, ``xs_count`` (750)
     - 357
     - 143
   * - ``bnf_dma``
     - ``dh_xe_staged`` (1000)
     - ``dh_stg_ready``, ``enc_done_slot``, ``enc_done_valid`` (500)
     - 486
     - 14
   * - ``bnf_dma``
     - ``dh_xe_staged_ctx`` (1000)
     - ``enc_done_slot`` (500)
     - 362
     - 138
   * - ``bnf_dma``
     - ``ds_b_ready`` (1000)
     - ``ds_b_id`` (750)
     - 103
     - 147
   * - ``bnf_dma``
     - ``ds_rdat_ready`` (1000)
     - ``ds_w_ready`` (750)
     - 75
     - 175
   * - ``bnf_dma``
     - ``ds_w_data`` (1250)
     - ``ds_rdat_data``, ``xo_rdat_data`` (1000)
     - 179
     - 71
   * - ``bnf_dma``
     - ``ds_w_last`` (1250)
     - ``ds_rdat_last``, ``xo_rdat_last`` (1000)
     - 136
     - 114
   * - ``bnf_dma``
     - ``ds_w_valid`` (1000)
     - ``ds_rdat_valid``, ``xo_rdat_valid`` (750)
     - 130
     - 120
   * - ``bnf_dma``
     - ``enc_done_ready`` (1000)
     - ``dh_stg_ready`` (500)
     - 32
     - 468
   * - ``bnf_dma``
     - ``qm_h2s_ready`` (1250)
     - ``ctab_hold``, ``qm_h2s_code`` (1000)
     - 216
     - 34
   * - ``bnf_dma``
     - ``rc_s2h_ready`` (1250)
     - ``xo_valid`` (1000)
     - 130
     - 120
   * - ``bnf_dma``
     - ``xo_rdat_ready`` (1000)
     - ``ds_w_ready`` (750)
     - 75
     - 175
   * - ``bnf_dma``
     - ``xs_xr_ready`` (1000)
     - ``dh_wr_ready`` (750)
     - 116
     - 134
   * - ``bnf_ldpc_bf``
     - ``bf_job_ready`` (1000)
     - ``bf_job_code`` (500); ``ctab_hold`` (750)
     - 198
     - 96
   * - ``bnf_ldpc_enc``
     - ``enc_job_ready`` (1250)
     - ``ctab_hold``, ``enc_job_code`` (750)
     - 270
     - 230
   * - ``bnf_ldpc_ms``
     - ``ms_job_ready`` (1000)
     - ``ctab_hold``, ``ms_job_code``, ``sc_pair_valid`` (750)
     - 176
     - 74
   * - ``bnf_ldpc_ms``
     - ``ms_pair_take`` (1250)
     - ``ctab_hold``, ``ms_job_code``, ``sc_pair_valid`` (750); ``ms_job_valid`` (1000)
     - 293
     - 111
   * - ``bnf_ldpc_soft``
     - ``sc0_rdat_ready`` (1250)
     - ``sc0_rdat_valid``, ``sc1_rdat_valid``, ``sc2_rdat_valid`` (500); ``sc_llr_ready`` (750)
     - 334
     - 247
   * - ``bnf_ldpc_soft``
     - ``sc1_rdat_ready`` (1250)
     - ``sc0_rdat_valid``, ``sc1_rdat_valid``, ``sc2_rdat_valid`` (500); ``sc_llr_ready`` (750)
     - 362
     - 219
   * - ``bnf_ldpc_soft``
     - ``sc2_rdat_ready`` (1250)
     - ``sc0_rdat_valid``, ``sc1_rdat_valid``, ``sc2_rdat_valid`` (500); ``sc_llr_ready`` (750)
     - 384
     - 197
   * - ``bnf_ldpc_soft``
     - ``sc_job_ready`` (1250)
     - ``sc_job_code`` (750); ``ctab_hold`` (1000)
     - 417
     - 34
   * - ``bnf_phy_adapter``
     - ``cs_free_ready`` (1250)
     - ``ph_free_ready`` (1000)
     - 104
     - 146
   * - ``bnf_phy_adapter``
     - ``ph_rdat_ready`` (1250)
     - ``ph_rdat_valid`` (750)
     - 386
     - 114
   * - ``bnf_qm``
     - ``mr_take`` (1500)
     - ``mr_ring``, ``mr_valid`` (1000)
     - 287
     - 213
   * - ``bnf_qm``
     - ``rc_cw_ready`` (1000)
     - ``sd_done_valid``, ``xd_valid`` (500); ``rc_cw_valid``, ``xc_valid`` (750)
     - 166
     - 165
   * - ``bnf_qm``
     - ``sd_done_ready`` (1000)
     - ``sd_done_valid``, ``xd_valid`` (500)
     - 116
     - 384
   * - ``bnf_qm``
     - ``sts_abort_busy`` (1000)
     - ``rg_abort_valid`` (750)
     - 90
     - 160
   * - ``bnf_qm``
     - ``xc_ready`` (1000)
     - ``sd_done_valid``, ``xd_valid`` (500); ``xc_valid`` (750)
     - 136
     - 168
   * - ``bnf_qm``
     - ``xd_ready`` (1000)
     - ``xd_valid`` (500)
     - 76
     - 424
   * - ``bnf_rcv``
     - ``bc_res_ready`` (950)
     - ``bc_res_ctx``, ``bc_res_valid``, ``ds_done_ctx``, ``ds_done_valid``, ``ms_res_ctx``, ``ms_res_valid`` (500)
     - 335
     - 115
   * - ``bnf_rcv``
     - ``bf_res_ready`` (1000)
     - ``bc_res_ctx``, ``bc_res_valid``, ``bf_res_ctx``, ``bf_res_valid``, ``ds_done_ctx``, ``ds_done_valid``, ``ms_res_ctx``, ``ms_res_valid`` (500)
     - 385
     - 115
   * - ``bnf_rcv``
     - ``ds_done_ready`` (1000)
     - ``ds_done_ctx``, ``ds_done_valid`` (500)
     - 273
     - 227
   * - ``bnf_rcv``
     - ``ms_res_ready`` (1000)
     - ``ds_done_ctx``, ``ds_done_valid``, ``ms_res_ctx``, ``ms_res_valid`` (500)
     - 372
     - 128
   * - ``bnf_rcv``
     - ``ph_cw_ready`` (1500)
     - ``bc_res_ctx``, ``bc_res_valid``, ``bf_res_ctx``, ``bf_res_valid``, ``ds_done_ctx``, ``ds_done_valid``, ``ms_res_ctx``, ``ms_res_valid`` (500); ``ph_cw_rctx``, ``ph_cw_rctx_vld``, ``ph_cw_slot``, ``sd_rd_drop_ctx`` (750); ``ph_cw_valid``, ``sd_rd_drop_valid`` (1000)
     - 639
     - 103
   * - ``bnf_rcv``
     - ``sd_rd_drop_ready`` (1250)
     - ``bc_res_ctx``, ``bc_res_valid``, ``bf_res_ctx``, ``bf_res_valid``, ``ds_done_ctx``, ``ds_done_valid``, ``ms_res_ctx``, ``ms_res_valid`` (500); ``sd_rd_drop_ctx`` (750); ``sd_rd_drop_valid`` (1000)
     - 391
     - 113
   * - ``bnf_rst_sync``
     - ``rst_n_out`` (1000)
     - ``rst_n_in``, ``test_mode`` (500)
     - 44
     - 456
   * - ``bnf_sched``
     - ``rc_rd_ready`` (1000)
     - ``qm_cmd_valid`` (750)
     - 79
     - 171
   * - ``bnf_xor``
     - ``sts_xor_ctx_state`` (1250)
     - ``dh_xrec_ctx``, ``dh_xrec_live``, ``dh_xrec_mode`` (750)
     - 218
     - 282
   * - ``bnf_xor_rb``
     - ``dh_ar_ready`` (1250)
     - ``m_ar_ready`` (1000)
     - 22
     - 228
   * - ``bnf_xor_rb``
     - ``dh_r_data`` (1000)
     - ``m_r_data`` (750)
     - 21
     - 229
   * - ``bnf_xor_rb``
     - ``dh_r_id`` (1000)
     - ``m_r_id`` (500)
     - 21
     - 479
   * - ``bnf_xor_rb``
     - ``dh_r_last`` (1000)
     - ``m_r_last`` (750)
     - 21
     - 229
   * - ``bnf_xor_rb``
     - ``dh_r_resp`` (1000)
     - ``m_r_resp`` (500)
     - 21
     - 479
   * - ``bnf_xor_rb``
     - ``dh_r_valid`` (1000)
     - ``m_r_id`` (500); ``m_r_valid`` (750)
     - 84
     - 228
   * - ``bnf_xor_rb``
     - ``m_ar_addr`` (1250)
     - ``dh_ar_addr`` (1000)
     - 52
     - 198
   * - ``bnf_xor_rb``
     - ``m_ar_id`` (1000)
     - ``dh_ar_id`` (750)
     - 29
     - 221
   * - ``bnf_xor_rb``
     - ``m_ar_len`` (1250)
     - ``dh_ar_len`` (1000)
     - 52
     - 198
   * - ``bnf_xor_rb``
     - ``m_ar_valid`` (690)
     - ``dh_ar_valid`` (500)
     - 28
     - 162
   * - ``bnf_xor_rb``
     - ``m_r_ready`` (1250)
     - ``m_r_id`` (500); ``dh_r_ready`` (1000)
     - 103
     - 221
   * - ``bnf_xor_rb``
     - ``mr_valid`` (1000)
     - ``ab_aborted`` (500)
     - 375
     - 125
   * - ``bnf_xor_rb``
     - ``xa_tag`` (1250)
     - ``ab_aborted``, ``pc_open`` (500)
     - 631
     - 119
   * - ``bnf_xor_rb``
     - ``xa_valid`` (1250)
     - ``ab_aborted``, ``pc_open`` (500)
     - 516
     - 234

``bnf_chseq``'s row: "left" is of the enterprise-8ch synthesis with the suspend withdrawal (7.3
ps, from ``cfg_poll_mode``; 14 ps when the arrivals were chosen), "logic" of the synthesis when
they were chosen (that run's per-input paths were not measured again).

None of these paths has to be registered to fit one period before placement. The deepest, where
layout could first use up the budget, are, at enterprise-8ch (boot-2ch in brackets),
``bnf_buf``'s slot grants (``*_alloc_ready``, about 850 ps (700 ps) through the pool's read
minimum and the request counts), ``bnf_chseq``'s ``cs_sw_start`` (about 720 ps (680 ps) from the
time-out settings), ``bnf_dma``'s ``dh_xe_clear`` (about 650 ps (630 ps) from the encoder's done
slot), ``bnf_rcv``'s ``ph_cw_ready`` (about 640 ps (390 ps) from the codeword's slot and read
context) and ``bnf_xor_rb``'s ``xa_tag`` (about 630 ps (270 ps) from the aborted and open tag
vectors). The least left, at enterprise-8ch, are those of ``dh_xe_staged`` (13.5 ps),
``cs_sw_start`` (14.2 ps when the arrivals were chosen, 7.3 ps with the suspend withdrawal) and
``cs_alloc_ready`` / ``cs_rc_alloc_ready`` (17.9 ps when the arrivals were chosen, 7.9 ps with the
slot pool's present write-pool rule).

With these budgets no unit synthesized has a failing setup endpoint at WC or BC in either
configuration. ``make synth SYNTH_CFG=boot`` (555,611 cells, each unit times its instances): least
slack at WC 84.7 ps (``bnf_qm``), then 101.0 ps (``bnf_dma``, ``dh_alloc_ready`` to
``dh_xe_clear``), at BC 136.8 ps (``bnf_bch_rd``, ``bc_res_ready`` to ``ev_corr``); ``bnf_sched``
128.5 ps at WC. ``make synth`` (1,767,473 cells for the 17 units other than ``bnf_sched``, whose
enterprise-8ch run has not finished): least slack at WC 7.3 ps (``bnf_chseq``, ``cfg_poll_mode``
to ``cs_sw_start``, with the suspend withdrawal's terms in the busy wait's next-state logic;
14.2 ps from ``cfg_retry_max`` before), 7.9 ps (``bnf_buf``, ``cs_rc_alloc_valid`` to
``cs_alloc_ready``) and 13.5 ps (``bnf_dma``, ``enc_done_slot`` to ``dh_xe_staged``), all port
paths; at BC 136.8 ps, the same path as at boot-2ch. Hold fails at
macro input pins, by 30.0 ps, in two units: ``bnf_ldpc_ms``, whose ``ctab_wr_data`` port drives the
code-table macros' data pins directly (their 50 ps hold time is above the 20 ps minimum input delay;
323 endpoints at WC and 803 at BC at boot-2ch, 646 and 3,634 at enterprise-8ch, the BC ones
including flops wired straight into macro data pins), and ``bnf_qm`` at enterprise-8ch (its
``ds_tt_tag`` port and flops into the tag table's and prefetch RAM's macros: 12 at WC, 227 at BC);
every other unit meets hold at both corners (least slack 1.1 ps at WC, 10.0 ps at BC, a flop
sampling an input port).

What is timed before placement. Only data pins: the reset nets are not buffered before placement
(one net drives every flop's asynchronous set or reset), so recovery and removal checks mean
nothing yet. ``syn/synth_sta.tcl`` checks setup (max) and hold (min) on the D pin of every flop
(``all_registers -data_pins`` without the SETN/RESETN pins it also returns), on every input pin
of a fakeram7 / fakeregfile macro except its clocks, and on every output port. Clocks are ideal
and there are no wire parasitics, so the figures are optimistic for long wires; they rank the
logic depth of each stage, the first thing to fix.

Reading the reports. Each listed path carries its logic levels and its slowest stage (delay,
cell, fan-out), and the failing endpoints are grouped by start and end register with the bit
indices folded, so one line stands for one bus. Two kinds of failure are not logic depth:

- One slow stage with a large fan-out to macro pins. Yosys/ABC does not see the macros' pin
  capacitance (about 5 fF each, several standard-cell inputs), so a flop that drives the write
  enable or address of tens of macros is left unbuffered and one inverter carries the whole
  load: before ``repair_design`` a bank write enable of ``bnf_buf`` missed by 515 ps and the
  write strobe of ``bnf_ldpc_ms`` by 261 ps. ``syn/synth_sta.tcl`` therefore times the netlist
  after ``repair_design``, as the flow does (floorplan and placement); the RTL could also
  register a copy of the signal per group of macros.
- Hold misses of a picosecond or two at BC from a flop straight into a macro data pin: the
  macros' hold time (50 ps) is a little above a flop's fastest clock-to-output, with ideal
  clocks. Hold repair after clock-tree synthesis fixes these.

The summary names the RTL register of each netlist flop (Yosys keeps the register name and adds
a ``$_DFF..._`` suffix); a register that drives an output port directly may carry the port's name
instead (``u_node.f_v`` in ``bnf_ldpc_ms`` is ``nd_f_v_q`` of ``bnf_ldpc_ms_node``).

Layout
------

``make pnr`` lays out the smallest shipped configuration, boot-2ch, with the stock OpenROAD
flow on ASAP7 (ORFS in ``$FLOW_HOME``) from synthesis through detailed routing, then times the
routed design at both corners. It uses the flow configuration and the SDC of ``make synth``
(``syn/config.mk``, ``syn/bnf_top.sdc``); ``syn/pnr.mk`` holds the make rules,
``syn/pnr_sta.tcl`` the routed timing and ``syn/pnr_report.py`` the report reader. It is not
part of the per-landing CI.

How to run::

    make pnr                               # every unit of bnf_top, one at a time, then the report
    make pnr PNR_UNITS="bnf_phy_adapter"   # some units only (the report then fails: no layout of the others)
    make pnr-unit-bnf_chseq                # one unit: flow, final report, routed timing
    make pnr-sta-bnf_chseq                 # routed timing of a finished layout only
    make pnr-report                        # re-read the reports

``PNR_CFG`` (boot) picks the configuration, ``PNR_CORES`` (3) the flow's ``NUM_CORES``.
Everything is written under ``build/pnr/<module>/`` (the flow's ``logs``, ``objects``,
``reports``, ``results``; ``flow.log``; ``sta/``), the summary to ``build/pnr/summary.txt``.

Unit by unit. boot-2ch synthesizes whole to 446,405 cells, 114,487 um^2 and 184 macros
(``make synth SYNTH_CFG=boot SYNTH_MODE=top``). About 30,000 cells route in an hour on the
machines of this project and one layout run should end within about four hours, so the whole
top does not route here: each module that ``bnf_top`` instantiates is laid out on its own, as in
``make synth`` (the same units, the parameters of its instance, its ports constrained by the
same SDC and its unit port budgets, "Synthesis and timing" above), a repeated unit once.
``PNR_UNITS`` lists the units in the order they are run; by default it is every module that
``bnf_top`` instantiates, once, in the order of ``rtl/top/bnf_top.v`` (the units of ``make
synth``). ``syn/pnr_report.py`` reads the list of units from ``rtl/top/bnf_top.v`` itself: a
unit of ``bnf_top`` with no layout result, because ``PNR_UNITS`` left it out or its folder or a
report is missing, is named in the summary as having no layout and fails the report, so ``make
pnr`` passes only when every unit of ``bnf_top`` is laid out and clean (or ``bnf_top`` is laid
out whole).

Flow settings (``syn/config.mk``), beyond those of synthesis:

- Die from the synthesized area: ``CORE_UTILIZATION`` 40 % (``BNF_CORE_UTIL``, per unit
  ``BNF_UTIL_<module>``; ``bnf_rst_sync`` 2 %, since at 40 % its die of a few cells holds no row
  that the detailed placer can use beside the tap cells), square (``CORE_ASPECT_RATIO`` 1),
  ``CORE_MARGIN`` 2 um for the power ring; ``PLACE_DENSITY`` 0.60 (the platform's default).
- Macros: the fakeram7 / fakeregfile LEF and Liberty files in ``ADDITIONAL_LEFS`` /
  ``ADDITIONAL_LIBS`` (the same as synthesis), placed by the flow's macro placer with
  ``MACRO_PLACE_HALO`` 2 2 um.
- Corners ``WC`` (SS, 0.63 V, 100 C; the flow's optimization corner) and ``BC`` (FF, 0.77 V,
  25 C), macros' Liberty files in both.
- Everything else is the flow's: placement, timing repair, clock-tree synthesis, hold repair,
  global routing with antenna repair, detailed routing, filler cells, parasitic extraction
  (OpenRCX) and the final report.

Timing exceptions (``syn/bnf_top.sdc``; each has its reason beside it in the file):

- ``set_clock_groups -asynchronous -allow_paths`` between ``clk`` and each PHY clock: the
  clocks are unrelated; ``-allow_paths`` keeps the paths between them timed, since an
  asynchronous group alone would leave the crossings unconstrained (OpenSTA then drops the
  maximum delays below).
- ``set_max_delay 2000 -ignore_clock_latency`` from ``clk`` to each PHY clock and back: the
  Gray-coded FIFO pointers, the synchronizer inputs, the FIFO storage that the read side
  selects once the synchronized pointer says a word is written, and the reset and test-mode
  levels into the PHY side. One core period of data path, clock latency left out because the
  two clock trees have no timing relation; this bounds the skew between the bits of a pointer
  below one destination period.
- ``set_false_path -hold`` between ``clk`` and each PHY clock: a synchronizer's first flop
  samples at any phase; there is no hold relation between unrelated clocks.
- ``set_clock_groups -asynchronous`` among the PHY clocks of ``bnf_top``: each channel's PHY
  logic is its own, no path runs between channels.

What is timed after routing. ``syn/pnr_sta.tcl`` reads what the flow wrote after routing and
changes nothing: the routed database, its SDC and the parasitics that the flow extracted, with
propagated clocks, as the flow's final report does, and lists every endpoint's worst slack per
corner and check with its capture clock (setup and hold on flop data pins, recovery and removal
on the asynchronous set and reset pins now that the reset nets are buffered, the macros' input
pins, the output ports). ``syn/pnr_report.py`` gives per unit the die and core area, cell and
macro counts and areas, the utilization, the power at each corner (the flow's final report), the
router's DRC violations after the last iteration (its report and its metrics must agree), the
antenna violations of the check after detailed routing, and per corner, check and clock the
worst slack, WNS, TNS and the failing endpoints; it checks that its worst setup and hold slack
equal the flow's own. It fails on a missing report or section, on a line it can't parse, and on
any violation: a negative setup or hold slack at either corner, a DRC violation, an antenna
violation.

What was laid out. One unit, ``bnf_phy_adapter`` at boot-2ch, on the tree of this release's
start (the RTL changes merged later in the release are not in it), with the flow
configuration and the SDC of that time (see below): ``make pnr PNR_UNITS=bnf_phy_adapter`` (run as its steps, the flow
through detailed routing and its final report, then ``make pnr-sta-bnf_phy_adapter`` and
``make pnr-report PNR_UNITS=bnf_phy_adapter``). Two hours and one minute on the shared
machine (eight cores, about 16 runnable jobs), 1 hour 37 minutes of it detailed routing (six
iterations: 2,703, 223, 87, 1, 1, 0 violations), peak memory 5.5 GB.

=====================================  =====================================================
``bnf_phy_adapter`` (``make pnr``)     measured
=====================================  =====================================================
die, core                              5,702.5 um^2 (75.5 um square), 5,092.4 um^2
cells, macros                          15,426 standard cells (14,465 after synthesis), 0
                                       macros; 23,498 filler and 794 tap cells besides
cell area, utilization                 2,141.6 um^2, 42 %
router DRC violations                  0
antenna violations                     0 nets, 0 pins
setup, WC: ``clk``, ``phy_clk_0``      worst 535.0 ps, 1,141.9 ps; WNS 0, TNS 0
hold, WC: ``clk``, ``phy_clk_0``       worst 59.1 ps, 60.5 ps; WNS 0, TNS 0
setup, BC: ``clk``, ``phy_clk_0``      worst 728.0 ps, 1,338.7 ps; WNS 0, TNS 0
hold, BC: ``clk``, ``phy_clk_0``       worst 27.0 ps, 26.9 ps; WNS 0, TNS 0
power (default switching activity)     4.57 mW at WC, 7.36 mW at BC
=====================================  =====================================================

The flow's own worst slacks (setup 535.03 ps, hold 26.94 ps over both corners) equal those of
the routed timing. The cross-domain paths are timed under their maximum delays and counted with
their capture clock. Power is the flow's estimate with its default switching activity, not of
a simulated workload.

Then ``bnf_chseq`` (one channel's sequencer) at boot-2ch, ``make pnr PNR_UNITS=bnf_chseq``,
on an earlier tree (before the read confirms' tWB change and the
tracked-offset table were merged into the sequencer): 2 hours 55 minutes on the shared machine,
detailed routing 1 hour 49 minutes (five iterations: 5,709, 836, 521, 8, 0 violations), peak
memory 7.2 GB.

=====================================  =====================================================
``bnf_chseq`` (``make pnr``)           measured
=====================================  =====================================================
die, core                              6,953.1 um^2, 6,275.5 um^2
cells, macros                          21,232 standard cells (2,661.3 um^2), 0 macros
utilization                            42 %
router DRC violations                  0
antenna violations                     0 nets, 0 pins
setup, WC / BC: ``clk``                worst 544.5 ps / 1,089.8 ps; WNS 0, TNS 0 (3,357 endpoints)
hold, WC / BC: ``clk``                 worst 81.2 ps / 37.1 ps; WNS 0, TNS 0
power (default switching activity)     6.18 mW at WC, 9.83 mW at BC
=====================================  =====================================================

The two layouts above were made with the SDC of their time, which gave every unit port a
quarter period of input and output delay and the same as its minimum delay, counted from the
ideal clock at the port, not the port budgets and the flop clock pin reference of "Synthesis and
timing".

Under the present port budgets (``make pnr PNR_UNITS="bnf_rst_sync bnf_axi_mst bnf_ldpc_soft
bnf_rlt_sweep"``, ``PNR_CORES`` 4, one unit after the other, then the report): four units, with
the RTL they have in this tree and the SDC before its last budget change, which moved one input
group of these units, ``ctab_wr_*`` of ``bnf_ldpc_soft``, to an earlier arrival (less input
delay; the minimum delay is unchanged). Each routed with 0 router DRC violations after the last
iteration and 0 antenna violations; no negative slack at either corner (worst slack, ps):

=================  =====  ==================  =============  ============  =================
unit               cells  die, utilization    setup WC / BC  hold WC / BC  power WC / BC, mW
=================  =====  ==================  =============  ============  =================
``bnf_rst_sync``   66     125.3 um^2, 6 %     396.1 / 451.8  8.6 / 11.6    0.003 / 0.004
``bnf_axi_mst``    4,106  1,404.2 um^2, 46 %  149.4 / 238.8  22.5 / 19.4   1.86 / 3.00
``bnf_ldpc_soft``  4,573  1,497.2 um^2, 43 %  100.6 / 180.6  16.0 / 17.6   0.41 / 0.64
``bnf_rlt_sweep``  7,727  3,101.5 um^2, 42 %  136.0 / 341.5  10.4 / 13.1   3.48 / 5.60
=================  =====  ==================  =============  ============  =================

``bnf_rst_sync`` runs at ``BNF_UTIL_bnf_rst_sync`` 2 (its few cells leave no usable row at
40 %). Flow and routed timing took 2, 8, 15 and 23 minutes. ``bnf_xor`` at 40 % utilization
failed in the repair after global routing (the detailed placer found no site for a buffer,
DPL-0036); a run at 30 % (``BNF_UTIL_bnf_xor=30``) was not made.

Not laid out: the fourteen other units (``bnf_phy_adapter`` and ``bnf_chseq`` only under the
earlier SDC, above). The boot-2ch sizes of all eighteen after synthesis (``make synth
SYNTH_CFG=boot``, unit by unit, with the present port budgets): ``bnf_ldpc_bf`` 99,669 cells (28
macros), ``bnf_ldpc_ms`` 88,848 (111), ``bnf_qm`` 64,319, ``bnf_sched`` 49,688, ``bnf_buf``
38,129 (36), ``bnf_regs`` 27,715, ``bnf_chseq`` 23,055, ``bnf_bch_rd`` 21,393, ``bnf_dma``
18,641, ``bnf_ldpc_enc`` 18,379 (9), ``bnf_rcv`` 17,081, ``bnf_phy_adapter`` 15,120,
``bnf_xor_rb`` 12,891 (18), ``bnf_xor`` 8,119 (34), ``bnf_rlt_sweep`` 7,142, ``bnf_ldpc_soft``
4,070, ``bnf_axi_mst`` 3,127, ``bnf_rst_sync`` 6. At the adapter's rate on this machine (about
7,500 cells an hour) a unit of more than about 30,000 cells (``bnf_ldpc_bf``, ``bnf_ldpc_ms``,
``bnf_qm``, ``bnf_sched``, ``bnf_buf``) would not finish within the four hours of one run. ``make
pnr`` as a whole has therefore not passed. The gate-level run of the synthesized whole boot-2ch
top is ``make gls`` (Test plan, "Gate-level run"); it simulates the netlist of synthesis, not a
routed one.