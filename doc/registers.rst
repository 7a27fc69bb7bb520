Registers
=========

APB4 slave, 16-bit byte address, 32-bit registers at word-aligned offsets, with one wait state
on a CTAB_DATA write (``pready`` is low in its first access cycle, in which the write is decided)
and none on any other access. ``pstrb`` selects the written bytes of RW fields;
a read-only or write-one-to-clear register ignores bytes whose strobe is low. ``pslverr`` answers
an access to an unmapped offset, a write to a read-only register, a misaligned address, and a
code-table write to a code in use; such a write changes nothing. Access: RW read/write, RO read
only, W1C write one to clear, WO write only (reads 0), DB doorbell (the written value is kept,
reads back, and a pulse goes to the unit). A write-only register writes unstrobed bytes as zero
(CTAB_DATA) or keeps them (ABORT).

Each RW field drives a level ``cfg_<field>`` (lower case, as listed) to its unit; each RO field is
an input ``sts_<field>``. Reset values below are the specification's defaults; the decoder
defaults are chosen in the LDPC codec page, section Default settings, and repeated here.

Identification and global control (0x0000)
------------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0x000
     - ID
     - RO
     - ``[31:0]`` 0x424E4643 ("BNFC")
   * - 0x004
     - VERSION
     - RO
     - ``[15:0]`` minor 0x0000, ``[31:16]`` major 0x0001 (release 1.0)
   * - 0x008
     - CONFIG0
     - RO
     - ``[3:0]`` NUM_CH, ``[7:4]`` DIES_PER_CH, ``[15:8]`` NUM_TAGS, ``[23:16]`` AXI_DW / 8,
       ``[27:24]`` NUM_BF, ``[31:28]`` CPC
   * - 0x00C
     - CONFIG1
     - RO
     - ``[7:0]`` Z_MAX, ``[11:8]`` NUM_CODES, ``[23:12]`` BC_MAX, ``[31:24]`` BUF_SLOTS / 4
   * - 0x010
     - CTRL
     - RW
     - ``[0]`` ``enable`` (0): descriptor fetch and scheduling run; ``[1]`` ``rand_en`` (1)
   * - 0x014
     - RAND_SEED
     - RW
     - ``[22:0]`` ``rand_seed`` (0x5A5A5A)
   * - 0x018
     - PAGE_CFG
     - RW
     - ``[3:0]`` ``cw_per_page`` (8)
   * - 0x01C
     - POOL
     - RW
     - ``[7:0]`` ``pool_read_min`` (BUF_SLOTS / 4), the read minimum: a write-pool (staging)
       allocation of ``n`` slots is accepted only if it leaves ``pool_read_min + 3`` slots free
       (3 the progress reserve); set it to at least the codewords of the largest first read
       (both planes of a multi-plane read) and to at most BUF_SLOTS - 3 - the codewords of the
       largest program; 0 only while no reads are submitted (page "Buffer manager", "Progress
       reserve and freedom from deadlock"); ``[23:16]`` ``sts_pool_free`` (RO)

Rings (0x0100)
--------------

Submission ring ``r`` (0 host read, 1 host write, 2 background, 3 erase and maintenance) at
``0x100 + 0x20 * r``; the completion ring at 0x180.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - +0x00
     - SQ_BASE_LO
     - RW
     - ``[31:0]`` ``sq_base[r]`` bits 31:0 (0), 64-byte aligned
   * - +0x04
     - SQ_BASE_HI
     - RW
     - ``[31:0]`` ``sq_base[r]`` bits 63:32 (0)
   * - +0x08
     - SQ_SIZE
     - RW
     - ``[15:0]`` ``sq_size[r]`` entries (2 to 65,535; 0 disables the ring) (0)
   * - +0x0C
     - SQ_TAIL
     - DB
     - ``[15:0]`` ``sq_tail[r]``: the producer's next free slot; pulse ``rg_sq_db[r]``
   * - +0x10
     - SQ_HEAD
     - RO
     - ``[15:0]`` ``sts_sq_head[r]``: the next slot whose descriptor has not arrived
   * - +0x14
     - SQ_ARB
     - RW
     - ``[7:0]`` ``sq_weight[r]`` (ring 0: 8, others 2), fetches per arbitration round;
       ``[23:16]`` ``sq_tag_resv[r]`` tags kept for this ring (ring 0: NUM_TAGS / 8, others 0);
       the four rings' reserves add up to less than NUM_TAGS
   * - 0x180
     - CQ_BASE_LO
     - RW
     - ``[31:0]`` ``cq_base`` bits 31:0 (0), 16-byte aligned
   * - 0x184
     - CQ_BASE_HI
     - RW
     - ``[31:0]`` ``cq_base`` bits 63:32 (0)
   * - 0x188
     - CQ_SIZE
     - RW
     - ``[15:0]`` ``cq_size`` entries (0)
   * - 0x18C
     - CQ_HEAD
     - DB
     - ``[15:0]`` ``cq_head``: the consumer's next entry to read; pulse ``rg_cq_db``
   * - 0x190
     - CQ_TAIL
     - RO
     - ``[15:0]`` ``sts_cq_tail``, ``[16]`` ``sts_cq_phase``, ``[31:17]`` ``sts_cq_lost``
       (entries lost to completion-write errors, saturating)
   * - 0x1A0
     - ABORT
     - WO
     - ``[15:0]`` ``abort_cid``; a write sends ``rg_abort_valid``
   * - 0x1A4
     - ABORT_STATUS
     - RO
     - ``[0]`` ``sts_abort_busy``, ``[1]`` ``sts_abort_found`` (last request matched a tag)

Interrupts and errors (0x0200)
------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0x200
     - IRQ_STATUS
     - W1C
     - ``[0]`` completion interrupt pending
   * - 0x204
     - CMPL_COAL
     - RW
     - ``[7:0]`` ``coal_count`` (1): entries that raise ``irq_cmpl``; ``[31:16]``
       ``coal_timeout`` (0 = off) in units of 16 core cycles after the first entry counted
       since IRQ_STATUS[0] was last cleared; a new setting is judged at once against the
       entries and the time already counted: a count at or below the entries counted, or a
       time-out at or below the time elapsed, sets ``irq_cmpl`` in the next cycle, and a
       raised time-out sets it at its new expiry
   * - 0x208
     - ERR_STATUS
     - W1C
     - ``[0]`` descriptor fetch error, ``[1]`` host read error, ``[2]`` host write error,
       ``[3]`` completion write error, ``[4]`` uncorrectable codeword, ``[5]`` program or erase
       fail, ``[6]`` time-out, ``[7]`` die offline, ``[8]`` write-path CRC mismatch, ``[9]``
       code-table write refused, ``[10]`` error log overflow, ``[11]`` invalid descriptor
   * - 0x20C
     - ERR_MASK
     - RW
     - ``[11:0]`` ``err_mask`` (0x000): a set bit keeps that status bit from ``irq_err``

``irq_cmpl`` is high while IRQ_STATUS[0] is set; it sets when ``coal_count`` completion entries
have been written since it was last cleared, or when ``coal_timeout`` expires with at least one
entry written. An entry counts when its write response is OKAY. A ``coal_count`` of 0 turns the
count trigger off (as a ``coal_timeout`` of 0 turns the timer off); while IRQ_STATUS[0] is set,
entries are not counted and the timer is stopped. ``irq_err`` is high while
``ERR_STATUS & ~ERR_MASK`` is nonzero.

Scheduler (0x0300)
------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0x300
     - SCHED_CTRL
     - RW
     - ``[0]`` ``mp_en`` (1) multi-plane pairing, ``[1]`` ``cache_en`` (1) cache-read chaining,
       ``[2]`` ``susp_en`` (1) suspend for reads, ``[31:16]`` ``pair_hold`` (16384) in core
       cycles: the longest time an eligible program at a die's queue head waits for its plane
       partner's staging (Die scheduler, "Multi-plane pairing", P7); 0 turns the hold off
   * - 0x304
     - AGE_LIMIT
     - RW
     - ``[15:0]`` ``age_limit`` (2048) in units of 64 core cycles: a queued background read,
       program or erase older than this is served before the commands of its die accepted after
       it, the oldest first (Die scheduler, rule 5)
   * - 0x308
     - SUSP_LIMIT
     - RW
     - ``[7:0]`` ``susp_reads`` (8) reads served per suspend, ``[31:16]`` ``susp_time`` (1024)
       in units of 64 core cycles

Flash (0x0400 global, 0x1000 + 0x40 * c per channel)
----------------------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0x400
     - TO_READ_PROG
     - RW
     - ``[15:0]`` ``to_read`` (64), ``[31:16]`` ``to_prog`` (1024): busy time-out limits in
       units of 1,024 core cycles
   * - 0x404
     - TO_ERASE_OTHER
     - RW
     - ``[15:0]`` ``to_erase`` (4096), ``[31:16]`` ``to_other`` (64)
   * - 0x408
     - RETRY
     - RW
     - ``[3:0]`` ``retry_max`` (2): die resets and retries after a time-out
   * - 0x40C
     - VENDOR_OPC
     - RW
     - ``[7:0]`` ``opc_suspend`` (0x84), ``[15:8]`` ``opc_resume`` (0xD2), ``[23:16]``
       ``feat_read_offset`` (0x89) feature address of the read offset, ``[26:24]``
       ``stat_susp_bit`` (2) status bit that reads 1 while suspended
   * - 0x1000 + 0x40 * c
     - CH_TIMING0
     - RW
     - ``[7:0]`` ``t_wb[c]`` (20), ``[15:8]`` ``t_whr[c]`` (24), ``[23:16]`` ``t_adl[c]`` (60),
       ``[31:24]`` ``t_ccs[c]`` (60), all in PHY clocks
   * - +0x04
     - CH_TIMING1
     - RW
     - ``[7:0]`` ``t_rhw[c]`` (40), ``[15:8]`` ``t_rr[c]`` (8), ``[31:16]`` ``t_feat[c]`` (200,
       at least ``t_wb``: the read's offset step waits tFEAT alone)
   * - +0x08
     - CH_TIMING2
     - RW
     - ``[15:0]`` ``t_rst[c]`` (1000, at least ``t_wb``), ``[31:16]`` ``t_susp[c]`` (400):
       suspend wait before the status read
   * - +0x0C
     - CH_CTRL
     - RW
     - ``[0]`` ``poll_mode[c]`` (0): 0 watch ready/busy, 1 poll status; ``[31:16]``
       ``poll_interval[c]`` (64) core cycles between status polls

Codec (0x0600)
--------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields (reset)
   * - 0x600
     - BF_CTRL
     - RW
     - ``[5:0]`` ``bf_max_iter`` (12)
   * - 0x604, 0x608
     - BF_THR_W01, BF_THR_W2
     - RW
     - ``bf_thr_w[47:0]``: W0 ``[15:0]`` (48), W1 ``[31:16]`` (16) of 0x604; W2 ``[15:0]`` (10)
       of 0x608
   * - 0x60C
     - BF_THR_T
     - RW
     - ``bf_thr_t[11:0]``: T0 ``[2:0]`` .. T3 ``[11:9]`` (4, 3, 3, 2)
   * - 0x610
     - MS_CTRL
     - RW
     - ``[5:0]`` ``ms_max_iter`` (20), ``[10:8]`` ``ms_offset`` (1), ``[22:16]``
       ``ms_hard_mag`` (8)
   * - 0x614
     - MS_SOFT_MAG
     - RW
     - ``ms_soft_mag[27:0]``: mag0 ``[6:0]`` .. mag3 ``[27:21]`` (1, 2, 5, 10)
   * - 0x618
     - SOFT_LLR
     - RW
     - ``soft_llr[23:0]``: entry t in ``[3t+2:3t]`` (t = 0 .. 7: 3, 4, 0, 4, 1, 5, 0, 7)
   * - 0x61C
     - RETRY_LADDER
     - RW
     - ``[3:0]`` ``retry_steps`` (4); ``[11:8]``, ``[15:12]``, ``[19:16]``: ``soft_set[11:0]``,
       the offset sets of the three reads of a soft read, in the order the combiner expects:
       the centre read (0xF, the die's default), the lower reference (0), the higher (1)
   * - 0x620 + 4k
     - RETRY_SET[k]
     - RW
     - ``retry_set[k][31:0]``: the four offset bytes written with the read-offset feature
       (k = 0 .. 7); reset: a signed offset step in the first byte, -1, +1, -2, +2, -3, +3, -4,
       +4 for k = 0 .. 7, the other bytes 0
   * - 0x640
     - CTAB_SEL
     - RW
     - ``[1:0]`` ``ctab_code``; ``[28:16]`` ``ctab_addr``, incremented after each CTAB_DATA write.
       Load a code whole: header words 1 and 2, the column-major entries, the row-major
       entries, each in address order, then header word 0. A rewrite of part of a code covers
       whole columns (column-major) or whole layers (row-major), each in address order, and
       ends with header word 0; any other order or a lone entry leaves the copies wrong while
       CTAB_STATUS shows the code loaded (the LDPC codec page, "Code-table image")
   * - 0x644
     - CTAB_DATA
     - WO
     - a write broadcasts ``ctab_wr_*`` with the code, the address and the data; refused with
       PSLVERR and ERR_STATUS[9] when a unit holds a job of the code in the write's first access
       cycle (every job accepted up to its setup cycle is held then; no job of the code is
       accepted from the cycle after the setup until the word is in every copy) or when
       ``ctab_code`` is not below NUM_CODES (a refused write does not advance the address); also
       refused: a write of header word 2 with ``bch_t`` (``[19:16]``) above the configuration's
       ``T_MAX``, and every write of header word 0 of a code whose last word-2 write was so
       refused (the Outer BCH code page, "Code-table field"); one wait state
   * - 0x648
     - CTAB_STATUS
     - RO
     - ``[3:0]`` ``sts_code_busy``, ``[11:8]`` ``sts_code_loaded`` (the last word written to
       the code was header word 0 and the code passed the code-table rule: the LDPC codec page,
       "Code structure"; only a loaded code's reads and programs are valid), ``[15:12]``
       ``sts_code_reject`` (the code failed the rule, so it is not loaded: its last header word
       0 failed, until the next word written to the code; or the min-sum decoder's code-table
       copy rejected its entries or ``n_row``, from ``ms_code_reject``, until a write of the
       code's header word 2 that does not itself reject it, so a reload of a good image clears
       both: the Layered min-sum decoder page, "Code-table checks")

Error log (0x0800)
------------------

A 16-entry FIFO of error records written by the queue manager for each failed command (and each
lost completion). Reading LOG_DATA3 pops the entry; ``ERR_STATUS[10]`` records a record dropped
because the log was full.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x800
     - LOG_COUNT
     - RO
     - ``[4:0]`` entries held
   * - 0x804 .. 0x810
     - LOG_DATA0 .. LOG_DATA3
     - RO
     - the oldest record (zero when the log is empty); reading LOG_DATA3 removes it

Record (128 bits, ``qm_log_data``): ``[15:0]`` command id, ``[23:16]`` status, ``[31:24]`` tag,
``[51:32]`` row address, ``[59:52]`` die, ``[63:60]`` ring and reserved, ``[71:64]`` failed codeword
mask, ``[74:72]`` highest tier, ``[78:75]`` retry steps, ``[84:79]`` most iterations, ``[85]`` CRC
mismatch, ``[86]`` lost completion (the record of an entry whose completion write failed), ``[87]``
a codeword of the command was corrected by the outer BCH code (completion word 1 ``[13]``; the Outer
BCH code page, "Recovery with BCH"), ``[95:88]`` failing member index of a rebuild read (FFh when
none; 00h for other commands; the Cross-die XOR parity page), ``[127:96]`` core cycle count at
logging (CYCLES_LO). The decode history fields are zero for commands other than reads.

Performance and per-die counters (0x0900, 0x0A00)
-------------------------------------------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x900
     - PERF_CTRL
     - RW
     - ``[0]`` ``perf_clear`` (write 1: clears every counter below; reads 0)
   * - 0x904, 0x908
     - CYCLES_LO, CYCLES_HI
     - RO
     - core cycles since the last clear; a read of CYCLES_LO latches the CYCLES_HI value read next
   * - 0x910 + 4c
     - PHY_WORDS[c]
     - RO
     - PHY data words moved on channel ``c`` (one per busy PHY data cycle), and each
       set-features parameter word
   * - 0x940, 0x944
     - MS_EDGES_USED, MS_EDGES_OFFERED
     - RO
     - min-sum edge-update counters (the LDPC codec page)
   * - 0x948 + 4t
     - DEC_TIER[t]
     - RO
     - codewords finished at tier t (0 bit-flip, 1 hard min-sum, 2 retry, 3 soft)
   * - 0x958
     - DEC_UNCORR
     - RO
     - uncorrectable codewords
   * - 0xA00 + 4d
     - DIE_ERR[d]
     - RO
     - die ``d``: ``[7:0]`` program fails, ``[15:8]`` erase fails, ``[23:16]`` uncorrectable
       codewords, ``[31:24]`` time-outs (each saturating)
   * - 0x960 + 4c
     - PHY_PAUSE[c]
     - RO
     - data-phase pauses of channel ``c``'s bus engine on an empty or full FIFO (``ph_pause``)
   * - 0xB00 + 4d
     - DIE_SUSP[d]
     - RO
     - die ``d``: ``[15:0]`` suspends that held the program or erase, ``[31:16]`` suspends that
       found it already finished and suspends that the operation's busy time-out overtook (each
       saturating); a suspend that the sequencer withdrew (its done status ABORTED) is not counted
   * - 0xC00 + 4d
     - DIE_STATE[d]
     - RO
     - die ``d``'s sequencer state (``cs_die_state``, the Interfaces page): ``[0]`` active
       engine busy, ``[4:1]`` its operation kind, ``[5]`` suspended engine holds an operation,
       ``[9:6]`` its kind, ``[10]`` offline, ``[11]`` resume pending

The 32-bit performance counters wrap, except MS_EDGES_USED and MS_EDGES_OFFERED, which stop
together before MS_EDGES_OFFERED would wrap so that their ratio stays valid; the DIE_ERR counts
saturate at 255 and the DIE_SUSP counts at 65,535. PERF_CTRL clears the DIE_ERR and DIE_SUSP
counts as well (DIE_STATE is a live status, not a counter).

Blocks of the next release's units
----------------------------------

The next release's units take their registers in blocks of their own, defined on their pages;
every offset of a block that a unit has not defined answers with ``pslverr`` as unmapped.

.. list-table::
   :header-rows: 1

   * - offsets
     - unit
     - page
   * - 0x0680 .. 0x06BF
     - outer BCH code: BCH_CTRL (0x680, RW: ``[0]`` enable), BCH_STATUS (0x684, RO: ``[3:0]``
       T_MAX, ``[11:8]`` codes whose strength write was refused, ``[18:16]`` jobs in the
       correction engine's queue), counters BCH_SYN_NZ, BCH_CORR, BCH_FAIL, BCH_BITS
       (0x688 .. 0x694, RO, cleared by PERF_CTRL's clear)
     - Outer BCH code, section "Registers"
   * - 0x0D00 .. 0x0DFF
     - cross-die XOR parity: XOR_CTRL (enable), XOR_INFO, XOR_CTX_STATE (per context: free,
       accumulating or parity, broken, count), XOR_ERR_CNT, XOR_REB_CNT
     - Cross-die XOR parity
   * - 0x0E00 .. 0x0EFF
     - read-level tracking: RLT_CTRL (sweep length, tie rule, tracking and retry-update
       enables), RLT_CLEAR, RLT_TRK_SEL and RLT_TRK (table access), RLT_SET[0..7] (sweep list),
       defined in section "Registers (0x0E00)"
     - Read-level tracking
