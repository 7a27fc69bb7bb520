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
flops of code ``c``. Derived per job: ``Z = 2**z_log2``, columns per word
``CPW = W / Z`` (1 at enterprise-8ch with Z = 128, 2 at boot-2ch, up to 4 with Z = 32 at
W = 128) and the word count ``ceil(n_b * Z / W)``, by shifts.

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
column.

Errors and checks
-----------------

No error responses. ``bnf_ldpc_soft_chk`` checks handshake stability of every port, that the
three ports of a soft job deliver their ``rdat_last`` on the same beat (lockstep), that each
job streams exactly ``n_b`` beats with ``sc_llr_last`` on the last one (``n_b`` from the
checker's own copy of the code headers), that no beat comes without a job, that an LLR lane at
or above ``Z`` is zero, and that the code of a streaming job is marked busy.

Not implemented
---------------

Nothing of the specification is missing.
