PHY adapter (bnf_phy_adapter)
=============================

One ``bnf_phy_adapter`` per channel executes the channel sequencer's micro-ops on the PHY
interface (page "Interfaces", section "PHY interface"). It is the only logic in the channel's
``phy_clk`` domain. The core side randomizes page data, converts between buffer words and
16-bit PHY words, checks the write-direction CRC-32, writes read codewords into their slots and
reports them to the recovery controller. Three ``bnf_fifo_async`` cross between the domains;
ready/busy crosses through ``bnf_sync_bit``.

Modules: ``bnf_phy_adapter`` (domain crossings, reset synchronizer), ``bnf_phy_core``
(micro-op intake, job queues, perf counter), ``bnf_phy_wpath`` (slot to write FIFO),
``bnf_phy_rpath`` (read FIFO to slot or sequencer), ``bnf_phy_engine`` (bus engine, PHY
clock); each has a bound checker ``bnf_<module>_chk``.

Parameters
----------

``DIES_PER_CH``, ``NUM_TAGS``, ``BUF_SLOTS``, ``AXI_DW``, ``Z_MAX``, ``BC_MAX`` (as ``bnf_top``).
``W = AXI_DW`` (a multiple of 16 with ``W / 8 >= 8``; the CRC field of a codeword, bytes
2076..2079, must sit in the buffer word that ends the CRC-covered bytes, which holds for 64 and
128), ``WORD_W = $clog2(BC_MAX * Z_MAX / W)``. FIFO depths: micro-op 16, write data 16, read data
16, PHY-side landing 16.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - signals
   * - core clock, reset, scan
     - ``clk``, ``rst_n`` (already synchronized), ``test_mode``
   * - PHY clock, reset
     - ``phy_clk``, ``phy_rst_n`` (raw; synchronized here by ``bnf_rst_sync``). Both resets must
       be asserted together (one system reset), as the asynchronous FIFOs need.
   * - PHY interface
     - ``phy_cle``, ``phy_ale``, ``phy_wen``, ``phy_ren``, ``phy_dout[15:0]``, ``phy_din[15:0]``,
       ``phy_din_valid``, ``phy_ce_n[DIES_PER_CH-1:0]``, ``phy_rb_n[DIES_PER_CH-1:0]``
   * - micro-ops in
     - ``cs_uop_*`` ("Interfaces", "Unit-to-unit interfaces")
   * - slot release in
     - ``cs_free_valid``, ``cs_free_ready``, ``cs_free_slot`` (from the sequencer: soft-read
       slots not filled, plane two's slots of a multi-plane program that is not sent)
   * - events out
     - ``ph_st_valid``, ``ph_st_data``, ``ph_sync_valid``, ``ph_sync_ce``, ``ph_crc_valid``,
       ``ph_crc_ok``, ``ph_rb_n``, ``ph_perf_word``, ``ph_pause``
   * - buffer agent port
     - ``ph_rreq_*``, ``ph_rdat_*``, ``ph_wr_*``, ``ph_free_*`` ("Interfaces",
       "Buffer agent port")
   * - codeword arrived
     - ``ph_cw_*`` ("Interfaces", "Unit-to-unit interfaces")
   * - configuration
     - ``cfg_rand_en``, ``cfg_rand_seed[22:0]``

Block diagram
-------------

::

   core clock                                          | PHY clock
                                                       |
   cs_uop --> [intake] --{type,ce,arg,sink}---------> [uop async FIFO 16] --> [bus engine] -> phy_*
                 |  DIN slot job     DOUT job          |                        ^    |
                 v                     v               |                        |    | phy_din
   [wjob FIFO 4]                 [rjob FIFO 8]         |                        |    v
        |                              |               |        [write async FIFO 16]  [din reg]
   [rreq issue] -> ph_rreq              |              |                ^              |
   ph_rdat -> [word reg, CRC-32] -> [gearbox W->16, PRBS] -------------+      [landing FIFO 16]
                 | verdict -> ph_crc     ph_free <- [free FIFO] <- cs_free           |
                                       |               |                             v
   ph_wr, ph_cw <- [gearbox 16->W, PRBS] <- [read async FIFO 16 {marker, ce, word}] <-+
   ph_st, ph_sync <-----------'            |
   phy_rb_n --> [bnf_sync_bit] --> ph_rb_n |   ph_pause <-- [bnf_sync_pulse] <-- engine

Micro-op intake (core side)
---------------------------

``cs_uop_ready`` is high when the micro-op FIFO, the write-job FIFO and the read-job FIFO all
have room. Every micro-op goes to the micro-op FIFO as ``{type, ce, arg, sink}``. A DIN with
``sink = 0`` also queues a write job (slot, row, cw, word count); a DOUT queues a read job (sink,
slot, tag, cw, row, code, rctx, rctx_vld, sweep, ce, word count; ``sweep`` marks a read-level
sweep's data-out and goes with the codeword report as ``ph_cw_sweep``, the Read-level tracking
page, "Sweep command"). A DIN with ``sink = 1`` carries its
byte in ``arg[7:0]`` and needs no data.

Write path (``bnf_phy_wpath``)
------------------------------

1. Request: the head write job issues ``ph_rreq`` (slot, word 0, ``len = N - 1`` with
   ``N = arg * 16 / W`` buffer words) and moves to a two-entry data-job queue, so the next
   codeword's request follows at once.
2. Word register: each ``ph_rdat`` word is taken into a W-bit register when the gearbox has
   emptied it. The same cycle feeds ``bnf_crc32``: all bytes of words below the CRC word,
   ``2076 mod (W/8)`` bytes of the CRC word, whose bytes ``2076 mod (W/8)`` .. +3 are kept as the
   stored CRC. The verdict (``crc == stored``) is pulsed on ``ph_crc_valid`` / ``ph_crc_ok``
   two cycles later.
3. Gearbox and randomizer: the register is sent as ``W/16`` PHY words, low bits first, each XORed
   with the next 16 bits of ``bnf_prbs`` (``W = 16``) when ``cfg_rand_en``; the PRBS is loaded
   with ``cfg_rand_seed ^ {row, cw}`` before the codeword's first word. The codeword's last PHY
   word is held until its verdict has been given, so the verdict always precedes the last word in
   the write FIFO (with the resident codes it comes about 112 words earlier).
4. Free: once the codeword's last buffer word has been taken (its data is then in the gearbox
   and the write FIFO, on its way to the die), its slot goes to the free FIFO, in both planes of
   a multi-plane program; the ``ph_free`` port serves the free FIFO first and ``cs_free``
   otherwise.

Read path (``bnf_phy_rpath``)
-----------------------------

The read FIFO carries data words and SYNC markers in bus order. The head read job owns the
data words:

- sequencer sink: each word is pulsed on ``ph_st_valid`` / ``ph_st_data``;
- slot sink: the PRBS is loaded at the codeword's start; each word is XORed with it (when
  ``cfg_rand_en``) and shifted into a W-bit gearbox; each full word goes to the ``ph_wr`` register
  (slot, word index). When the codeword's last word has been accepted by the buffer, the
  codeword's fields go to a two-entry ``ph_cw`` FIFO.
- ones count: each slot-sink word, raw as the read FIFO gives it (before the de-randomizer's
  XOR), also enters ``bnf_rlt_ones``; its count of the codeword's ones (``CNT_W`` bits) is pushed
  into a two-entry count FIFO 4 cycles after the last word, and ``ph_cw_valid`` is the report
  FIFO's valid and the count FIFO's together, so every report carries its codeword's count on
  ``ph_cw_ones`` (the Read-level tracking page, "Ones counter").

A marker is popped only when the ``ph_wr`` register and the ``ph_cw`` FIFO are empty; then
``ph_sync_valid`` / ``ph_sync_ce`` pulse. A SYNC after a data-out therefore reports that every
codeword before it has been handed to the recovery controller. The path pops one 16-bit word
per core cycle (one bubble per codeword for the PRBS load) while the buffer accepts writes.

Bus engine (``bnf_phy_engine``, PHY clock)
------------------------------------------

States: ``EN_IDLE`` (fetch), ``EN_CE_OFF`` (one cycle with every CE high before switching dies),
``EN_CE_SETUP`` (the new CE low for one cycle before its first strobe), ``EN_EXEC``.

.. list-table::
   :header-rows: 1

   * - micro-op
     - PHY cycles
   * - ``UOP_CMD``
     - one, ``phy_cle = 1``, byte on ``phy_dout[7:0]``
   * - ``UOP_ADDR``
     - one, ``phy_ale = 1``
   * - ``UOP_WAIT``
     - ``arg`` idle cycles (CE unchanged)
   * - ``UOP_DIN``
     - ``sink = 1``: one cycle ``phy_wen = 1`` with ``{8'h00, arg[7:0]}``; ``sink = 0``: ``arg``
       words from the write FIFO, one per cycle, an idle cycle whenever the FIFO is empty
   * - ``UOP_DOUT``
     - ``arg`` cycles with ``phy_ren = 1``, a request issued only while
       ``landing count + words in flight < 16``
   * - ``UOP_SYNC``
     - when no word is in flight and the landing FIFO has room, a marker ``{1, ce}`` is pushed
   * - ``UOP_CE_OFF``
     - every CE high
   * - (any)
     - a micro-op for another die first takes ``EN_CE_OFF`` and ``EN_CE_SETUP``

Consecutive micro-ops of one die follow without an idle cycle. ``phy_din`` and
``phy_din_valid`` are registered; each registered word goes into the landing FIFO, which drains
into the read FIFO. The landing rule makes an overflow impossible whatever the PHY latency and
whatever the core side does; it is the safety net, and ``ph_pause`` reports when it (or an empty
write FIFO during data-in) idles a data cycle. ``ph_pause`` is a pulse per paused stretch, at
least 4 PHY cycles apart, carried by ``bnf_sync_pulse``.

CE rules: at most one ``phy_ce_n`` low; CE does not change while a micro-op executes and stays
low between consecutive micro-ops of the same die; every strobe has exactly one CE low.

Latency and throughput
----------------------

One PHY word per PHY cycle in both directions. Core side: micro-op intake one per cycle; write
path one PHY word per core cycle; read path one PHY word per core cycle. A DOUT word reaches its
slot about PHY latency + 2 PHY cycles + 3 to 4 core cycles (FIFO synchronizers) + W/16 core
cycles after its ``phy_ren``.

Performance counter
-------------------

``ph_perf_word`` pulses once per data word moved (popped from the read FIFO for a slot or the
sequencer, pushed into the write FIFO), and each set-features parameter word; when both happen in one cycle the second is carried in a
small counter and pulsed later (the average rate is at most 0.4 per core cycle).

Errors
------

- CRC mismatch of a data-in codeword: ``ph_crc_ok = 0``; the data still goes to the die, the
  sequencer withholds the confirm and resets the die. The slot is freed either way.
- The adapter never drops a word: every FIFO is guarded by its handshake; assertions check that
  no push meets a full FIFO and that ``phy_din_valid`` never arrives without a request in
  flight.

Not yet in RTL
--------------

- 32-bit PHY words (the next release).

Verification
------------

The unit's smoke test (``make test-flash_smoke``) runs one sequencer and one PHY
adapter of each configuration's geometry against a NAND responder and a buffer model written
from the specification; it covers the operations of the page "Channel sequencer", the CRC
mismatch path, the randomizer, busy time-outs of array and feature commands in ready/busy and
in poll mode (reset, retry, offline after the last retry), and a four-die read throughput run
that reports the PHY data busy fraction and counts ``ph_pause`` events (none are allowed).
A second run of each build (``+HOLD_SELFTEST``) is a checker self-test: it holds the ready of
the done port, the slot reservation port and the codeword report port low, changes one payload
field with ``force`` while valid stays high, and passes only when the port's hold property of the
bound checker fires and no other check does.
