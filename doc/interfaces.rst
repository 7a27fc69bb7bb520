Interfaces
==========

This page fixes every interface between the units of ``bnf_top`` and at its boundary: the
top-level ports, the PHY interface, the descriptor and completion formats, the status codes,
and each unit-to-unit handshake. Encodings are named in ``rtl/include/bnf_defs.vh``; codec
formats are in ``doc/codec.rst``; register fields in ``doc/registers.rst``. A unit changes an
interface only by changing this page in the same commit.

Conventions
-----------

- One core clock ``clk`` (500 MHz) for everything but the PHY side of the PHY adapters, which run
  on their channel's ``phy_clk[c]`` (200 MHz). Active-low asynchronous resets, each through
  ``bnf_rst_sync`` (``rst_n`` core, ``phy_rst_n[c]`` per channel).
- Handshakes: ``<p>_valid`` / ``<p>_ready``; a transfer in a cycle where both are high; the source
  holds valid and payload stable until the transfer; valid never depends on ready. A port named
  "pulse" has no ready and carries one event per cycle at most.
- Widths: ``TAG_W = $clog2(NUM_TAGS)``, ``SLOT_W = $clog2(BUF_SLOTS)``,
  ``CTX_W = $clog2(BUF_SLOTS)`` (a recovery context per slot), ``DIE_W = $clog2(NUM_CH *
  DIES_PER_CH)`` (global die index ``ch * DIES_PER_CH + ce``), ``CE_W = $clog2(DIES_PER_CH)``
  (at least 1), ``W = AXI_DW``, ``WORD_W = $clog2(BC_MAX * Z_MAX / W)``.
- Multi-instance ports at the top are flattened vectors, instance ``k`` in bits
  ``k*WIDTH +: WIDTH``.

Top-level ports
---------------

``bnf_top`` parameters: ``NUM_CH``, ``DIES_PER_CH``, ``NUM_PLANES``, ``NUM_TAGS``, ``PREFETCH``,
``AXI_DW``, ``AXI_IDW`` (4), ``AXI_AW``, ``NUM_BF``, ``CPC``, ``BF_COL_PER_CYC``, ``Z_MAX``,
``BC_MAX``, ``BR_MAX``, ``NUM_CODES``, ``BUF_SLOTS``, ``BUF_BANKS`` (``doc/integration.rst`` gives
the legal values; the configurations are ``rtl/include/bnf_cfg_*.vh``).

.. list-table::
   :header-rows: 1

   * - group
     - ports
   * - core clock, reset, scan
     - ``clk``, ``rst_n``, ``test_mode``
   * - APB4 slave (16-bit address, 32-bit data)
     - ``paddr[15:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``,
       ``pprot[2:0]``, ``prdata[31:0]``, ``pready``, ``pslverr``
   * - AXI4 master write address
     - ``m_axi_awid[AXI_IDW-1:0]``, ``m_axi_awaddr[AXI_AW-1:0]``, ``m_axi_awlen[7:0]``,
       ``m_axi_awsize[2:0]``, ``m_axi_awburst[1:0]``, ``m_axi_awcache[3:0]``,
       ``m_axi_awprot[2:0]``, ``m_axi_awvalid``, ``m_axi_awready``
   * - AXI4 master write data, response
     - ``m_axi_wdata[AXI_DW-1:0]``, ``m_axi_wstrb[AXI_DW/8-1:0]``, ``m_axi_wlast``,
       ``m_axi_wvalid``, ``m_axi_wready``, ``m_axi_bid``, ``m_axi_bresp[1:0]``, ``m_axi_bvalid``,
       ``m_axi_bready``
   * - AXI4 master read address, data
     - ``m_axi_arid``, ``m_axi_araddr``, ``m_axi_arlen[7:0]``, ``m_axi_arsize[2:0]``,
       ``m_axi_arburst[1:0]``, ``m_axi_arcache[3:0]``, ``m_axi_arprot[2:0]``,
       ``m_axi_arvalid``, ``m_axi_arready``, ``m_axi_rid``, ``m_axi_rdata``, ``m_axi_rresp[1:0]``,
       ``m_axi_rlast``, ``m_axi_rvalid``, ``m_axi_rready``
   * - interrupts (level, active high)
     - ``irq_cmpl``, ``irq_err``
   * - PHY interface, per channel ``c``
     - ``phy_clk[NUM_CH-1:0]``, ``phy_rst_n[NUM_CH-1:0]``, ``phy_cle[NUM_CH-1:0]``,
       ``phy_ale[NUM_CH-1:0]``, ``phy_wen[NUM_CH-1:0]``, ``phy_ren[NUM_CH-1:0]``,
       ``phy_dout[NUM_CH*16-1:0]``, ``phy_din[NUM_CH*16-1:0]``, ``phy_din_valid[NUM_CH-1:0]``,
       ``phy_ce_n[NUM_CH*DIES_PER_CH-1:0]``, ``phy_rb_n[NUM_CH*DIES_PER_CH-1:0]``

AXI: every burst is INCR, full width (``awsize = arsize = log2(AXI_DW/8)``), at most 16 beats,
never crossing a 4 KiB boundary; ``awcache = arcache = 4'b0011``, ``awprot = arprot = 3'b000``.
All outputs are registered.

PHY interface
-------------

All PHY interface signals are synchronous to ``phy_clk[c]`` and registered in the PHY adapter.
One PHY clock carries one of:

- a command cycle: ``phy_cle = 1``, the byte on ``phy_dout[7:0]``;
- an address cycle: ``phy_ale = 1``, the byte on ``phy_dout[7:0]``;
- a data-in cycle (to the die): ``phy_wen = 1``, a 16-bit word on ``phy_dout`` (byte ``2w`` in
  ``[7:0]``, byte ``2w + 1`` in ``[15:8]``);
- a data-out request (from the die): ``phy_ren = 1``; the PHY returns the word later, in order,
  with ``phy_din_valid = 1`` on ``phy_din`` (latency fixed per PHY, at most 8 PHY clocks; the
  adapter does not depend on its value);
- an idle cycle (waits).

``phy_ce_n[c*DIES_PER_CH + d]`` is low while the adapter executes micro-ops of die ``d`` and
stays low between consecutive micro-ops of the same die; at most one is low at a time.
``phy_rb_n`` is the die's ready/busy, low while busy, asynchronous to everything (synchronized in
the adapter). Status, ID and feature bytes are data-out words whose low byte carries the value.
Timing parameters (tWB, tWHR, tADL, tCCS, tRHW, tRR, tFEAT, tRST, the suspend wait) are met by
wait micro-ops counted in PHY clocks (``doc/registers.rst``, channel timing registers).

Descriptor (64 bytes)
---------------------

Little-endian 32-bit words; reserved fields are zero.

.. list-table::
   :header-rows: 1

   * - word
     - bits
     - field
   * - 0
     - ``[7:0]`` opcode, ``[8]`` no pairing, ``[9]`` no cache chaining, ``[31:16]`` command id
     - opcodes: 01h read, 02h program, 03h erase, 04h reset, 05h read ID, 06h read status,
       07h get features, 08h set features, 09h read-level sweep (maintenance ring; the
       Read-level tracking page)
   * - 1
     - ``[19:0]`` row address ``{block[11:0], page[7:0]}``, plane = ``block[0]``;
       ``[31:24]`` die (global index)
     -
   * - 2
     - ``[2:0]`` cw_start, ``[7:4]`` cw_count, ``[9:8]`` code, ``[23:16]`` feature address
       (get/set features) or ID address (read ID)
     - reads: codewords ``cw_start .. cw_start + cw_count - 1`` of the page; programs: a whole
       page, ``cw_start = 0`` and ``cw_count = CW_PER_PAGE``
   * - 3
     - feature data P1 ``[7:0]`` .. P4 ``[31:24]`` (set features)
     -
   * - 4, 5
     - data host address, 64 bits (sector ``i`` of the command at ``+ i * 2048``); a sweep's
       result area
     - aligned to ``AXI_DW / 8`` bytes
   * - 6, 7
     - metadata host address, 64 bits (record ``i`` at ``+ i * 32``)
     - aligned to 32 bytes
   * - 8
     - ``[1:0]`` XOR mode (0 none, 1 stripe member, 2 parity, 3 rebuild), ``[7:4]`` stripe
       context, ``[12:8]`` expected member count (parity) or member-list length (rebuild),
       ``[16]`` apply (sweep)
     - XOR modes 1 and 2 on programs, 3 on reads (the Cross-die XOR parity page); apply on
       sweeps only (the Read-level tracking page); zero otherwise
   * - 10, 11
     - rebuild member-list host address, 64 bits (8-byte entries)
     - rebuild reads only; zero otherwise
   * - 9, 12 .. 15
     - reserved
     -

A descriptor is invalid (status 01h, nothing sent to NAND) when: the opcode is unknown; the die
is not below ``NUM_CH * DIES_PER_CH``; a read has ``cw_count = 0`` or
``cw_start + cw_count > CW_PER_PAGE``; a program has ``cw_start != 0`` or
``cw_count != CW_PER_PAGE``; the code index is not below ``NUM_CODES`` or names a code that is not
loaded; an address is misaligned or has bits set above ``AXI_AW``; a reserved field is nonzero;
the word 8 and words 10-11 fields break the rules of the Cross-die XOR parity page (section
"Descriptor and completion fields": XOR disabled, a mode on the wrong opcode, a context not below
``XOR_CTX``, a count of 0 where one is needed or nonzero where none is, a misaligned or stray
member-list address) or of the Read-level tracking page.

Completion entry (16 bytes)
---------------------------

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - ``[15:0]`` command id (FFFFh on a fetch error), ``[23:16]`` status, ``[24]`` phase,
       ``[26:25]`` ring
   * - 1
     - read ID, get features: the four bytes; read status: the status byte in ``[7:0]``;
       read: decode summary ``[5:0]`` most iterations of any codeword, ``[8:6]`` highest tier,
       ``[12:9]`` retry steps, ``[15]`` CRC mismatch after a zero syndrome, ``[31:16]`` flips
       (sum over codewords, saturating), ``[13]`` a codeword was corrected by the outer BCH
       code (the Outer BCH code page); other commands, and a read ID or get features that did
       not complete OK: undefined
   * - 2
     - ``[15:0]`` descriptor's ring slot, ``[23:16]`` tag, ``[31:24]`` failed codeword mask
       (bit ``i``: the command's ``i``-th codeword did not reach the host)
   * - 3
     - ``[15:0]`` the ring's head after this descriptor, ``[23:16]`` rebuild reads: index of
       the failing member in the member list (FFh when none), 00h for every other command,
       ``[31:24]`` reserved

The phase bit starts at 1 and inverts at every wrap of the completion ring, so firmware tells new
entries from old ones without reading a register. The block makes word 0, with the phase bit,
visible last: at a 128-bit AXI the entry is one beat; at 64 bits words 2-3 are written first and
words 0-1 only after that write's OKAY response (the Queue manager page, section Completion
writer). An entry whose write failed keeps the phase bit (and word 0) of its last successful
write, which two passes later is the expected phase again. Software that steps over a lost entry
(CQ_TAIL lost count, ERR_STATUS completion-write error) first writes the current pass's phase
into that entry's phase bit.

Status codes
------------

.. list-table::
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 00h
     - OK
     - success (a read may have used recovery; word 1 tells how)
   * - 01h
     - INVALID
     - invalid descriptor
   * - 02h
     - FETCH_ERR
     - SLVERR or DECERR on the descriptor fetch; word 2 names the slot, word 0 the ring
   * - 03h
     - HOST_RD_ERR
     - SLVERR or DECERR reading a program's host data; the program was not dispatched
   * - 04h
     - HOST_WR_ERR
     - SLVERR or DECERR writing read data to the host
   * - 05h
     - PROG_FAIL
     - program status fail
   * - 06h
     - ERASE_FAIL
     - erase status fail
   * - 07h
     - TIMEOUT
     - ready/busy time-out (a program after one time-out; others after the retries)
   * - 08h
     - UNCORR
     - a codeword uncorrectable after the whole ladder, or a zero syndrome with a CRC mismatch
   * - 09h
     - INT_DATA_ERR
     - write-path CRC mismatch: program not confirmed, die reset
   * - 0Ah
     - ABORTED
     - aborted by command id
   * - 0Bh
     - DIE_OFFLINE
     - the die went offline after exhausted retries; its queued commands fail with this
   * - 0Dh
     - STRIPE_INCOMPLETE
     - parity program: the stripe context took a member count other than the expected one;
       nothing programmed
   * - 0Eh
     - REBUILT
     - rebuild read: success, the data was rebuilt from the stripe's other members

Code 0Ch is internal (a first read requeued by the die scheduler) and never appears in a
completion. ABORTED is also the status of a suspend's done that the sequencer withdrew (page
"Channel sequencer", "Suspend and resume"), internal as well.

When several pieces of one command fail, the completion carries the first failure in this order
of precedence: ABORTED, FETCH_ERR, INVALID, DIE_OFFLINE, TIMEOUT, INT_DATA_ERR, PROG_FAIL,
ERASE_FAIL, HOST_RD_ERR, HOST_WR_ERR, STRIPE_INCOMPLETE, UNCORR.

Unit-to-unit interfaces
-----------------------

Prefixes name the driving unit: ``qm`` queue manager, ``sd`` die scheduler, ``cs`` channel
sequencer, ``ph`` PHY adapter, ``rc`` recovery controller, ``dh`` DMA host-to-slot, ``ds`` DMA
slot-to-host, ``rg`` register file, ``ax`` AXI master. Per-channel ports of the scheduler and the
sequencer exist once per channel (flattened vectors at the scheduler).

Queue manager to die scheduler: command (``qm_cmd_*``)
  ``valid``, ``ready``, ``tag``, ``ring[1:0]`` (class), ``kind[3:0]`` (an ``OPK_*``),
  ``die[DIE_W-1:0]``, ``row[19:0]``, ``cw_start[2:0]``, ``cw_cnt[3:0]``, ``code[1:0]``,
  ``faddr[7:0]``, ``fdata[31:0]`` (set features: the data; a read-level sweep, ``OPK_SWEEP``:
  the apply flag in bit 0), ``nopair``, ``nocache``. Only valid descriptors arrive.

Die scheduler to queue manager: array operation done (``sd_done_*``)
  ``valid``, ``ready``, ``tag``, ``status[7:0]``, ``data[31:0]`` (ID, status or feature bytes).
  One per command, after its die operation ends (for a program that failed staging, with
  HOST_RD_ERR without a die operation).

Queue manager to DMA: program staging job (``qm_h2s_*``)
  ``valid``, ``ready``, ``tag``, ``daddr[AXI_AW-1:0]``, ``maddr[AXI_AW-1:0]``, ``cw_cnt[3:0]``,
  ``code[1:0]``, ``xmode[1:0]``, ``xctx[3:0]``, ``xcnt[4:0]`` (descriptor word 8: the
  Cross-die XOR parity page). Sent in tag allocation order, from a staging queue of its own:
  later commands go on to the scheduler while a job waits for the DMA (the Queue manager page,
  "Dispatch").

DMA to die scheduler: staged codeword (``dh_stg_*``)
  ``valid``, ``ready``, ``tag``, ``cw[2:0]``, ``slot``, ``err``, ``sinc``. One per codeword once
  encoded in its slot; on an AXI error one report with ``err = 1`` for the tag (its slots already
  freed); ``sinc = 1`` with ``err = 1``: a parity program found its stripe incomplete (the
  scheduler completes it with STRIPE_INCOMPLETE instead of HOST_RD_ERR; the Cross-die XOR parity
  page).
  The scheduler keeps the slot list of each program and makes it eligible once all its codewords
  are staged. A program that leaves the scheduler without an array operation waits until its
  staging has settled (every codeword staged, or the error report); in the first case the
  scheduler returns its slots to the buffer on ``sd_free_*`` (one per cycle), in the second the
  DMA has already freed them.

XOR rebuild engine to and from the queue manager and the DMA
  ``rj_*``, ``mr_*``, ``mc_*``, ``xa_*``, ``xd_*``, ``xc_*``, ``rc_taken``; ``da_*``, ``xo_*``;
  levels ``xr_member_vec``, ``xr_rb_vec``, ``xr_midx``. Rebuild jobs, member reads and their
  completions, the abort of member tags, the reports of the rebuild tag, member words and rebuilt
  sectors: the Cross-die XOR parity page, "Units and interfaces" (``bnf_xor_rb``). The engine's
  list fetch shares the DMA's ``dh`` read port with ID 6.

DMA lookup into the tag table (``ds_tt_*`` / ``qm_tt_*``)
  ``ds_tt_tag`` (request, every cycle) and one cycle later ``qm_tt_daddr``, ``qm_tt_maddr``,
  ``qm_tt_cw_start[2:0]``, ``qm_tt_aborted``.

Die scheduler to channel sequencer ``c``: die operation (``sd_op_*``)
  ``valid``, ``ready``, ``kind[3:0]``, ``ce[CE_W-1:0]``, ``tag``, ``row[19:0]``,
  ``cw_start[2:0]``, ``cw_cnt[3:0]``, ``code[1:0]``, ``oset[3:0]`` (offset set, ``OSET_DEFAULT``
  for the power-on setting), ``nreads[1:0]`` (1, or 3 for a soft read), ``rctx[CTX_W-1:0]``,
  ``rctx_vld`` (a re-read for an existing recovery context), ``faddr[7:0]``, ``fdata[31:0]``,
  ``slots[8*SLOT_W-1:0]`` (program: slot of codeword ``i`` in ``i*SLOT_W +: SLOT_W``),
  ``cache[1:0]`` (``CACHE_*``), ``nrow[19:0]`` and ``nrow_vld`` (with ``cache`` =
  ``CACHE_FIRST`` or ``CACHE_NEXT``: the row of the successor the scheduler found for this read
  when it decided it (page "Die scheduler", C2, C8), a hint for the sequencer's read-ahead; the
  chain's next read may still be another row, and its own ``row`` is the one read;
  ``nrow_vld = 0`` otherwise), ``mp`` (multi-plane: the second plane's ``tag2``, ``row2``,
  ``cw_start2``, ``cw_cnt2``, ``slots2`` are valid). The scheduler sends an operation to a die only
  when the sequencer's context for it is free (``cs_ctx_busy[DIES_PER_CH-1:0]``), except
  ``OPK_SUSPEND`` and ``OPK_RESUME`` and the reads served while suspended. A cache-read chain on
  a die is ``CACHE_FIRST``, any number of ``CACHE_NEXT``, then ``CACHE_LAST``, with no other
  operation of the die in between; its reads have ``mp = 0``, ``nreads = 1`` and one offset set
  (page "Channel sequencer", "Cache reads"); a done with REQUEUE ends a chain (page "Die
  scheduler", C5).

Die scheduler to channel sequencer ``c``: re-read waiting (``sd_rr_wait[DIES_PER_CH-1:0]``)
  A register per die: a re-read or soft read of a recovery context is queued for the die (in
  one of its read queues, which re-reads lead). While it is set, a first read of the die that
  is refused its slots gives the die back (done with REQUEUE). A level, no handshake; the
  sequencer registers it.

Die scheduler to channel sequencer ``c``: read waiting (``sd_rd_wait[DIES_PER_CH-1:0]``)
  A register per die: an eligible read that is not to leave without an operation heads one of
  the die's read queues (the candidate stage's "read waiting" register, page "Die scheduler",
  S1). The sequencer looks at it once, when it can send a pending suspend command for the die,
  and withdraws the suspend if it is clear (page "Channel sequencer", "Suspend and resume"). A level, no handshake; the
  sequencer registers it.

Channel sequencer ``c`` to die scheduler: done (``cs_done_*``)
  ``valid``, ``ready``, ``ce``, ``kind[3:0]``, ``tag``, ``tag2``, ``mp``, ``status[7:0]``,
  ``data[31:0]``, ``offline`` (the die went offline), ``susp_done`` (a suspended operation had
  already finished: no resume needed). The done of an ``OPK_SUSPEND`` has status OK, or ABORTED
  with ``susp_done = 0`` when the sequencer withdrew it (no command sent, the operation goes on
  in its busy wait; page "Channel sequencer", "Suspend and resume"). For a read, done means the array read ended and every
  codeword was handed to the recovery controller. A multi-plane operation (``mp = 1``: a program,
  erase or read of ``row`` and ``row2`` on the two planes of one die) has one done: ``tag`` and
  ``tag2``, ``data[7:0]`` the status code of plane one (``tag``), ``data[15:8]`` that of plane
  two (``tag2``), ``data[31:16]`` zero, and ``status`` the higher-precedence failure of the two
  (page "Channel sequencer", "Multi-plane commands"). A plane's program or erase fail bit, read
  by read status enhanced (78h), fails only its own command; a write-path CRC mismatch in
  either plane of a program fails both (INT_DATA_ERR in both status codes; the die is reset and
  neither page is programmed). A multi-plane done is one transfer. Status REQUEUE (0Ch,
  sequencer to scheduler only, never in a completion): a first read (no ``rctx_vld``) gave its
  die back before its data-out: it was refused its slots while ``sd_rr_wait`` was set for its
  die; no codeword was handed over, ``offline`` is 0, and for ``mp = 1`` both planes' codes are
  REQUEUE (page "Die scheduler", "Reads in recovery", requeue). The scheduler's ``ready`` is a
  register (it does not depend
  on ``valid`` or on anything else in the same cycle) and the scheduler acts on a done from the
  cycle after its transfer (page "Die scheduler", rule 9); the sender assumes nothing beyond the
  handshake.

Channel sequencer to PHY adapter: micro-op (``cs_uop_*``)
  ``valid``, ``ready``, ``type[2:0]`` (``UOP_*``), ``ce[CE_W-1:0]``, ``arg[15:0]`` (byte, wait
  cycles or 16-bit word count), and for data micro-ops that touch a slot (one codeword each):
  ``sink`` (``DOUT``: 0 slot, 1 sequencer), ``slot``, ``tag``, ``cw[2:0]``, ``row[19:0]``
  (randomizer seed), ``code[1:0]``, ``rctx``, ``rctx_vld``. ``arg`` of a codeword data micro-op is
  ``N_b * Z / 16``.

PHY adapter to channel sequencer (pulses)
  ``ph_st_valid``, ``ph_st_data[15:0]`` (a data-out word for the sequencer: status, ID, feature
  bytes); ``ph_sync_valid``, ``ph_sync_ce`` (an ``UOP_SYNC`` executed on the PHY side, in order
  with the other micro-ops); ``ph_crc_valid``, ``ph_crc_ok`` (the write-path CRC verdict of each
  data-in codeword, given before its last word enters the write FIFO: the sequencer holds the
  program confirm until it has the verdict); ``ph_rb_n[DIES_PER_CH-1:0]`` (synchronized level);
  ``ph_perf_word`` (a data word crossed, for the busy counters); ``ph_pause`` (the bus engine
  paused a data phase on an empty or full FIFO).

Channel sequencer buffer credits
  The sequencer drives its channel's ``alloc`` handshake (``doc/interfaces.rst``, "Buffer agent
  port"): it reserves the slots of a data-out segment before issuing it; the PHY adapter drives
  the channel's ``rreq``/``rdat``/``wr``/``free`` handshakes.

PHY adapter to recovery controller: codeword arrived (``ph_cw_*``)
  ``valid``, ``ready``, ``tag``, ``slot``, ``cw[2:0]``, ``code[1:0]``, ``rctx``, ``rctx_vld``,
  ``row[19:0]``, ``ce``, ``ones[CNT_W-1:0]`` (the codeword's ones count on the raw read bits,
  the Read-level tracking page, "Ones counter"), ``sweep`` (the data-out of a read-level sweep's
  read: ``bnf_top`` sends the report to the sweep controller, which always takes it, instead of
  the recovery controller); the channel is the port index. Sent once the codeword's last word is
  written to the slot and its count is known. The micro-op of a data-out carries the flag as
  ``cs_uop_sweep``.

Channel sequencer ``c`` and sweep controller (``cs_sw_*``, ``sw_res_*``, ``rl_sw_wr_*``)
  ``cs_sw_start`` (a pulse: the channel's sweep starts or restarts its collection),
  ``cs_sw_go`` (a pulse: its reads have ended; with ``ce``, ``grp[3:0]``, ``n[3:0]``,
  ``apply``, ``tag``); ``sw_res_valid`` (a pulse to the channel), ``sw_res_status[7:0]``,
  ``sw_res_w1[31:0]`` (the sweep's completion word 1); ``rl_sw_wr_valid``, ``ce``, ``grp``,
  ``idx`` (the apply, a pulse, to the channel's tracked-offset table). The Read-level tracking
  page, "Sweep command".

Recovery controller to channel sequencers: update on retry success (``rc_rlt_upd_*``)
  ``valid`` (a pulse, no ready), ``die``, ``grp[3:0]``, ``step[2:0]``; ``bnf_top`` sends it to
  the channel of ``die`` (the Read-level tracking page, "Use in reads and the retry ladder").

Recovery controller to die scheduler: re-read (``rc_rd_*``)
  ``valid``, ``ready``, ``tag``, ``ctx``, ``die``, ``row[19:0]``, ``cw[2:0]``, ``code[1:0]``,
  ``oset[3:0]``, ``soft`` (three reads at ``SOFT_SET``). The scheduler queues it in the class of
  its command; the data comes back as ``ph_cw_*`` with ``rctx_vld``.

Die scheduler to recovery controller: re-read dropped (``sd_rd_drop_*``)
  ``valid``, ``ready``, ``ctx``, ``status[7:0]``: a re-read that will bring no data (time-out,
  offline die, abort), so that its recovery context does not wait for it. ``status`` is the
  reason as the die or the scheduler gave it (TIMEOUT, DIE_OFFLINE, ABORTED). The recovery
  controller reports the codeword ABORTED if its context is aborted, else ``status``.

Recovery controller to DMA: sector release (``rc_s2h_*``)
  ``valid``, ``ready``, ``tag``, ``ctx``, ``slot``, ``cw[2:0]`` (page-relative).

DMA to recovery controller: sector written (``ds_done_*``)
  ``valid``, ``ready``, ``ctx``, ``status[7:0]`` (OK, HOST_WR_ERR, UNCORR for a CRC mismatch,
  ABORTED). The DMA frees the slot itself after the last write response.

Recovery controller to queue manager: codeword report (``rc_cw_*``)
  ``valid``, ``ready``, ``tag``, ``cw[2:0]``, ``status[7:0]``, ``tier[2:0]``, ``iter[5:0]``,
  ``flips[15:0]``, ``retry[3:0]``, ``crc_err``, ``bch`` (the codeword was corrected by the outer
  BCH code; the queue manager ORs it into completion word 1 ``[13]``). Exactly one per codeword
  of a read command whose ``sd_done`` status is OK. A read whose ``sd_done`` status is not OK
  (time-out, offline die, or a leave from the scheduler without an operation) handed no codeword
  to the recovery controller and gets no report: the queue manager completes it on ``sd_done``
  with every codeword failed. The die scheduler observes this handshake (``rc_cw_valid``,
  ``rc_cw_ready``, ``rc_cw_tag`` are inputs of ``bnf_sched``; it drives nothing on it) to know
  which dies have read codewords still in recovery (the Die scheduler page, "Suspend and
  resume").

Recovery controller to decoders
  ``bf_job_*`` / ``bf_res_*`` per bit-flip decoder, ``sc_job_*`` to the combiner, ``ms_job_*`` /
  ``ms_res_*`` to the min-sum decoder (``doc/codec.rst``). ``bf_res_abort`` and ``ms_res_abort``
  mark a result of a job ended by abort (``ok = 0``). The results reach the recovery controller
  through the outer BCH result stages (``bnf_bch_rd``, the Outer BCH code page, "Read path"),
  which add ``bf_res_bch`` / ``ms_res_bch`` (a correction job of the BCH engine follows the
  result); the engine's own result is ``bc_res_*`` (``ctx``, ``ok``, ``ms``: the job came from
  the min-sum decoder).

Recovery controller to decoders: aborted contexts (``rc_cx_aborted``, level)
  ``rc_cx_aborted[BUF_SLOTS-1:0]``, one bit per recovery context, set while the context is live
  and marked aborted (from the abort broadcast until the context closes after its report);
  every bit-flip decoder takes it as ``bf_abort_map``, the min-sum decoder as
  ``ms_abort_map``. A decoder ends a held job whose context bit is set early (bit flip: an
  ingest stops its reads and drains the words requested, a waiting job at once, a decode at a
  pass boundary; min-sum: a load at once, the rest of its stream dropped, a decode at an
  iteration decision) and reports it with ``bf_res_abort`` / ``ms_res_abort``; nothing is written
  back after that.

Abort broadcast (``qm_abort_*``, pulse)
  ``qm_abort_valid``, ``qm_abort_tag``. The scheduler removes the tag's queued operations
  (re-reads included); the recovery controller drops its decode jobs at their next boundary and
  frees their slots; the DMA stops its transfers at burst boundaries. Each still sends its
  report, with ABORTED, so the queue manager completes the command exactly once.

Requesters of the AXI master
  Read requesters ``qf`` (descriptor fetch, IDs 0-3) and ``dh`` (IDs 5-10); write requesters
  ``qc`` (completions, ID 4) and ``ds`` (IDs 11-15). A read requester drives
  ``<r>_ar_valid``, ``<r>_ar_ready``, ``<r>_ar_id``, ``<r>_ar_addr``, ``<r>_ar_len[7:0]`` and
  takes ``<r>_r_valid``, ``<r>_r_ready``, ``<r>_r_id``, ``<r>_r_data``, ``<r>_r_resp``,
  ``<r>_r_last``; a write requester drives ``<r>_aw_*`` (``id``, ``addr``, ``len``),
  ``<r>_w_*`` (``data``, ``strb``, ``last``) and takes ``<r>_b_*`` (``id``, ``resp``). A
  requester issues only legal bursts (the AXI rules above) with IDs from its range, and gives the
  W beats of its accepted AW bursts in AW order without waiting for anything else; the master
  keeps W in AW order across requesters, routes R and B by ID and never drops a response.

Register file to units
  Configuration fields as ``cfg_<field>`` levels (names in ``doc/registers.rst``), doorbells as
  pulses ``rg_sq_db[3:0]`` and ``rg_cq_db`` with the written values in ``cfg_sq_tail`` /
  ``cfg_cq_head``, the abort request ``rg_abort_valid`` with ``cfg_abort_cid``, the code-table
  broadcast ``ctab_wr_*`` (``doc/codec.rst``), the loaded codes ``rg_code_loaded[NUM_CODES-1:0]``
  (a code whose last word written was a header word 0 that passed the code-table rule, the LDPC
  codec page, "Code structure"; to the queue manager's validation) and the counter clear pulse
  ``rg_perf_clear``. Flattened per-ring fields carry ring ``r`` in ``[r*W +: W]``
  (``cfg_sq_base[4*64-1:0]``, ``cfg_sq_size``, ``cfg_sq_tail`` and ``sts_sq_head`` 16 bits,
  ``cfg_sq_weight`` and ``cfg_sq_tag_resv`` 8 bits); per-channel timing fields carry channel
  ``c`` in ``[c*W +: W]``. The register file's ``code_busy[NUM_CODES-1:0]`` input is the OR of
  every consumer's ``<unit>_code_busy``; its ``ctab_hold[NUM_CODES-1:0]`` output (a flop per
  code) goes to every consumer's job acceptance (``doc/codec.rst``, "Code-table image").

Units to register file
  Status levels ``sts_<field>`` (ring heads, completion tail and phase, pool free count, die
  states); event pulses ``ev_<name>`` (completion written, error bits of ``ERR_STATUS``); the error
  log write ``qm_log_valid``, ``qm_log_ready``, ``qm_log_data[127:0]`` (format in
  ``doc/registers.rst``); per-die counter events ``qm_cnt_valid``, ``qm_cnt_die``,
  ``qm_cnt_kind[1:0]``; performance inputs (``ph_perf_word`` per channel, ``ms_edges_used``,
  ``ms_edges_offered``, decode tier events ``rc_ev_tier[3:0]``, ``rc_ev_uncorr``; the min-sum
  decoder's code-reject flags ``ms_code_reject[NUM_CODES-1:0]`` for ``CTAB_STATUS[15:12]`` and
  the code-table rule: a header word 0 of a rejected code does not load it).
  The queue manager drives the event pulses ``ev_cmpl`` (an entry's OKAY write response),
  ``ev_fetch_err``, ``ev_host_rd_err``, ``ev_host_wr_err``, ``ev_cpl_wr_err``, ``ev_uncorr``,
  ``ev_pe_fail``, ``ev_timeout``, ``ev_die_offline``, ``ev_wcrc_err`` and ``ev_invalid`` (ERR_STATUS bits 0-8
  and 11), and ``sts_cq_lost[14:0]``, ``sts_abort_busy``, ``sts_abort_found``.
  ``qm_log_ready`` is always 1: a record that finds the log full is dropped and flagged.
  ``qm_cnt_kind``: 0 program fail, 1 erase fail, 2 uncorrectable codeword, 3 time-out.

Die scheduler to register file: suspend events (``sd_perf_susp_*``, pulse)
  ``sd_perf_susp_valid``, ``sd_perf_susp_die[DIE_W-1:0]``, ``sd_perf_susp_cross``: one pulse per
  ``OPK_SUSPEND`` done accepted from a sequencer, a withdrawn one (status ABORTED) excepted;
  ``cross = 1`` when the suspend found the
  operation already finished (``susp_done``). Counted per die in ``DIE_SUSP`` (the Registers
  page).

Channel sequencer ``c`` to register file: die state (``cs_die_state``, level)
  ``cs_die_state[DIES_PER_CH*16-1:0]``, a register, die ``ce`` in ``[ce*16 +: 16]``: ``[0]``
  the active engine holds an operation, ``[4:1]`` its kind (``OPK_*``, zero when idle), ``[5]``
  the other engine holds an operation (a suspended program or erase, or one whose suspend is
  being resolved or whose done is pending), ``[9:6]`` its kind (zero when idle), ``[10]`` the die
  is offline, ``[11]`` a resume is pending, ``[15:12]`` zero. Read by software as ``DIE_STATE``
  (the Registers page).

PHY adapter ``c`` to register file: data-phase pauses
  ``ph_pause`` of each channel (a pulse per pause of a data phase on an empty or full FIFO) is
  counted in ``PHY_PAUSE[c]``.

Buffer agent port
-----------------

Every unit that reads or writes codeword slots (the PHY adapter of each channel, the encoder,
each bit-flip decoder, the soft-read combiner's three read ports, the min-sum decoder, the outer
BCH correction engine, the DMA) connects to ``bnf_buf`` through one agent port made of up to five
handshakes. ``<a>`` is the agent's prefix (``ph``, ``enc``, ``bf``, ``sc0``, ``sc1``, ``sc2``,
``ms``, ``bc``, ``dh``, ``ds``). Widths:
``SLOT_W = $clog2(BUF_SLOTS)``, ``WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW)``, ``W = AXI_DW``.
Word ``w`` of a slot is bits ``w*W .. w*W + W - 1`` of its codeword (``doc/codec.rst``).

.. list-table::
   :header-rows: 1

   * - handshake
     - direction
     - signals
     - meaning
   * - read request
     - agent to buf
     - ``<a>_rreq_valid``, ``<a>_rreq_ready``, ``<a>_rreq_slot[SLOT_W-1:0]``,
       ``<a>_rreq_word[WORD_W-1:0]``, ``<a>_rreq_len[WORD_W-1:0]``
     - read ``len + 1`` consecutive words of ``slot`` from word ``word``; requests of one agent
       are served in order
   * - read data
     - buf to agent
     - ``<a>_rdat_valid``, ``<a>_rdat_ready``, ``<a>_rdat_data[W-1:0]``, ``<a>_rdat_last``
     - the words in request order; ``last`` on the final word of each request. The agent may
       stall; the buffer then stops issuing that agent's bank reads (its return FIFO never
       overflows).
   * - write
     - agent to buf
     - ``<a>_wr_valid``, ``<a>_wr_ready``, ``<a>_wr_slot``, ``<a>_wr_word``,
       ``<a>_wr_data[W-1:0]``
     - one word per transfer, written in order per agent; a later read request of the same agent
       sees every write it made before the request
   * - allocate
     - agent to buf
     - ``<a>_alloc_valid``, ``<a>_alloc_ready``, ``<a>_alloc_pool`` (0 read, 1 write),
       ``<a>_alloc_n[3:0]`` (1 to 8); then ``<a>_agnt_valid``, ``<a>_agnt_slot`` (no ready).
       A sequencer has a second lane, the recovery lane: ``cs_rc_alloc_valid``,
       ``cs_rc_alloc_ready``, ``cs_rc_alloc_n[3:0]`` (1 to 3, read pool), then
       ``cs_rc_agnt_valid`` with the slot on ``cs_agnt_slot``; it carries the progress
       requests (the re-reads and soft reads of live recovery contexts) and ``cs_alloc`` every
       other request of the sequencer
     - all or none: the request is accepted only when ``n`` slots can be given from the pool;
       the ``n`` slots follow on ``agnt`` (of the lane that asked) one per cycle, starting the
       cycle after acceptance; each lane holds its request until it is accepted, and the two
       lanes are independent, so a request that does not fit on ``cs_alloc`` never holds back
       the recovery lane. One exception to the hold: ``cs_alloc`` may withdraw its request
       (drop ``valid`` before ``ready``) when its first read gives its die back (page "Channel
       sequencer", "Arbitration and interleaving"); every other request (a progress request,
       a write-pool request) is held until accepted, and no request changes while valid
   * - free
     - agent to buf
     - ``<a>_free_valid``, ``<a>_free_ready``, ``<a>_free_slot``
     - returns one slot to the free list

Only the agents that need a handshake have it: the PHY adapter and the DMA have all five; decoders
and the encoder read and write; the combiner's ports only read; the min-sum decoder only writes.
Pools: three slots (a soft read's) are kept for re-reads of live recovery contexts: any other
allocation is accepted only if it leaves them free; ``POOL_READ_MIN`` (register) slots more are
kept for reads: a write-pool allocation is accepted only if ``free - n >= POOL_READ_MIN + 3``
("Buffer manager", section "Progress reserve and freedom from deadlock"). Slots are allocated by the channel sequencer
through its PHY adapter's port (reads) and by the DMA (program staging); they are freed by the DMA
(after the last write response of a read sector, or on a staging failure), by the PHY adapter (a
program codeword once it has gone to the die, in either plane of a multi-plane program), by the
channel sequencer through the adapter (plane two's staged slots of a multi-plane program that is
not sent: plane one's data failed its CRC or the die went offline), by the recovery controller (a
read codeword that is dropped or re-read) and by the die scheduler (``sd_free_*``: the staged slots of a program that
leaves without an array operation, aborted or on an offline die).

Bank mapping: word ``w`` of slot ``s`` lives in bank ``(s + w) mod BUF_BANKS`` at bank address
``s * (WPS / BUF_BANKS) + w / BUF_BANKS``, ``WPS = BC_MAX * Z_MAX / W`` words per slot (powers of
two and a constant multiply: shifts and adds). Each bank serves one access per cycle; priority:
PHY adapters first (round robin among channels), then codec ports (round robin), then the DMA.

Common cells
------------

Every cell lives in ``rtl/common/``, one module per file, and carries a bound checker in
``dv/checkers/``. All are synchronous to ``clk`` with the active-low asynchronous reset ``rst_n``
unless stated. Handshakes follow one rule everywhere in the block: a transfer happens in a cycle
where ``*_valid`` and ``*_ready`` are both high; a source holds ``*_valid`` and its payload stable
until the transfer; ``*_ready`` may depend on ``*_valid`` but ``*_valid`` never depends on
``*_ready``.

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
     - behaviour
   * - ``bnf_fifo_sync``
     - ``WIDTH``, ``DEPTH`` (power of two, >= 2)
     - ``clk``, ``rst_n``, ``wr_valid``, ``wr_ready``, ``wr_data[WIDTH-1:0]``, ``rd_valid``,
       ``rd_ready``, ``rd_data[WIDTH-1:0]``, ``count[$clog2(DEPTH):0]``
     - flop storage, first-word fall-through (``rd_data`` is the head while ``rd_valid``);
       ``wr_ready = !full``; one write and one read per cycle; ``count`` is the occupancy.
   * - ``bnf_fifo_async``
     - ``WIDTH``, ``DEPTH`` (power of two, >= 4), ``SYNC_STAGES`` (default 2)
     - ``wr_clk``, ``wr_rst_n``, ``wr_valid``, ``wr_ready``, ``wr_data``, ``rd_clk``,
       ``rd_rst_n``, ``rd_valid``, ``rd_ready``, ``rd_data``
     - Gray-coded pointers through ``bnf_sync_bit``; flop storage; first-word fall-through on the
       read side. Full and empty are conservative (pessimistic by the synchronizer delay).
   * - ``bnf_sync_bit``
     - ``WIDTH`` (default 1), ``STAGES`` (default 2), ``RESET_VAL`` (default 0)
     - ``clk``, ``rst_n``, ``d[WIDTH-1:0]``, ``q[WIDTH-1:0]``
     - ``STAGES`` flops per bit; each bit independent (levels or Gray codes only).
   * - ``bnf_sync_pulse``
     - ``STAGES`` (default 2)
     - ``src_clk``, ``src_rst_n``, ``src_pulse``, ``dst_clk``, ``dst_rst_n``, ``dst_pulse``
     - toggle synchronizer: one source-cycle pulse gives one destination-cycle pulse; pulses
       closer than ``STAGES + 2`` destination cycles apart are not allowed (checker).
   * - ``bnf_rst_sync``
     - ``STAGES`` (default 2)
     - ``clk``, ``rst_n_in``, ``test_mode``, ``rst_n_out``
     - asynchronous assert, synchronous deassert after ``STAGES`` clocks; ``test_mode`` passes
       ``rst_n_in`` straight through for scan.
   * - ``bnf_ram_1p``
     - ``WIDTH``, ``DEPTH``
     - ``clk``, ``en``, ``we``, ``addr[$clog2(DEPTH)-1:0]``, ``wdata``, ``rdata``
     - one port, synchronous: a read (``en && !we``) returns ``rdata`` in the next cycle and
       holds it until the next read; a write returns nothing. Behavioural model by default;
       with ``BNF_ASAP7`` defined, arrays over 4,096 bits tile the ASAP7 fakeram macros.
   * - ``bnf_ram_2p``
     - ``WIDTH``, ``DEPTH``
     - ``clk``, ``wr_en``, ``wr_addr``, ``wr_data``, ``rd_en``, ``rd_addr``, ``rd_data``
     - one write and one read port, synchronous, read data in the next cycle, held until the next
       read. A read and a write of the same address in one cycle is not allowed (the checker
       fails); users forward or stall. ASAP7 tiling of the fakeregfile macros under ``BNF_ASAP7``.
   * - ``bnf_clk_gate``
     - none
     - ``clk``, ``en``, ``test_mode``, ``gclk``
     - latch-based integrated clock gate (``en || test_mode`` sampled while ``clk`` is low); maps
       to the ASAP7 ICG cell under ``BNF_ASAP7``.
   * - ``bnf_arb_rr``
     - ``N`` (>= 2)
     - ``clk``, ``rst_n``, ``req[N-1:0]``, ``gnt[N-1:0]``, ``gnt_idx[$clog2(N)-1:0]``, ``adv``
     - round robin; ``gnt`` is one-hot or zero, combinational from ``req`` and the pointer; the
       pointer moves past the granted requester in a cycle where ``adv`` is high.
   * - ``bnf_arb_prio``
     - ``N`` (>= 2)
     - ``req[N-1:0]``, ``gnt[N-1:0]``, ``gnt_idx[$clog2(N)-1:0]``
     - fixed priority, lowest index first; combinational.
   * - ``bnf_rotator``
     - ``Z_MAX`` (power of two), ``ELEM_W`` (default 1)
     - ``clk``, ``en``, ``z_log2[$clog2($clog2(Z_MAX)+1)-1:0]``, ``shift[$clog2(Z_MAX)-1:0]``,
       ``din[Z_MAX*ELEM_W-1:0]``, ``dout[Z_MAX*ELEM_W-1:0]``
     - registered cyclic rotation of the low ``Z = 2**z_log2`` elements, one cycle latency,
       ``dout`` updates when ``en``: element ``r`` of ``dout`` is element ``(r + shift) mod Z`` of
       ``din`` (``shift < Z``); elements at and above ``Z`` are zero. The inverse rotation is
       ``shift' = (Z - shift) mod Z``.
   * - ``bnf_crc32``
     - ``DW`` (multiple of 8)
     - ``clk``, ``rst_n``, ``init``, ``en``, ``nbytes[$clog2(DW/8):0]``, ``data[DW-1:0]``,
       ``crc[31:0]``
     - CRC-32 as zlib computes it (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF,
       final inversion). ``init`` restarts; with ``en`` the low ``nbytes`` bytes of ``data``
       (byte 0 = ``data[7:0]``, first in order) are absorbed. ``crc`` is the finished value of
       everything absorbed so far, registered (valid the cycle after the last ``en``).
   * - ``bnf_prbs``
     - ``W`` (bits per step)
     - ``clk``, ``rst_n``, ``load``, ``seed[22:0]``, ``en``, ``out[W-1:0]``
     - the randomizer sequence of doc/codec.rst: ``load`` sets the state to ``seed``;
       ``out`` is the next ``W`` sequence bits (``out[0]`` first), and ``en`` advances by ``W``.
   * - ``bnf_credit_cnt``
     - ``MAX``, ``INIT``
     - ``clk``, ``rst_n``, ``take``, ``give``, ``count[$clog2(MAX+1)-1:0]``, ``avail``
     - credit counter: ``take`` decrements, ``give`` increments, both in one cycle cancel;
       ``avail = count != 0``; taking at zero or giving at ``MAX`` is an error (checker).
   * - ``bnf_popcount``
     - ``W``, ``LEAF`` (bits summed per first-stage adder, default 8)
     - ``clk``, ``rst_n``, ``in_valid``, ``din[W-1:0]``, ``out_valid``, ``count[$clog2(W+1)-1:0]``
     - pipelined adder tree, one register stage per level; latency ``LAT = $clog2(W/LEAF)+1``
       cycles (the module exports it as a localparam and documents it in its header).
   * - ``bnf_or_tree``
     - ``W``, ``FANIN`` (default 16)
     - ``clk``, ``rst_n``, ``in_valid``, ``din[W-1:0]``, ``out_valid``, ``dout``
     - pipelined OR reduction, one register stage per ``FANIN``-input level.
