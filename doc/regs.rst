Register file (bnf_regs)
========================

``bnf_regs`` is the APB4 slave that holds the register map of the Registers page: every
configuration field as a ``cfg_*`` level, the doorbell and abort pulses, the code-table window
and its broadcast, the 16-entry error log, interrupt coalescing and error status, and the
performance and per-die counters and the die state read-out. The RTL is in ``rtl/regs/``:
``bnf_regs.v`` (APB phases, error flag, read multiplexer over the blocks), ``bnf_regs_glob.v``
(global, ring, interrupt, scheduler and flash-global registers, doorbell, abort and perf_clear
pulses), ``bnf_regs_log.v`` (error log), ``bnf_regs_chan.v`` (per-channel timing),
``bnf_regs_codec.v`` (codec registers and code-table window), ``bnf_regs_irq.v`` (coalescing
and ERR_STATUS), ``bnf_regs_cnt.v`` (performance counters, PHY_WORDS and PHY_PAUSE) and
``bnf_regs_die.v`` (DIE_ERR, DIE_SUSP, DIE_STATE); the blocks of the next release's units
add ``bnf_regs_rlt.v``, ``bnf_regs_xor.v`` and ``bnf_regs_bch.v`` (BCH_CTRL and the outer BCH
counters; the Outer BCH code page, "Registers"). The blocks of the first release have a bound
checker ``dv/checkers/bnf_regs*_chk.sv``; ``bnf_regs_bch`` has none (its counters are read by
test ``bch_read_smoke``).

Parameters: ``NUM_CH``, ``DIES_PER_CH``, ``NUM_TAGS``, ``AXI_DW``, ``NUM_BF``, ``CPC``,
``Z_MAX``, ``BC_MAX``, ``NUM_CODES``, ``BUF_SLOTS`` (for CONFIG0/1 and reset values).

Block diagram
-------------

::

   APB setup phase: paddr --> decode (global / rings / irq / sched / flash in bnf_regs_glob,
                              log in bnf_regs_log, channels in bnf_regs_chan, codec in
                              bnf_regs_codec, counters in bnf_regs_cnt, per-die in
                              bnf_regs_die) --> {hit, read-only, word}
                    --> error = misaligned | !hit | (write & read-only)
                    --> ap_rdata_q, ap_err_q, ap_addr_q, ap_wen_q, ap_ctw_q    (flops)
   CTAB_DATA write, first access cycle (pready = !ap_ctw_q = 0):
                     refuse = code_busy[ctab_code] | code out of range | bch_t refused
                              --> broadcast or ap_err_q, ERR_STATUS[9]
   APB access phase: prdata = ap_rdata_q, pslverr = ap_err_q
                     write: field <= (field & ~strobes) | (pwdata & strobes)
                     side effects: LOG_DATA3 pops the log, CYCLES_LO snapshots CYCLES_HI,
                     doorbell / abort / perf_clear / ctab_wr pulses (registered, next cycle)
   qm_log_* --> [bnf_fifo_sync 16 x 128, time stamp inserted] --> LOG_DATA0..3
   ev_* ----------> bnf_regs_irq --> ERR_STATUS, IRQ_STATUS --> irq_err, irq_cmpl
   ph_perf_word, ph_pause, ms_edges_*, rc_ev_* --> bnf_regs_cnt
   qm_cnt_*, sd_perf_susp_*, cs_die_state -----> bnf_regs_die

APB timing
----------

The setup phase (``psel && !penable``) decodes the address and registers the read word, the
error flag and the address; the access phase drives ``prdata`` and ``pslverr`` from those flops
and performs the write with the access phase's ``pwdata`` and ``pstrb``. A transfer therefore
reads the register value of its setup cycle. ``pslverr`` is high exactly in the last access
cycle of a failing transfer. A failing write changes nothing. ``pprot`` is ignored.

Every access completes in its first access cycle except a CTAB_DATA write without another
error, which takes one wait state: ``pready = !ap_ctw_q``, a flop set by its setup phase. In
that first access cycle the code-table window decides the write (section "Code-table window"):
it either broadcasts it (``ctab_wr_*`` in the next cycle) or refuses it, and the second access
cycle answers from ``ap_err_q``. The wait state puts the decision after the units' busy flags
have taken every job accepted up to the setup cycle, and keeps every APB output a flop.

The read multiplexer is split by block: each block decodes its own offsets and drives zero
when not addressed, and ``bnf_regs`` ORs the blocks' words; the deepest path is one block's
case multiplexer (about 40 entries) plus a six-input OR, within the setup cycle. The per-die
block selects its word by the die index in address bits [7:2] (a 32-to-1 multiplexer at
enterprise-8ch) and the group (DIE_ERR, DIE_SUSP, DIE_STATE) by bits [15:8].

Access rules
------------

- RW: ``pstrb`` selects the written bytes; read-only fields inside a RW register (POOL's
  ``sts_pool_free``) ignore writes.
- RO: a write answers PSLVERR.
- W1C (IRQ_STATUS, ERR_STATUS): a one in a strobed byte clears the bit; an event in the same
  cycle wins.
- WO (ABORT, CTAB_DATA, PERF_CTRL): reads return 0; unstrobed bytes are written as zero
  (CTAB_DATA) or keep their value (ABORT).
- DB (SQ_TAIL, CQ_HEAD): the written value is kept (and reads back) and a pulse goes out the
  next cycle (``rg_sq_db[r]``, ``rg_cq_db``). The queue manager samples the levels every cycle,
  so the pulses are informational.
- Unmapped offsets (including channels at and above ``NUM_CH``, PHY counters at and above
  ``NUM_CH``, die counters at and above ``NUM_CH * DIES_PER_CH``) and misaligned addresses
  answer PSLVERR.

Code-table window
-----------------

CTAB_SEL holds the code index and a 13-bit word address; a CTAB_DATA write broadcasts
``ctab_wr_valid`` with ``ctab_wr_code``, ``ctab_wr_addr`` and ``ctab_wr_data`` in the cycle
after its first access cycle and increments the address. The write is refused (PSLVERR,
ERR_STATUS[9], no broadcast, no increment) when ``code_busy`` (the OR of every consumer's busy
vector, formed at the top) has the selected code's bit in the write's first access cycle, when
the code index is not below ``NUM_CODES``, for a header word 2 whose ``bch_t`` is above
``BCH_T_MAX``, and for a header word 0 of a code whose last word-2 write was so refused (the
Outer BCH code page, "Code-table field").

The refusal and the consumers' job acceptance are one decision. The setup phase of a CTAB_DATA
write sets ``ctab_hold`` for the selected code (``ct_hold_q``, one flop per code, with a
two-bit count) for three cycles: the first access cycle, the broadcast cycle and the one after,
because the slowest copies (the column-major copies' headers, the min-sum copy's reject flag)
show a broadcast word two cycles after ``ctab_wr_valid``. Every consumer (encoder, bit-flip
decoders, combiner, min-sum decoder, channel sequencers) accepts no job or operation of a held
code. So the busy flags of the decision hold every job accepted up to the setup cycle, and a
job accepted later starts on the copies with the word in place: a job never runs with part of
a write, and the write is refused exactly when a job accepted before it still holds the code.
The hold of a refused write is kept (it is harmless). Consecutive transfers never overlap their
holds: the next setup phase comes at the earliest in the last hold cycle and replaces the hold.
Timing: in the first access cycle the decision is the busy OR of the top and a 4:1 select into
the broadcast enables and ``ap_err_q`` (and, for header word 0, the 4:1 select of the min-sum
reject flag and an AND with the registered rule, below); the hold reaches the units from flops
and adds a 4:1 select and an AND to each ready. The loaded flag of a code (CTAB_STATUS[11:8],
``rg_code_loaded`` to the queue manager's validation) is set by a write of header word 0 that
passes the code-table rule (the LDPC codec page, "Code structure"; ``f_ctab_code_ok`` of
``bnf_ctab_rule.vh``) and cleared by a write of any other word of that code, so a code being
reloaded is invalid until its header is written again. The window keeps ``k_b`` (word 1) and
``n_row`` (word 2) of each code, beside ``bch_t``, for the rule. The rule is a stage of its
own: in the setup cycle of the CTAB_DATA write, from ``pwdata``, ``pstrb`` and the kept words
of the selected code (all stable until the decision), into ``ct_rule_ok_q``; in the first
access cycle the header is taken when that flop is set and the min-sum copy's reject flag of
the code (``code_reject``, settled two cycles after the last entry's broadcast, before the
next write's first access cycle) is clear. A header word 0 that is not taken sets the code's
reject flag (CTAB_STATUS[15:12], ORed with ``code_reject``; cleared by the next word of the
code) and is broadcast with ``n_b = 0``: every copy then holds the code as never loaded, as
after reset, so none of them can act on a code the queue manager refuses.

Interrupts
----------

- ``irq_cmpl`` is IRQ_STATUS[0]. The completion-written event ``ev_cmpl`` (the queue manager
  raises it on the OKAY write response of an entry) counts while the bit is clear; the bit sets
  when the count since the last clear reaches ``coal_count``, or when ``coal_timeout`` periods
  of 16 cycles have passed since the first entry counted after the clear. A value of 0 turns the
  corresponding trigger off. Both settings are compared with the count and the elapsed periods
  in every cycle, not only when an entry or a period ends, so a new setting is judged at once
  against the entries and time already counted: lowered to or below them, it sets the bit in
  the next cycle; a raised time-out sets it at its new expiry. While the bit is set nothing is
  counted and the timer stops; the clear restarts both (an entry in the clear's cycle counts
  after it).
- ERR_STATUS bits set on their event pulses: bits 0-8 and 11 come from the queue manager
  (``ev_*``), bit 9 from a refused code-table write, bit 10 from a log record dropped because
  the log was full. ``irq_err`` is registered from ``|(ERR_STATUS & ~ERR_MASK)``.

Error log
---------

A ``bnf_fifo_sync`` of 16 records of 128 bits. ``qm_log_ready`` is always 1: a record that
arrives while the log is full is dropped and sets ERR_STATUS[10]. The register file writes the
time stamp field ``[127:96]`` from the low half of the CYCLES counter. LOG_DATA0..3 read the
oldest record (zero when the log is empty); the access phase of a LOG_DATA3 read pops it.

Counters
--------

CYCLES is 64 bits, split into two 32-bit halves with a registered carry; a read of CYCLES_LO
snapshots the high half, which CYCLES_HI returns. PHY_WORDS[c], PHY_PAUSE[c] (one count per
``ph_pause`` pulse of channel ``c``), DEC_TIER[t] and DEC_UNCORR are 32-bit event counters that
wrap. MS_EDGES_USED/OFFERED read the decoder's own counters. DIE_ERR[d] holds four 8-bit counts
that saturate at 255, incremented one cycle after a registered ``qm_cnt_*`` event. DIE_SUSP[d]
holds two 16-bit counts that saturate at 65,535, incremented one cycle after a registered
``sd_perf_susp_*`` event: ``[15:0]`` when ``cross`` is 0, ``[31:16]`` when it is 1. DIE_STATE[d]
reads bits [11:0] of die ``d``'s ``cs_die_state`` field live (bits [31:12] read 0). PERF_CTRL[0]
clears every counter, DIE_ERR and DIE_SUSP included (``rg_perf_clear`` also goes to the
min-sum decoder). An event outside the die range (``die`` at or above ``NUM_CH *
DIES_PER_CH``) is ignored.

Reset values
------------

As listed in the Registers page. The decoder fields take the defaults of the LDPC codec page,
section Default settings (BF_MAX_ITER 12, W = {48, 16, 10}, T = {4, 3, 3, 2}, MS_MAX_ITER 20,
MS_OFFSET 1, MS_HARD_MAG 8, MS_SOFT_MAG {1, 2, 5, 10}, SOFT_LLR {3, 4, 0, 4, 1, 5, 0, 7} for
``t = 0 .. 7``); RETRY_LADDER resets to four retry steps with the soft-read offset sets
{0xF, 0, 1}, and RETRY_SET[k] to the signed offset steps -1, +1, -2, +2, -3, +3, -4, +4 in its
first byte.

Verification
------------

The checkers assert: ``pready`` low exactly in the first access cycle of a CTAB_DATA write,
``pslverr`` only in access phases, known read data,
one-hot doorbells, broadcasts and abort pulses only after accepted writes of their registers,
no pop of an empty log, no broadcast word meeting a unit that holds its code from its broadcast
cycle to two cycles later, ``ctab_hold`` of the code over its broadcast cycle and the next,
``irq_err`` against ERR_STATUS and ERR_MASK, IRQ_STATUS set only by a trigger and cleared by the
W1C, IRQ_STATUS set in the cycle after the entries counted are at or above a nonzero
``coal_count``, sticky error bits, the CYCLES increment and die counters moving
by at most one. The smoke test (``dv/unit/host_smoke``) checks reset values, access errors,
byte strobes, the code-table window (broadcast, 13-bit address, refusal while busy, loaded
flag), the error log contents, die counters, ERR_STATUS with the mask and the completion
interrupt. The per-block checkers add: PHY_WORDS and PHY_PAUSE stepping by one exactly after
their events, DIE_SUSP counts moving only after their own die's event of their kind, the log
popped only when it holds a record and dropping a record only while full, the global pulses
only after writes of their registers. The top-level test ``phy_pause`` provokes data-phase
pauses on one channel (a PHY read latency of 40 PHY cycles) and checks PHY_PAUSE[c] of every
channel against a count made from the PHY bus alone, and its clear.

The die scheduler drives ``sd_perf_susp_*`` and the channel sequencers ``cs_die_state``. The
top-level test ``die_susp_regs`` compares DIE_SUSP of every die with the die model's own count
of suspends that held and that crossed, reads DIE_STATE while a die holds a suspended program
or erase, and checks the PERF_CTRL clear; ``ctab_reject`` reads the CTAB_STATUS reject bits.

Not implemented
---------------

- No APB-side protection (``pprot``).
- The code-table window does not read the tables back.
