Soft-read combiner (bnf_ldpc_soft)
==================================

``bnf_ldpc_soft`` streams one codeword from one slot (hard job) or from three slots in lockstep
(soft job) and emits one block column of 3-bit LLRs per beat to the min-sum decoder
("LDPC codec: formats and algorithms", sections "Soft-read combiner" and "Codec unit ports").

Interfaces
----------

- ``clk``, ``rst_n``.
- Code-table broadcast ``ctab_wr_valid``, ``ctab_wr_code[1:0]``, ``ctab_wr_addr[12:0]``,
  ``ctab_wr_data[31:0]``; ``sc_code_busy[NUM_CODES-1:0]``.
- Job ``sc_job_valid``, ``sc_job_ready``, ``sc_job_soft``, ``sc_job_slot0``, ``sc_job_slot1``,
  ``sc_job_slot2``, ``sc_job_code``.
- Buffer read ports ``sc0_*``, ``sc1_*``, ``sc2_*`` (``rreq``, ``rdat``), "Interfaces", section
  "Buffer agent port".
- LLR stream ``sc_llr_valid``, ``sc_llr_ready``, ``sc_llr_data[Z_MAX*3-1:0]``, ``sc_llr_last``.
- ``cfg_soft_llr[23:0]``: ``SOFT_LLR[t]`` in bits ``3t+2 .. 3t``.

Code header copy
----------------

A write of image word 0 (``ctab_wr_addr = 0``) of code ``c`` captures ``z_log2`` and ``n_b`` into
flops of code ``c``. ``n_b`` is reset to zero: it decides whether a job streams at all (section
"Code never loaded"); ``z_log2`` is datapath, used only when ``n_b`` is nonzero. Derived per job:
``Z = 2**z_log2``, columns per word ``CPW = W / Z`` (1 at enterprise-8ch with Z = 128, 2 at
boot-2ch, up to 4 with Z = 32 at W = 128) and the word count ``ceil(n_b * Z / W)``, by shifts.

Block diagram and pipeline
--------------------------

::

   sc_job --> issue stage: rreq sc0 (and sc1, sc2 for soft): slot, word 0, len = words - 1
                 |
                 v
          stream job FIFO (2) --> streamer: column counter, column-in-word index
                                        |
   sc0/1/2 rdat heads --> column select (shift by k*Z) --> LLR map --> output register
                                                                        --> sc_llr

- Issue stage: the job is accepted when the stage is empty; one read request per port that the
  job uses (each with its own handshake), then the job moves into the stream FIFO. The next
  job's requests can go out while the current job streams: each port returns data in request
  order.
- Streamer: column ``j`` of the codeword is column ``j mod CPW`` of word ``j / CPW``. A beat
  forms when every port of the job has its word: bit ``k < Z`` of the column is bit
  ``(j mod CPW) * Z + k`` of the word; hard jobs map it to ``{bit, 2'b00}``, soft jobs map the
  triple ``{b2, b1, b0}`` (``b0`` from ``sc0``) through ``SOFT_LLR``. LLR lanes ``k >= Z`` are
  zero. The words are popped from the ports after their last column (or after column
  ``n_b - 1``). ``sc_llr_last`` marks column ``n_b - 1``.
- Output register: loads when empty or when the decoder takes the current beat, so the stream
  runs at one column per cycle as long as the buffer delivers (one word per cycle per port at
  enterprise-8ch; one word every two cycles at boot-2ch).

Latency: job to first LLR beat about 6 cycles (issue 1, buffer 4, output register 1).
Throughput: one block column per cycle; a codeword of ``n_b`` columns takes ``n_b`` cycles plus
the gap before the first word of the next job, which the overlapped issue stage hides.

``sc_code_busy[c]``: a counter per code of jobs accepted and not yet streamed to their last
column (a job on a code never loaded: until it leaves the issue stage).

Code never loaded
-----------------

A code whose header word 0 was never written since reset, or was last written with ``n_b = 0``,
has no codeword to stream. The combiner decides it from its own ``n_b`` copy at the job's
acceptance, by the same rule and from the same broadcast as the min-sum decoder ("Layered
min-sum decoder (bnf_ldpc_ms)", section "Codeword contexts": ``IDLE -> RES``), which takes no LLR
stream for such a job. Such an empty job:

- is accepted like any other (``sc_job_ready`` is high while the issue stage is empty), stays
  in the issue stage for one cycle and leaves it without a read request on any port and without
  entering the stream job FIFO: it issues no buffer read, streams no beat and writes nothing;
- holds ``sc_code_busy[c]`` for that one cycle (the cycle after acceptance) only;
- leaves ``sc_job_ready`` high again in the second cycle after its acceptance, so the next job
  waits one cycle at most; jobs already in the stream FIFO or the streamer are not affected.

The combiner has no result port: the pair's result is the min-sum decoder's, ``ok = 0`` and
``iter = 0`` at once, which the recovery controller handles as any failed min-sum decode (the
Recovery controller page, "Escalation": a code that is never loaded climbs the whole ladder with
every decode ending at once, then reports UNCORR). Without this rule the combiner would stream a
job of the reset (or stale) ``n_b`` columns that no decoder takes, and the next job's stream would
be taken behind it.

Both units decide at their own acceptance of the pair. The recovery controller offers the two
jobs together and the combiner is ready for a job whenever the decoder is: the decoder takes a job
only with its loader idle, that is once every earlier stream has left the combiner, whose issue
stage is then empty. So the combiner takes a pair no later than the decoder. A header word 0 of
the code written between the two acceptances would make them disagree; the combiner's
``sc_code_busy`` refuses such a write only while it holds a job of the code, so for an empty job
the window is open from the second cycle after the combiner's acceptance until the decoder's
(section "Not implemented"). Test: ``ms_sc_unloaded`` (the Layered min-sum decoder's unit
testbench, with the combiner in front of the decoder).

Errors and checks
-----------------

No error responses. ``bnf_ldpc_soft_chk`` checks handshake stability of every port, that the
three ports of a soft job deliver their ``rdat_last`` on the same beat (lockstep), that each
job streams exactly ``n_b`` beats with ``sc_llr_last`` on the last one (``n_b`` from the
checker's own copy of the code headers), that no beat comes without a job, that an LLR lane at
or above ``Z`` is zero, that the code of a streaming job is marked busy, and that a job on a code
never loaded (``n_b = 0`` in the checker's copy) makes no read request and adds no beat, with
``sc_job_ready`` high again two cycles after it.

Not implemented
---------------

- The pairing window of section "Code never loaded": a header word 0 write of a code between the
  combiner's acceptance of an empty job and the min-sum decoder's acceptance of its pair (the
  decoder may wait for a free context) is not refused, and the two units then disagree on the
  pair (the decoder would wait for a stream that does not come, or a stream would wait for a
  decoder job). Closing it needs one decision for both units, for example the decoder's
  acceptance reported to the combiner, which is a port between the two units.
