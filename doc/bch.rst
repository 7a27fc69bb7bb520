Outer BCH code (bnf_bch)
========================

The outer BCH code lowers the error floor of the LDPC codec. It is a binary BCH code over each
sector's covered bytes (data, metadata and CRC-32) that corrects the few bits that an LDPC
decoder leaves when it stops at its iteration limit on a trapping set or converges to a wrong
codeword. This page fixes the code, its place in the sector, the units in ``rtl/bch`` and
their interfaces, and states what is not yet built. The formats it extends are those of
"LDPC codec: formats and algorithms".

Status: the units ``bnf_bch_enc``, ``bnf_bch_syn``, ``bnf_bch_bm``, ``bnf_bch_chien`` and the
correction engine ``bnf_bch_eng`` are in RTL with a unit testbench (section "Verification").
The code-table field ``bch_t`` is in the image and the register file, the BCH-enabled codes are
generated and checked, and the encoder runs in the DMA's host-to-slot path at both
configurations (section "Write path"). The read path (section "Read path": the syndrome checks,
the result stages ``bnf_bch_join`` and the engine, in ``bnf_bch_rd``), the recovery step
(section "Recovery with BCH") and the registers (section "Registers") are in RTL at both
configurations; what the top-level tests and the reference model do not yet cover is listed in
section "Not implemented".

Notation
--------

- ``W``: buffer word width, ``AXI_DW`` (128 at enterprise-8ch, 64 at boot-2ch).
- ``T_MAX``: largest correction strength of the configuration (8 at enterprise-8ch, 4 at
  boot-2ch); ``t``: the strength of a code, 0 (BCH off) to ``T_MAX``.
- ``K = 16,640``: covered bits (bytes 0 .. 2,079 of the information part), ``BCH_K_BITS``.
- ``P``: Chien search positions per cycle (16 at enterprise-8ch, 4 at boot-2ch).
- ``M = K + W``: the length of the padded code word that the syndrome unit and the search
  work on (16,768 bits at enterprise-8ch, 16,704 at boot-2ch).

Field and code
--------------

- Field: GF(2^15) with the primitive polynomial ``p(x) = x^15 + x + 1`` (primitive: checked by
  galois's ``Poly.is_primitive`` in the generator of the generator-polynomial table); ``alpha``
  is the class of ``x``. An element is a 15-bit vector, bit ``b`` the coefficient of
  ``alpha^b``. Multiplication is the product of the polynomials reduced by ``x^15 = x + 1``.
- Generator polynomial of strength ``t``: ``g_t(x) = LCM(m_1(x), m_2(x), ..., m_2t(x))``,
  ``m_j`` the minimal polynomial of ``alpha^j``. For ``t <= 8`` the minimal polynomials of
  ``alpha^1, alpha^3, ..., alpha^15`` are distinct and of degree 15 and the even ones repeat
  them, so ``g_t`` is their product and has degree ``15 t``. ``g_t`` divides ``g_T_MAX``.
- The code is the cyclic BCH code of length 32,767 shortened to ``N = K + 15 t`` bits by
  leading zeros (the same code as galois's ``BCH(32767, 32767 - 15 t)`` with a message of ``K``
  bits), correcting up to ``t`` bit errors.
- Systematic encoding: the covered bits form the message polynomial ``u(x)``, the first bit
  (bit 0 of the information part) the coefficient of ``x^(K-1)``. The parity is
  ``r(x) = u(x) x^(15t) mod g_t(x)`` and the code word ``c(x) = u(x) x^(15t) + r(x)``.

Sector layout
-------------

A BCH-enabled code carries ``t > 0`` in its code-table entry (section "Code-table field"). Its
information part grows from 2,080 bytes to ``K_b * Z / 8`` bytes (2,096 for the BCH-enabled
codes at both configurations: 131 block columns of 128 bits, or 524 of 32):

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - 0 .. 2075
     - sector data and metadata, as today
   * - 2076 .. 2079
     - CRC-32 of bytes 0 .. 2,075, as today (it does not cover the BCH parity)
   * - 2080 .. 2080 + ``ceil(15 t / 8)`` - 1
     - BCH parity: information-part bit ``K + i`` holds ``r_(15t-1-i)`` for
       ``i = 0 .. 15 t - 1`` (the parity continues the bit stream in descending degree); the
       bits of the last parity byte above ``15 t`` are zero
   * - then to ``K_b * Z / 8`` - 1
     - zero padding, written as zero, never read by the BCH units
   * - ``K_b * Z / 8`` ..
     - LDPC parity, computed over the whole information part (BCH parity and padding included)

Bit order is that of the Codec page: information-part bit ``n`` is bit ``n mod W`` of slot
word ``n / W``. ``K`` is a multiple of ``W``, so the covered bits are words ``0 .. K/W - 1``
(130 at enterprise-8ch, 260 at boot-2ch) and the parity starts at bit 0 of word ``K / W``; the
units need ``15 T_MAX <= W``, so the parity fits that one word.

The padded code word. The syndrome unit and the Chien search work on the ``M = K + W`` bits of
words ``0 .. K/W``, with the bits of word ``K / W`` at and above ``15 t`` taken as zero:
stream position ``p`` (information-part bit ``p``) is the coefficient of ``x^(M-1-p)``. This is
``c(x) x^z`` with ``z = W - 15 t``, a multiple of ``g_t`` exactly when ``c`` is, so syndromes,
locator and roots are those of the shortened code with every position moved up by ``z``: an
error at stream position ``p`` has the locator ``alpha^(M-1-p)``. Positions with
``M - 1 - p < z`` (the padding of word ``K / W``) and ``M - 1 - p >= M`` are outside the
shortened code.

Code-table field
----------------

Header word 2 of the Code table (Codec page, "Code-table image") carries ``[19:16] bch_t``: 0,
the code has no BCH parity, or 1 .. ``T_MAX``, its strength. The register file keeps the field
of every code in flops (``cfg_bch_t``, ``NUM_CODES`` fields of 4 bits), written by every
accepted CTAB_DATA write of word 2 of the code, and every consumer takes ``t`` from it at the
acceptance of a job, as it takes the header fields from its own copy: the DMA's encoder for a
program's sectors, each decoder's syndrome check and the correction engine for a read's
codewords. A code's ``t`` cannot change under a job: a write of a code in use is refused (Codec
page, "Code-table image"), and the DMA's staging jobs count as users of their code.

A write of word 2 with ``bch_t > T_MAX`` is refused as a write of a code in use is (PSLVERR and
the code-table error bit; the address does not advance) and marks the code's strength invalid;
while it is marked, every write of header word 0 of the code is refused too, so no copy sets
``loaded`` for a code whose strength the configuration cannot correct. An accepted write of
word 2 clears the mark. The copies' own header checks are unchanged: the column-major copies
and the min-sum copy ignore bits ``[19:16]`` of word 2.

The BCH-enabled codes keep each configuration's codeword length and block-column limit: at
enterprise-8ch 144 block columns of 128 bits, 131 information and 13 parity block columns
(2,096 information bytes, rate 0.910 of the LDPC code); at boot-2ch 576 block columns of 32,
524 information and 52 parity block columns. They carry ``bch_t = T_MAX`` (8 at enterprise-8ch,
4 at boot-2ch). The code generator of the resident codes (Codec page, "Resident codes") builds
them from its fixed seed as it builds the resident codes, with the same checks (structure,
girth at least six, full-rank parity part, ``H * c = 0`` on encoded codewords), and writes
``codes_<cfg>_bch.hex`` beside the resident images. They are not resident: a test loads one
into a code index of its choice through the register window. Any code with ``K_b * Z`` equal
to 16,768 bits may carry ``bch_t > 0``; the sector layout below needs those 2,096 bytes.

Units
-----

::

   DMA host-to-slot --(words after the CRC insertion)--> bnf_bch_enc --> parity word
   decoder write-back --(words)--> bnf_bch_syn --> zero, or odd syndromes --> queue
                                          (one per decoder)                      |
          bnf_bch_eng: job ports (round robin) -> job FIFO -> bnf_bch_bm -> bnf_bch_chien
                                                   -> read-modify-write of the slot -> result

All units run on ``clk`` with the active-low asynchronous reset ``rst_n``. Common parameters:
``AXI_DW`` (power of two, ``15 * T_MAX <= AXI_DW``), ``T_MAX`` (2 to 8: the generator-polynomial
table holds ``g_1 .. g_8``, and the BM unit's shifts need two coefficients), ``K_BITS`` (16,640,
a multiple of ``AXI_DW``). Derived: ``T_W = $clog2(T_MAX + 1)`` (``t``),
``WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW)`` (slot word index, as the buffer agent port),
``SYN_W = 15 * T_MAX`` (odd syndromes), ``LOC_W = 15 * (T_MAX + 1)`` (locator). Field elements
of a vector are packed from element 0 upwards, 15 bits each. Parameters are checked at
elaboration.

Handshakes follow the Interfaces page: ``valid`` / ``ready``, payload stable while valid and
not ready, valid never depending on ready. An input named "stream" has no ready: the unit takes
a word in every cycle in which ``valid`` is high.

Encoder (bnf_bch_enc)
~~~~~~~~~~~~~~~~~~~~~

A parallel LFSR that takes one ``W``-bit word per cycle, in line with the DMA's host-to-slot
write stream after the CRC insertion, and never stalls it.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - word stream (in)
     - ``enc_in_valid``, ``enc_in_word[WORD_W-1:0]``, ``enc_in_data[W-1:0]``,
       ``enc_in_t[T_W-1:0]``
     - the words of one sector in order from word 0; word 0 starts a sector and samples
       ``t``; words ``0 .. K/W - 1`` are the message, later words are ignored
   * - parity (out)
     - ``enc_par_valid``, ``enc_par_ready``, ``enc_par_data[W-1:0]``, ``enc_par_t[T_W-1:0]``
     - the parity word (slot word ``K / W``): bits ``0 .. 15 t - 1`` the parity in stream
       order, the rest zero; all zero for ``t = 0``

Structure. Stage E0 registers the stream. Stage E1 holds the remainder
``R = u(x) x^(15 T_MAX) mod g_T_MAX`` of the words so far (``15 T_MAX`` flops): with ``v`` the
word with ``R`` added to its first ``15 T_MAX`` bits, ``R' = v(x) x^(15 T_MAX) mod g_T_MAX``,
one XOR matrix of ``15 T_MAX x W`` whose columns are ``x^(15 T_MAX + k) mod g_T_MAX``
(constant functions of the generator polynomial). After the last message word, stage E2
converts the remainder to strength ``t``: ``r = R x^(-15 (T_MAX - t)) mod g_t``, by
``15 (T_MAX - t)`` steps of "add ``g_t`` if bit 0 is set, shift right", five steps per cycle
(``g_t`` divides ``g_T_MAX``, so the result is ``u x^(15t) mod g_t`` with degree below
``15 t``). Stage E3 orders the bits into the parity word. So a single matrix serves every
``t``.

Latency: the parity is valid ``4 + 3 (T_MAX - t)`` cycles after the cycle of the last message
word (4 at ``t = T_MAX``, 25 at enterprise-8ch ``t = 1``; a sector of ``t = 0`` runs the
conversion with an empty polynomial and gives zero after ``4 + 3 T_MAX``). Throughput: one word per
cycle, every cycle. The parity register must be taken before the next sector's parity is
ready (at least ``K / W`` cycles later); the checker flags an overrun.

Syndrome check (bnf_bch_syn)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per decoder, in line with its write-back stream of hard decisions (``W`` bits per cycle).

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - word stream (in)
     - ``syn_in_valid``, ``syn_in_word[WORD_W-1:0]``, ``syn_in_data[W-1:0]``,
       ``syn_in_t[T_W-1:0]``
     - the information words in order from word 0; word 0 starts and samples ``t``; words
       ``0 .. K/W`` are used (word ``K / W`` masked to its low ``15 t`` bits), later ones
       ignored
   * - result (out)
     - ``syn_res_valid``, ``syn_res_ready``, ``syn_res_nz``, ``syn_res_syn[SYN_W-1:0]``,
       ``syn_res_t[T_W-1:0]``
     - after word ``K / W``: ``nz`` when any of ``S_1 .. S_2t`` is nonzero; ``syn`` the odd
       syndromes ``S_1, S_3, .., S_(2 T_MAX - 1)`` (element ``i`` is ``S_(2i+1)``; only the
       first ``t`` are meaningful); ``nz = 0`` for ``t = 0``

``S_j`` is the padded received word evaluated at ``alpha^j``. Binary BCH has
``S_2j = S_j^2``, so the odd syndromes determine all ``2 t`` and are zero exactly when all
are; the unit computes only those, the BM unit squares. Stages: Y0 input register and mask;
Y1 the word's contribution ``sum_i d_i alpha^(j (W-1-i))`` per odd ``j`` (an XOR matrix of
``15 x W`` each, registered); Y2 the accumulators ``S_j = S_j alpha^(j W) + contribution``
(Horner over words); Y3 the result register with the zero detect. Latency 4 cycles from the
stream's word ``K / W`` to ``syn_res_valid``, so the check costs the read path no cycle when
the syndromes are zero: the result is there 4 cycles after the decoder's last write-back word.
Throughput one word per cycle; the result must be taken before the next codeword's result is
ready (checker).

Berlekamp-Massey (bnf_bch_bm)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Inversionless Berlekamp-Massey for binary BCH: ``t`` iterations, each the two steps of the
general algorithm whose second discrepancy is zero for binary codes.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - job (in)
     - ``bm_in_valid``, ``bm_in_ready``, ``bm_in_syn[SYN_W-1:0]``, ``bm_in_t[T_W-1:0]``,
       ``bm_in_tag[TAG_W-1:0]``
     - odd syndromes as ``syn_res_syn``; ``tag`` passes through
   * - locator (out)
     - ``bm_out_valid``, ``bm_out_ready``, ``bm_out_loc[LOC_W-1:0]``, ``bm_out_deg[3:0]``,
       ``bm_out_fail``, ``bm_out_t``, ``bm_out_tag``
     - ``loc`` the coefficients ``lambda_0 .. lambda_T_MAX``, a nonzero multiple of the error
       locator; ``deg`` its degree; ``fail`` when the register length ``L`` exceeds ``t`` or
       differs from ``deg``

Algorithm (``S_j`` the syndromes, ``S_j = 0`` for ``j <= 0``; ``lambda = b = 1``,
``gamma = 1``, ``k = 0``); for ``r = 0 .. t - 1``:

1. ``delta = sum_(i=0..T_MAX) lambda_i S_(2r+1-i)``;
2. ``lambda <- gamma lambda + delta x b``;
3. if ``delta != 0`` and ``k >= 0``: ``b <- x lambda_old``, ``gamma <- delta``, ``k <- -k``;
   otherwise ``b <- x^2 b``, ``k <- k + 2``.

At the end ``L = t - k / 2``; ``fail = (k < 0) or (deg != L)``. ``lambda`` is a scalar
multiple of the Berlekamp-Massey connection polynomial of ``S_1 .. S_2t`` whenever
``L <= t`` (then that polynomial is unique).

Pipeline: load (one cycle: the even syndromes ``S_(j 2^e) = S_j^(2^e)`` by constant
Frobenius matrices), then per iteration three cycles: D1 the ``T_MAX + 1`` products
``lambda_i S_(2r+1-i)`` (GF multipliers between registers), D2 their sum ``delta``
(registered), U the update (``gamma lambda_i`` and ``delta b_(i-1)`` multiplied and added into
the ``lambda`` registers); then one cycle for the degree and the fail flag. Latency from the
job transfer to ``bm_out_valid``: ``3 t + 3`` cycles (27 at ``t = 8``, 15 at ``t = 4``). One
job at a time; the next is taken when the output has been taken. Multipliers: ``3 (T_MAX + 1)``
GF(2^15) multipliers, each fed and followed by registers.

Chien search (bnf_bch_chien)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Evaluates the locator at ``alpha^(-d)`` for ``d = 0 .. M - 1`` (stream positions
``p = M - 1 - d``, from the end of the parity word towards bit 0), ``P`` positions per cycle.

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - locator (in)
     - ``ch_in_valid``, ``ch_in_ready``, ``ch_in_loc``, ``ch_in_deg``, ``ch_in_fail``,
       ``ch_in_t``, ``ch_in_tag``
     - from ``bnf_bch_bm``
   * - corrections (out)
     - ``ch_cor_valid``, ``ch_cor_ready``, ``ch_cor_word[WORD_W-1:0]``,
       ``ch_cor_mask[W-1:0]``, ``ch_cor_tag``
     - after a successful search, one per slot word holding roots: the word and the bits to
       flip
   * - result (out)
     - ``ch_res_valid``, ``ch_res_ready``, ``ch_res_ok``, ``ch_res_nerr[3:0]``,
       ``ch_res_tag``
     - after the corrections; ``nerr`` the roots found (corrected bits when ``ok``)

Per cycle the term registers hold ``lambda_k alpha^(-k d0)`` (``k = 1 .. T_MAX``, ``d0`` the
cycle's first ``d``); lane ``i`` adds ``lambda_0`` and the terms times ``alpha^(-k i)``
(constant multipliers), and the terms advance by ``alpha^(-k P)``. Stages: H1 the lane sums
(registered), H2 the zero detect with the range check (registered root bits), H3 the root
count and the root list. ``P`` divides ``W``, so each cycle's positions lie in one slot word
and the roots of one cycle form one list entry ``{word, lane group, P root bits}``. The list
holds ``T_MAX`` entries: a locator of degree at most ``T_MAX`` has no more roots.

Failure (``ok = 0``): ``ch_in_fail`` (the search is then skipped), or a number of roots found
at positions of the shortened code that differs from ``deg``; a root outside the shortened
code (the padding of word ``K / W``, or the part of the length-32,767 code removed by
shortening) is not counted, so it makes the numbers differ. On failure no correction is
issued. Search cycles: ``M / P``, 1,048 at enterprise-8ch and 4,176 at boot-2ch; from the
``ch_in`` transfer to the first correction or the result ``M / P + 4`` cycles (H1 to H3 and the
decision).

Correction engine (bnf_bch_eng)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One per configuration, shared by every decoder. Parameters as above and ``NUM_SRC`` (job
ports, one per decoder: ``NUM_BF + 1``), ``SLOT_W``, ``CTX_W``, ``Q_DEPTH`` (job FIFO, 4).

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - jobs (in, ``NUM_SRC`` ports, flattened)
     - ``bc_job_valid[NUM_SRC-1:0]``, ``bc_job_ready[NUM_SRC-1:0]``, ``bc_job_syn``,
       ``bc_job_t``, ``bc_job_slot``, ``bc_job_ctx``
     - a codeword whose syndrome check was nonzero
   * - slot read-modify-write (buffer agent ``bc``)
     - ``bc_rreq_valid``, ``bc_rreq_ready``, ``bc_rreq_slot``, ``bc_rreq_word``,
       ``bc_rreq_len``; ``bc_rdat_valid``, ``bc_rdat_ready``, ``bc_rdat_data``,
       ``bc_rdat_last``; ``bc_wr_valid``, ``bc_wr_ready``, ``bc_wr_slot``, ``bc_wr_word``,
       ``bc_wr_data``
     - the buffer agent port of the Interfaces page without allocate and free: per correction a
       one-word read (``len = 0``), then the write of that word with the mask XORed in
   * - result (out)
     - ``bc_res_valid``, ``bc_res_ready``, ``bc_res_ok``, ``bc_res_nerr[3:0]``,
       ``bc_res_slot``, ``bc_res_ctx``, ``bc_res_src``
     - after the last correction write has been accepted

Job ports go through a round-robin arbiter into a ``bnf_fifo_sync`` of ``Q_DEPTH`` jobs; a
port's ``ready`` is the FIFO's room when the arbiter grants it. The BM unit takes the next job
while the Chien search works on the previous one. The read-modify-writes of one job run one at
a time (read, then write; at most ``T_MAX`` per job, one per slot word with roots). The search
offers its result after its last correction has been taken, and the engine passes the result
on only once that correction's write has been accepted, so the search takes the next job after
the previous job's corrections are written. A later read of the slot by another agent (the DMA)
sees the corrected data once the buffer orders the engine's writes before it (the buffer's
barrier, to be extended to this agent).

Throughput: about ``M / P + 5`` cycles per job while the queue holds jobs (the BM of the next job
overlaps the search), plus the corrections' read-modify-writes: at enterprise-8ch about 1,100
cycles (2.2 us at 500 MHz, some 450,000 jobs per second) against at most 1.4 million codewords
per second from eight channels (one per 360 cycles); at boot-2ch about 4,200 cycles against one
codeword per 1,440 cycles from two channels. The engine therefore keeps up when at most about
one codeword in three needs it; it serves the error floor (codewords that the LDPC decoders
left with residual errors), not every codeword. Its queue back-pressures the syndrome checks
when it is full, and the decoders' results then wait.

Write path
----------

The encoder sits in the DMA's host-to-slot half (the DMA page, "Host to slot") as the module
``bnf_dma_h2s_bch``, beside the write stage and apart from the rest of the staging logic:

::

   write stage (CRC merged) --dh_wr--> buffer
        |  (every word written, with its slot word index and the record's t)
        +--> bnf_bch_enc --> parity register --> parity write (word K/W, then the padding
                                                  words up to K_b Z / W - 1) --dh_wr--> buffer
                                                                |
                             last write of the sector --> encoder job FIFO --> enc_job

- The encoder sees every word that the write stage writes (``dh_wr`` handshake), with the
  strength ``t`` of its record's code (taken from ``cfg_bch_t`` when the record is filled). It
  takes one word per cycle and never stalls the write stage.
- For ``t = 0`` nothing changes: the write of the last information word (word ``K / W - 1``,
  the CRC word) pushes the sector's LDPC encoder job.
- For ``t > 0`` the write of the last information word records the sector (slot, record,
  sector index) instead; when the parity word is ready (4 + 3 (``T_MAX - t``) cycles later)
  the parity write stage writes it to word ``K / W`` and then writes zero to the padding
  words up to ``K_b Z / W - 1`` (none at enterprise-8ch, word 261 at boot-2ch); the last of
  these writes pushes the encoder job (it waits for room in the job FIFO, as the CRC word
  does for ``t = 0``). The LDPC encoder therefore reads all ``K_b Z / W`` information words,
  parity and padding included, after the buffer's barrier has ordered their writes.
- The parity writes take the buffer port before the write stage: one or two cycles per sector
  in which the write stage waits (131 or 262 writes per sector instead of 130 or 260), 0.8% of
  the write bandwidth. The next sector's parity comes at least ``K / W`` cycles later, so the
  parity register is always free in time.
- Errors and abort: a record that fails between its CRC word and its parity writes still
  writes them (its slots are its own until they are freed); the record counts as drained only
  when no parity write of it is pending. The parity write's encoder job is dropped from the FIFO
  like any other job of a failed record.

Read path
---------

In RTL as ``bnf_bch_rd`` (in ``bnf_top`` between the decoders and the recovery controller): one
``bnf_bch_join`` per decoder and the ``bnf_bch_eng``.

::

   bf[b] job acceptance, read data, writes --> bnf_bch_join (ingest and write-back bnf_bch_syn)
   bf[b] result (bfd_res) --------------------> J1 --> bf_res (+bch) --> recovery controller
                                                  \--> correction job --> bnf_bch_eng port b
   ms job acceptance, writes -----------------> bnf_bch_join (write-back bnf_bch_syn)
   ms result (msd_res, lim) ------------------> J1 --> ms_res (+bch) --> recovery controller
                                                  \--> correction job --> bnf_bch_eng port NUM_BF
   bnf_bch_eng --> buffer agent bc (single-word read-modify-write) ; bc_res --> recovery controller

- Syndrome check per decoder. Each bit-flip decoder has two ``bnf_bch_syn`` units: one on its
  ingest stream (the slot's words 0 .. ``K / W`` as the buffer returns them) and one on its
  write-back stream; the min-sum decoder has one on its write-back stream. A bit-flip job that
  flipped no bit writes nothing back (the slot holds the read), so its result takes the ingest
  unit's syndromes; a job with flips takes the write-back unit's. The syndrome result is ready
  4 cycles after the last word, before the decoder's result handshake (which follows its last
  write-back); a result stage per decoder (``bnf_bch_join``) pairs each decoder result with its
  syndrome result and passes both on, so the check costs the read path no wait while the
  syndromes are already there (the stage itself adds two register cycles, below).
- Stop at the iteration limit. The min-sum decoder writes the hard decisions of the information
  part to ``wb_slot`` also when it stops at its iteration limit (result ``ok = 0``, ``lim = 1``):
  no later tier reads that slot (hard min-sum is followed by a re-read into a new slot, soft
  min-sum by the end of the ladder). A bit-flip decoder that stops at its limit writes nothing:
  its slot must keep the raw read for the hard min-sum tier, which decodes the same read again
  and is the stronger decoder.
- Correction engine. One ``bnf_bch_eng`` per configuration with job ports from the result stages
  (``NUM_BF + 1``); a job carries the odd syndromes, ``t``, the slot (the one that holds the
  decoder's output: the read slot after a bit-flip decode, ``wb_slot`` after a min-sum decode)
  and the context. Its buffer agent port ``bc`` reads and writes single words; the buffer orders
  its writes before a later read by the DMA (its barrier covers the write requester ``bc`` like
  every other: the Buffer manager page). The engine's queue (4 jobs) back-pressures the result
  stages when full.

Result stage (bnf_bch_join). Parameters: ``AXI_DW``, ``T_MAX``, ``K_BITS``, ``WORD_W``,
``SLOT_W``, ``CTX_W``, ``ING`` (1: an ingest check, the bit-flip decoders), ``PAY_W`` (result
fields passed through: iterations and flips, or iterations), ``NENT`` (job entries, 4).

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - job (observed)
     - ``jb_fire``, ``jb_ctx``, ``jb_slot``, ``jb_t``
     - the decoder's job acceptance; ``t`` is ``cfg_bch_t`` of the job's code at that cycle
   * - streams (observed, no ready)
     - ``ig_valid``, ``ig_data``; ``wb_valid``, ``wb_slot``, ``wb_word``, ``wb_data``
     - the decoder's read data transfers (counted from word 0 at the job's acceptance) and
       its write transfers (by word index)
   * - decoder result (in)
     - ``dr_valid``, ``dr_ready``, ``dr_ctx``, ``dr_ok``, ``dr_abort``, ``dr_lim``, ``dr_wb``,
       ``dr_pay``
     - ``lim``: a min-sum stop at the limit; ``wb``: the result's data was written back
       (bit-flip: ``flips != 0``; min-sum: always)
   * - result (out)
     - ``jr_valid``, ``jr_ready``, ``jr_ctx``, ``jr_ok``, ``jr_abort``, ``jr_bch``, ``jr_pay``
     - the decoder's result; ``bch``: its syndromes were checked and are nonzero, a correction
       job follows
   * - correction job (out)
     - ``bj_valid``, ``bj_ready``, ``bj_syn``, ``bj_t``, ``bj_slot``, ``bj_ctx``
     - to the engine's job port, after ``jr`` has been taken
   * - event
     - ``ev_nz``
     - pulse with the transfer of a result with ``bch`` set (BCH_SYN_NZ)

- Entries. A job acceptance opens an entry (``ctx``, ``slot``, ``t``) in the first free of
  ``NENT``; it closes when its result leaves the stage, or, with ``bch`` set, when its correction
  job has been taken. A bit-flip decoder holds at most two jobs and its credits in the
  recovery controller return when the controller takes the stage's result, so at most three
  entries are open (two jobs in the decoder, one in J1 waiting for the engine's queue); the
  min-sum decoder's two contexts, its result register and J1 need four (the checker flags a
  job that finds no free entry).
  Each entry keeps one syndrome set: the ingest check writes it when the ingest reaches word
  ``K / W`` (the ingest belongs to the job accepted last, since a bit-flip decoder takes a job
  only while no ingest runs), the write-back check replaces it (the entry of the written slot,
  looked up at word 0; two jobs of a decoder never share a slot). A syndrome result lands only
  in the entry and generation that its stream's word ``K / W`` was for, so a result of an
  ingest cut by an abort never reaches a later job.
- J1. A decoder result is taken while J1 is empty and looks up its entry by ``ctx``. It is
  checked when ``BCH_CTRL.en`` is set, ``t > 0``, it is not aborted and ``ok`` or ``lim`` is
  set; a checked result waits in J1 until its entry holds the syndromes it needs (the write-back
  ones when ``wb``, else the ingest ones), an unchecked one leaves at once. ``jr_bch`` is the
  entry's nonzero flag for a checked result. With ``jr_bch`` set the correction job is offered
  after the result has been taken, so the recovery controller always sees the result before
  the engine can answer; J1 and the entry are released with the job's transfer (else with the
  result's). The next result of that decoder waits while J1 is occupied, so a full engine queue
  holds the decoder's results.
- Output register. Once J1 holds what its result needs, the result (with ``bch``) is loaded
  into the stage's result register, so the recovery controller's event selection sees flops
  only.
- Latency: the result is presented two cycles after the decoder's transfer (J1, the result
  register) when its syndromes are there; the syndrome result is 4 cycles after the stream's
  word ``K / W``. The bit-flip ingest
  reads the parity words after word ``K / W``, so its syndromes are there before the decoder's
  result; the write-back of either decoder ends with word ``K_b Z / W - 1`` (word ``K / W`` for
  the BCH-enabled codes), and the decoder's result follows its last write-back word by about
  two cycles, so a checked result after a write-back waits about two more cycles (not measured
  at the top level).
- ``bnf_bch_rd`` wires ``NUM_BF`` result stages with ingest checks and one without, the engine
  (``NUM_SRC = NUM_BF + 1``, ``Q_DEPTH = 4``, ``bc_res_ms`` = the job came from port
  ``NUM_BF``), and the counter events (``ev_corr``, ``ev_fail``, ``ev_nerr`` from the engine's
  result transfer) and the queue count for BCH_STATUS.

Recovery with BCH
-----------------

In RTL (the Recovery controller page, "Outer BCH step"). Every LDPC result passes the syndrome check
before the CRC check, which the DMA does as it writes the sector to the host. With ``BCH_CTRL.en``
set and ``t > 0``:

.. list-table::
   :header-rows: 1

   * - decoder result
     - syndromes
     - action
   * - success (bit-flip or min-sum)
     - all zero
     - as today: the DMA's transfer and CRC check
   * - success
     - nonzero
     - correction engine job; engine success: the DMA's transfer and CRC check, with the
       "corrected by BCH" flag in the context; engine failure: as the decoder's failure
   * - min-sum stop at the iteration limit
     - nonzero
     - correction engine job; engine success: as a success with the flag; engine failure: as
       the decoder's failure (next tier exactly as today)
   * - min-sum stop at the iteration limit
     - all zero
     - as the decoder's failure (the hard decisions are a codeword of the BCH code that the
       LDPC code rejects; nothing to correct)
   * - bit-flip stop at the iteration limit
     - (not checked)
     - as today: hard min-sum on the same read

A CRC mismatch after an engine success reports UNCORR, as a CRC mismatch after an LDPC success
does today ("Interfaces", completion word 1 ``[15]``): a zero syndrome with a CRC mismatch after
BCH stays uncorrectable, never good. An engine success on a miscorrection therefore never
returns good data unless the CRC-32 also matches. The decode history of the codeword gains the
flag "corrected by BCH" (completion word 1 ``[13]``, the OR over the command's codewords; error
log record bit ``[87]``); the tier in the history is the decoder's tier. With ``BCH_CTRL.en``
clear every result is taken as today (a BCH-enabled code then only costs its parity).

Registers
---------

Block 0x0680 .. 0x06BF (the Registers page, "Blocks of the next release's units"). In RTL:
BCH_STATUS in ``bnf_regs_codec``, the others in ``bnf_regs_bch``; the other offsets of the block
answer with ``pslverr`` as unmapped.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x680
     - BCH_CTRL
     - RW
     - ``[0]`` ``bch_en`` (1): run the correction engine on nonzero syndromes
   * - 0x684
     - BCH_STATUS
     - RO
     - ``[3:0]`` ``T_MAX`` of the configuration; ``[11:8]`` codes whose strength write was
       refused and not yet replaced by a valid one (section "Code-table field"); ``[18:16]``
       jobs in the engine's queue
   * - 0x688
     - BCH_SYN_NZ
     - RO
     - decoder results with nonzero syndromes (counter, wraps): checked results, so only
       while ``bch_en`` is set
   * - 0x68C
     - BCH_CORR
     - RO
     - engine jobs that succeeded (codewords corrected by BCH, before the CRC check)
   * - 0x690
     - BCH_FAIL
     - RO
     - engine jobs that failed
   * - 0x694
     - BCH_BITS
     - RO
     - bits corrected by the engine (sum of ``nerr`` of the successful jobs)

PERF_CTRL's clear clears the four counters. Every syndrome check and engine job that ran
counts, an aborted read's included.

Verification
------------

Unit testbench ``dv/unit/bch`` (tests ``bch-<cfg>-<test>-<seed>`` in ``make test``), built per
configuration with ``AXI_DW``, ``T_MAX`` and ``P`` of that configuration; bound checkers
``dv/checkers/bnf_bch_*_chk.sv``. Every unit is part of ``bnf_top`` (``rtl/bnf.f``: the encoder in
the DMA, the others in ``bnf_bch_rd``) and is linted and elaborated with it by ``make lint`` and
``make elab``; ``make lint-bch`` (Verilator ``-Wall`` per unit, slang with the checkers) and ``make
elab-bch`` (the elaboration checks of ``make elab`` on each unit alone) remain as targets run by
hand. The result stage ``bnf_bch_join`` and ``bnf_bch_rd`` have no unit test of their own;
``bnf_bch_join_chk`` checks in every top-level run that a job always finds an entry, a result always
its entry, no two entries share a context or a slot, the result and job handshakes, and that a
correction job follows its result. Expected values come from galois: the generator
``dv/unit/bch/gen_bch_vectors.py`` encodes random messages with galois's ``BCH`` on the same
shortened code, adds errors, decodes with galois's ``BCH.decode``, computes the syndromes by
evaluating the received polynomial in galois's field and the connection polynomial with galois's
``berlekamp_massey``, and writes ``dv/tests/cases/bch_vectors_<cfg>.txt``. The testbench checks the
encoder's parity word, the syndrome result, the locator (normalized to ``lambda_0 = 1``) and the
failure flag, the corrected bits in the slot and the result. The vectors cover ``t`` from 1 to
``T_MAX`` (and 0), 0 to ``t`` errors (must correct), ``t + 1`` to ``t + 4`` errors (must fail, or
decode to another codeword exactly as galois does: a miscorrection, counted and reported, which the
CRC catches at the top level), errors on the first and last covered bit and the first and last
parity bit, random bits in the padding (ignored), and engine-only vectors whose syndromes hold one
error outside the shortened code (in the padding of the parity word, or in the part removed by
shortening) besides the slot's errors, which the search must reject (galois's connection polynomial
then has a root there, so the roots inside the code are one fewer than its degree). Tests:
``bch_units`` (every vector through the encoder, the syndrome unit and the engine, one at a time,
with random gaps and buffer latency), ``bch_b2b`` (back-to-back sectors on the streams and jobs from
every job port at once against a slow buffer), ``bch_reset`` (reset in the middle of streams and
jobs, then every vector again). The figures of section "Measured" come from their ``MEASURE`` lines.

Reference model. ``dv/model/bnf_bch_model.cpp`` (with DPI-C functions in
``dv/model/bnf_bch_dpi.cpp`` on the codec model's bit workspaces, imported by the package
``bnf_bch_model_pkg``) computes this page from its
sections "Field and code" and "Sector layout", written without the RTL: the field, ``g_t`` as
the LCM of the minimal polynomials, the systematic parity in the page's bit order, the
syndromes ``S_1 .. S_2t`` of the padded code word, the Berlekamp-Massey connection polynomial
(the general algorithm with inversions; the page defines its result, not the inversionless
form), the failure rules of section "Berlekamp-Massey" (``L > t``, ``deg != L``), the Chien
search over the positions of the shortened code and the decision of section "Chien search"
(success when the roots inside the code are as many as the degree). ``decode`` gives the
status (clean, corrected, failed), the syndromes, the locator, ``L``, the degree, the roots and
the corrected positions. Its tests, in ``make test``:

- ``bch_model_vectors``: every field of ``dv/tests/cases/bch_vectors_<cfg>.txt`` at both
  configurations (parity word and zero padding, odd syndromes of the read with its padding
  noise, ``nz``, locator, BM failure, degree, decision, corrected positions, miscorrection, and
  for the engine-only vectors that their syndromes are those of one more error outside the
  code); and the page's inversionless algorithm, as written in section "Berlekamp-Massey",
  against the model's on the vectors and on 240,000 random syndrome sets: the same failure flag
  every time, and the same locator up to a scalar when it does not fail. On the way its
  ``lambda`` exceeds degree ``T_MAX`` only in jobs that fail.
- ``bch_model_xcheck``: the model through its DPI-C functions against galois, for every ``t``
  from 1 to 8 at enterprise-8ch and 1 to 4 at boot-2ch: field products, ``g_t`` against
  galois's ``BCH`` generator polynomial, the parity against ``u(x) x^(15t) mod g_t`` in
  galois's polynomials, syndromes, ``L``, degree and connection polynomial against
  ``galois.berlekamp_massey``, the decision and positions against the page's rule on the roots
  that galois finds, against the injected errors (0 to ``t``) and against galois's
  ``BCH.decode`` (``t + 1`` errors), and engine jobs with one error outside the code (must
  fail). About a minute and a half on a loaded machine, most of it galois.

Neither test set reaches the rule ``deg != L`` with ``L <= t`` (no vector, and none of 160,000
random syndrome sets in a separate run): for syndromes of a binary word it seems never to
decide alone. No vector makes the BM unit fail (``bmfail`` is 0 in every vector); the random
sets of ``bch_model_vectors`` do. The top-level reference model (``bnf_tlm_model``) calls
``bnf_m_bch_encode`` for the programs of a BCH-enabled code, so the page image it predicts holds
the BCH parity of this page's layout.

Top-level prediction of the read path (``dv/model/bnf_tlm_bch.sv``, called by the top-level
model's ladder). With ``BCH_CTRL.en`` set and ``t > 0`` every decoder result that the table of
section "Recovery with BCH" checks (a bit-flip or min-sum success, a min-sum stop at its
iteration limit, whose hard decisions the model's min-sum decoder gives as the RTL writes them
back) goes through ``bnf_bch_model``'s decode of its bits ``0 .. K + 15 t - 1``: zero syndromes
take the result as the table says, an engine success corrects the model's copy of the slot and
makes the result a success with the "corrected by BCH" flag (then the CRC-32 decides), an
engine failure makes it the decoder's failure and the ladder goes on. After a bit-flip success
whose engine job fails the model's hard min-sum tier decodes the bit-flip decoder's information
part over the raw read's parity (section "Read path": the bit-flip decoder writes back only the
information part, the slot is not restored). It predicts completion word 1 ``[13]`` (compared
for reads of BCH-enabled codes), error-log bit ``[87]``, and the counters of section "Registers",
counted only while ``BCH_CTRL.en`` is set (this page does not say whether the syndrome checks
count ``BCH_SYN_NZ`` while the engine is disabled; the tests do not compare it then). With
``BCH_CTRL.en`` clear the prediction is the LDPC ladder alone. It also records, per codeword,
the residual errors that each checked result leaves in bits ``0 .. K + 15 t - 1`` against the
programmed codeword. The cycle timing of the units is not modelled.

Top-level tests (``make test-top-<test>-<cfg>``, both configurations):

- ``bch_floor``: pages of the BCH-enabled code read with exactly N bit errors per codeword
  (the same at every read offset), bit-flip limit 2 passes, min-sum limit 3 iterations, no retry
  step; two phases (N = 48 and 60), each reading every page with ``BCH_CTRL.en`` clear and then
  set. With BCH on, every codeword for which a checked decoder result left 1 to ``t`` residual
  errors must complete good with its programmed data, and at least a quarter of the codewords
  must be such; ``MEASURE`` lines give the uncorrectable codewords with BCH off and on and the
  codewords left with 1 to ``t`` residual errors. Register checks: ``BCH_CTRL``'s reset value
  and read-back, the engine counters unchanged with BCH off, PERF_CTRL's clear, the counters
  against the model after the BCH-on reads.
- ``bch_miscorrect``: crafted LDPC codewords of the BCH-enabled code added to the cells of four
  codewords of a page read without read errors: a BCH codeword plus ``t`` flipped bits (the
  engine miscorrects by construction, the CRC-32 catches it), a BCH codeword (zero syndromes,
  CRC mismatch), a BCH codeword plus ``t + 2`` flipped bits, random bits without BCH parity; each
  must complete UNCORR, never good, with the CRC and BCH flags in completion word 1 and the error
  log as the model predicts, and the counters as the model's.

Figures of the model's probes in ``make test-top-bch_floor-<cfg>`` (two pages, 16 codewords,
bit-flip limit 2, min-sum limit 3; uncorrectable with BCH off, with BCH on, left with 1 to
``t`` residual errors), 20 December 2026: enterprise-8ch at 40, 48, 56, 64 errors per codeword
14/11/3, 15/3/12, 16/3/13, 16/11/5; boot-2ch 7/6/1, 14/6/8, 16/4/12, 16/11/5. Both tests fail
on the RTL without the read path (section "Not implemented"); the test plan's Status section
gives what came back.

Measured
--------

``make test-bch`` (both configurations, every test of section "Verification" on its seeds; the
RTL of this page, 19 December 2026): every run passes. The ``MEASURE`` lines:

.. list-table::
   :header-rows: 1

   * - figure
     - enterprise-8ch (``W = 128``, ``T_MAX = 8``, ``P = 16``)
     - boot-2ch (``W = 64``, ``T_MAX = 4``, ``P = 4``)
   * - encoder: stream words per sector, one per cycle
     - 130 (never stalls; 16 B per cycle against the DMA's 6.4 B)
     - 260
   * - encoder: parity after the last message word
     - 4 cycles at ``t = 8`` .. 28 at ``t = 0``
     - 4 at ``t = 4`` .. 16 at ``t = 0``
   * - syndrome check: words per codeword, one per cycle
     - 131 (the decoder's write-back rate)
     - 261 used of 262
   * - syndrome check: result after word ``K / W``
     - 4 cycles
     - 4 cycles
   * - BM: locator after the job transfer
     - ``3 t + 3``: 6 at ``t = 1`` .. 27 at ``t = 8``
     - 6 at ``t = 1`` .. 15 at ``t = 4``
   * - Chien search: locator transfer to the first correction or the result
     - 1,052 cycles (1,048 search cycles)
     - 4,180 (4,176)
   * - engine: job presented to result, corrections included (test ``bch_units``, buffer
       latency 1 to 4 with 20% stalls)
     - at most 1,140 cycles
     - at most 4,224 cycles
   * - engine jobs of test ``bch_units``: all, failed (as galois and the roots of galois's
       connection polynomial say), miscorrected (as galois)
     - 51, 20, 2
     - 43, 19, 3

Size and depth, from a Yosys run outside the flow (``synth -flatten``, then ``abc`` to
two-input gates, enterprise-8ch parameters; generic gates, not ASAP7 cells, not timed):
``bnf_bch_enc`` 5,999 cells with 549 flops, longest path between flops 14 gates (the five steps
of the conversion stage); ``bnf_bch_syn`` 4,820 cells with 517 flops, 11 gates;
``bnf_bch_eng`` (queue, BM, search, read-modify-write) 20,307 cells with 2,483 flops, 19 gates
(the BM's degree and fail decision: the nonzero detect of the coefficients, the priority, the
length sum and its compare). A 2 ns stage on ASAP7 at the slow corner holds about one 32-bit
addition, so these depths are expected to meet 500 MHz; ``bnf_bch_rd``, which holds the joins
and the engine, meets setup before placement in both configurations (``make synth``; Integration
page).

Write path (``make test-top-bch_write-<cfg>``, the RTL of this page, 20 December 2026): passes
at both configurations; every programmed page of the BCH-enabled code matches the reference
model's image bit for bit (BCH parity from ``bnf_bch_model``), so the parity word the DMA writes
is the model's, and the sectors read back equal what was programmed. The encoder adds one parity
write per sector at enterprise-8ch (131 writes instead of 130) and two at boot-2ch (262 instead
of 260).

Read path (``make test-top-bch_read_smoke-<cfg>``, the RTL of this page, 20 December 2026):
passes at both configurations. With 8 errors per codeword every checked result has zero
syndromes (all counters 0); with 600 errors per codeword at the default offset every codeword of
the page (8) reaches the engine after the min-sum stop at the limit and fails there (BCH_SYN_NZ
8, BCH_FAIL 8, BCH_CORR 0, BCH_BITS 0), and the next tier is the one the reference model
predicts. The result stages add two cycles to each decoder result: ``make
test-top-read_latency-enterprise`` prints ``MEASURE read_latency_core_cycles 356 target <= 1000``
(351 on the tree before the read path, the Test plan page). ``bch_write``, ``program_read`` and
``recovery_tiers`` pass at both configurations on this RTL. No test has run an engine success at
the top level (section "Not implemented").

Faults inserted by hand into a copy of the RTL, each run against test ``bch_units`` (or
``bch_b2b``) at boot-2ch: the parity bits in reversed order, the syndrome mask one bit too
wide, the BM branch condition changed, the correction mask shifted by one bit, the search's
range mask removed, the conversion stage's ``t`` taken from the stream's current sector: each
fails the test. The search's success test without the BM fail flag passes: it is equivalent
(a failed locator goes to the result without a search, so the decision never sees the flag
set). Not in ``make mutants``.

The miscorrections are vectors with more than ``t`` errors that galois's decoder, and the
engine with it, decodes to another codeword (at ``t = 1`` two errors decode to a third
position about half the time); the CRC check catches them at the top level once the recovery
tier exists. The engine never reports success with a root count that differs from the
locator's degree (checker of ``bnf_bch_chien``). The units are synthesized and timed with the
units of ``bnf_top`` that hold them (``bnf_bch_rd``, the DMA's encoder in ``bnf_dma``).

Not implemented
---------------

The read path, the recovery step and the registers are in RTL, and the reference model
predicts the BCH step (section "Verification"); what is not done:

- The latency of the result stage and the engine at the top level is not measured; no layout
  of ``bnf_bch_rd`` has been made.
- A bit-flip success whose syndromes are nonzero and whose engine job fails goes to hard
  min-sum on the slot as the bit-flip decoder wrote it back (its information part over the raw
  read's parity; section "Recovery with BCH": as the decoder's failure), not on the raw read;
  the reference model predicts the same.
