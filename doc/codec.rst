LDPC codec: formats and algorithms
==================================

This page fixes everything that the codec RTL, the code-table generator and the reference model
must agree on bit for bit: bit order, sector and codeword layout, code structure, code-table
image, the randomizer, the encoder, the bit-flip rule, the offset min-sum rule, the soft-read
mapping and the ports of the codec units. The unit pages (Code-table copy, LDPC encoder,
Bit-flip decoder, Layered min-sum decoder, Soft-read combiner) describe how the RTL implements
it. The outer BCH code of the next release (its field, code, the BCH-enabled sector layout,
its units, the write path, the read path and its recovery step) is on the Outer BCH code page;
the code-table field ``bch_t`` and the BCH-enabled codes are summarized below.

The codes follow the references: quasi-cyclic codes built from circulant permutation matrices
("Design of an Area-Efficient High-Throughput Shift-Based LDPC Decoder", section 3), encoding
through an approximately lower-triangular parity part ("Design of the Low-Density Parity-Check
CODEC for Non-Volatile Memories", section 3.1), layered belief propagation on integer log-domain
messages (same thesis, sections 3.2.3 and 3.2.4) with the compact check-message memory of its
section 4.5.3, and two codewords fed alternately (the journal paper, section 4).

Notation
--------

- ``Z``: circulant size, a power of two, ``2**z_log2``.
- ``M_b``: block rows; ``N_b``: block columns; ``K_b = N_b - M_b``: information block columns.
- ``W``: buffer word width in bits, equal to the AXI data width (128 at enterprise-8ch, 64 at
  boot-2ch).
- ``rot(v, s)``: for a ``Z``-bit vector ``v``, ``rot(v, s)[r] = v[(r + s) mod Z]``. Its inverse
  is ``rot(v, (Z - s) mod Z)``.

Bit order and layout
--------------------

Codeword bit ``n`` (``0 <= n < N_b * Z``) is bit ``k = n mod Z`` of block column ``j = n / Z``.
In a codeword buffer slot, bit ``n`` is bit ``n mod W`` of word ``n / W`` (``W`` and ``Z`` are
powers of two, so these are shifts and masks). At enterprise-8ch (``W = Z = 128``) word ``j`` is
block column ``j``; at boot-2ch (``W = 64``, ``Z = 32``) word ``j`` holds block column ``2j`` in
bits 31:0 and ``2j + 1`` in bits 63:32.

Bytes: byte ``b`` of a sector or codeword is bits ``8b`` (least significant) to ``8b + 7``. On
AXI, byte ``b`` of a word sits on byte lane ``b mod (W/8)``: the layout is little-endian, as AXI
is.

Sector and codeword
-------------------

Every resident code carries the same information part of 2,080 bytes = 16,640 bits, which is
``K_b = 130`` block columns at ``Z = 128`` and ``K_b = 520`` at ``Z = 32``:

.. list-table::
   :header-rows: 1

   * - bytes
     - content
   * - 0 .. 2047
     - sector data
   * - 2048 .. 2075
     - metadata (28 bytes)
   * - 2076 .. 2079
     - CRC-32 of bytes 0 .. 2075, computed as zlib's ``crc32`` does (reflected polynomial
       0xEDB88320, initial value 0xFFFFFFFF, final inversion), least significant byte first
       (byte 2076 holds ``crc[7:0]``)
   * - 2080 ..
     - parity: block columns ``K_b .. N_b - 1``

A BCH-enabled code (``bch_t > 0``, section "Code-table image") has an information part of 2,096
bytes (``K_b = 131`` at ``Z = 128``, 524 at ``Z = 32``): bytes 0 .. 2079 as above, then the BCH
parity of bytes 0 .. 2079 (``15 bch_t`` bits, padded with zero to whole bytes) and zero padding
to byte 2095, then the LDPC parity over all 2,096 bytes (the Outer BCH code page, "Sector
layout"). The CRC-32 does not cover the BCH parity.

The codeword has ``N_b * Z / 8`` bytes: 2,304 for the rate-0.903 codes. On the host side a sector
is 2,048 bytes of data plus a 32-byte metadata record: record bytes 0 .. 27 are the metadata,
bytes 28 .. 31 the CRC-32 (written to the host on reads; ignored on programs, where the DMA
computes it).

Page layout: a page holds ``CW_PER_PAGE`` codewords (register, 1 to 8) of one code; codeword
``c`` starts at byte (column) address ``c * CW_BYTES``, where ``CW_BYTES = N_b << (z_log2 - 3)``,
formed by shift-and-add, never by a multiplier on a signal. The NAND page data area of the die
model is 18,432 bytes.

Code structure
--------------

The parity-check matrix ``H`` is an ``M_b x N_b`` array of ``Z x Z`` blocks, each zero or a
circulant permutation. A circulant ``(i, j, s)`` (block row ``i``, block column ``j``, shift
``0 <= s < Z``) means: check ``r`` of block row ``i`` involves bit ``(r + s) mod Z`` of block
column ``j``. Block row ``i``'s contribution to the syndrome from column vector ``c_j`` is
therefore ``rot(c_j, s)``, and the syndrome of block row ``i`` is the XOR of ``rot(c_j, s)`` over
its circulants.

- Information columns ``0 .. K_b - 1``: at most 4 circulants each, in distinct block rows
  (the resident codes use 4 wherever the 64-edge layer limit allows; enterprise-8ch code 3 has
  25 information columns of weight 3, so that each of its 8 layers has exactly 64 edges).
- Parity part, approximately lower-triangular in the dual-diagonal form with a gap of one block
  row. With ``R_MID = M_b / 2`` (integer division, ``M_b >= 4``):

  - column ``K_b`` (parity block ``p_0``): circulants ``(0, K_b, 1)``, ``(R_MID, K_b, 0)``,
    ``(M_b - 1, K_b, 1)``;
  - column ``K_b + t`` for ``t = 1 .. M_b - 1`` (parity block ``p_t``): circulants
    ``(t - 1, K_b + t, 0)`` and ``(t, K_b + t, 0)``.

- Every code has girth at least six: no two block columns share two block rows ``a``, ``b`` with
  ``s(a, j1) - s(a, j2) + s(b, j2) - s(b, j1) = 0 mod Z``.

The circulant weights and the girth are the generator's to keep (it checks them). Which codes the
block takes is one rule, the code-table rule, decided by the register file when header word 0 is
written, with the words 1 and 2 last written before it (section "Code-table image"); a code is
loaded only when:

- ``z_log2 <= log2(Z_MAX)``, ``4 <= M_b <= BR_MAX``, ``M_b < N_b <= BC_MAX`` and
  ``k_b = N_b - M_b``;
- ``M_b`` and ``N_b`` are multiples of ``W / Z``, so that the information part, the parity part
  and the codeword fill whole buffer words (the units' word counts and the channel sequencer's
  ``CW_BYTES`` assume it): at boot-2ch (``W / Z = 2``) both are even;
- ``K_b * Z`` is the information part of section "Sector and codeword": 16,640 bits, or 16,768
  with ``bch_t > 0`` (so ``Z = 128`` at enterprise-8ch and ``Z = 32`` at boot-2ch);
- ``4 * CPC < n_row <= CTAB_ROW_MAX`` and ``n_row`` is a multiple of ``CPC`` (the min-sum
  decoder's node pipeline needs more than ``4 * CPC`` entries per iteration, in whole groups of
  ``CPC``);
- no layer of the row-major entries names a block column twice, or one at or above ``BC_MAX``
  (the min-sum copy's check: the Layered min-sum decoder page, "Code-table checks").

A code that fails is not loaded: ``CTAB_STATUS`` shows it rejected and not loaded (the Registers
page), its reads and programs complete INVALID and reach no die and no unit, and the copies
receive the header word with ``n_b = 0``, so every copy holds the code as never loaded. The rule
is written once (``rtl/include/bnf_ctab_rule.vh``): the register file evaluates all of it, the
column-major copies its block-structure part and the min-sum copy its ``n_row`` part. A
``bch_t`` above ``T_MAX`` does not reach the rule: the register file refuses that word 2, and
header word 0 of the code until a word 2 within ``T_MAX`` is written (PSLVERR; the Outer BCH code
page, "Code-table field"), so such a code is not loaded either.

Encoding (the thesis, section 3.1): with ``u_j`` the information block columns,

1. ``lambda_i = XOR over the information circulants (i, j, s) of rot(u_j, s)``, for every block
   row ``i``;
2. ``p_0 = XOR of all lambda_i`` (the two shift-1 circulants of ``p_0`` cancel in the sum of all
   rows, and every bidiagonal block appears twice);
3. ``p_1 = lambda_0 XOR rot(p_0, 1)``;
4. ``p_(t+1) = lambda_t XOR p_t``, XOR ``p_0`` as well when ``t = R_MID``, for
   ``t = 1 .. M_b - 2``.

The last block row's equation, ``lambda_(M_b-1) XOR p_(M_b-1) XOR rot(p_0, 1) = 0``, then holds
by construction; the generator and the tests check ``H * c = 0`` on every encoded codeword.

Resident codes
--------------

.. list-table::
   :header-rows: 1

   * - configuration
     - code
     - ``Z``
     - ``M_b``
     - ``N_b``
     - rate
   * - enterprise-8ch
     - 0, 1, 2, 3
     - 128
     - 14, 12, 10, 8
     - 144, 142, 140, 138
     - 0.903, 0.915, 0.929, 0.942
   * - boot-2ch
     - 0, 1
     - 32
     - 56, 48
     - 576, 568
     - 0.903, 0.915

The generator ``dv/model/gen_codes.py`` (NumPy and galois) builds them from a fixed seed, checks
girth and ``H * c = 0``, orders each layer's circulants for the min-sum lanes, and writes the code
images into ``dv/tests/cases/``. It also builds one BCH-enabled code per configuration, not
resident (loaded by the tests that need it): enterprise-8ch ``Z = 128``, ``M_b = 13``,
``N_b = 144``, ``bch_t = 8``; boot-2ch ``Z = 32``, ``M_b = 52``, ``N_b = 576``, ``bch_t = 4``
(rate 0.910; images ``codes_<cfg>_bch.hex``).

Code-table image
----------------

A code is loaded as an image of 32-bit words written through the register window, one code index
at a time; the register file broadcasts each write to every consumer's copy. Load a code whole:
header words 1 and 2, the column-major entries, the row-major entries, each in address order,
then header word 0. A rewrite of part of a code covers whole columns (column-major) or whole
layers (row-major), each in address order, and ends with header word 0; any other order or a
lone entry leaves the copies wrong while CTAB_STATUS shows the code loaded. Word addresses:

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0 (header 0)
     - ``[3:0] z_log2``, ``[15:8] m_b``, ``[25:16] n_b``
   * - 1 (header 1)
     - ``[9:0] k_b``, ``[27:16] n_col`` (column-major entries)
   * - 2 (header 2)
     - ``[11:0] n_row`` (row-major entries, bubbles included), ``[19:16] bch_t`` (strength of
       the outer BCH code, 0: none; the Outer BCH code page, "Code-table field")
   * - 3 .. 15
     - reserved, written as zero
   * - ``COL_BASE = 16`` ..
     - ``n_col`` column-major entries
   * - ``ROW_BASE = 16 + CTAB_COL_MAX`` ..
     - ``n_row`` row-major entries

``CTAB_COL_MAX = 4 * BC_MAX`` (576 at enterprise-8ch, 2,304 at boot-2ch) and
``CTAB_ROW_MAX = CTAB_COL_MAX + 2 * BR_MAX``.

Column-major entry (all ``N_b`` columns, parity included; by block column ascending, each
column's circulants by block row ascending): ``[7:0] shift``, ``[13:8] block row``,
``[23:14] block column``, ``[31] last circulant of its column``.

Row-major entry (for the min-sum decoder; by layer = block row ascending; within a layer in lane
order): ``[7:0] shift``, ``[17:8] block column``, ``[30] valid`` (0: bubble, no edge),
``[31] last entry of its layer``. With ``CPC = 2`` entries come in pairs: entry ``2p`` feeds
lane 0, which holds the even block columns, entry ``2p + 1`` lane 1, the odd block columns; a
layer has an even number of entries, a bubble filling a lane that has no circulant in that pair.
With ``CPC = 1`` there is one lane and no bubble. The edge index ``e`` of a valid entry is its
position among the valid entries of its layer (0, 1, 2, ... in list order); a layer has at most
``ROW_W_MAX = 64`` edges.

Writing a code whose index a job is using is refused: the register file answers with PSLVERR
and sets the code-table error bit (the Registers page). The refusal and the units' acceptance of
jobs are one decision: the write is decided in its first access cycle from the units' busy
flags, which show every job accepted up to the write's setup cycle, and from the cycle after the
setup until the word has reached every copy (three cycles) ``ctab_hold[c]`` keeps every unit
from accepting a job or operation of code ``c``. So a job either was accepted before the write
and refuses it, or is accepted after the word has landed: it never sees part of a write, and a
unit's header fields, taken at acceptance, stay those of its whole job. A code is usable once its
header word 0 has been written after its words 1 and 2 and its entries (write the header last)
and the code passes the code-table rule of section "Code structure"; a write of any other word
of the code makes it unusable until its header word 0 is written again.

Randomizer
----------

Page data (every codeword bit, parity included; never ID, status or feature bytes) is XORed with a
PRBS: a 23-bit Fibonacci LFSR, state ``s[22:0]``, polynomial ``x^23 + x^18 + 1``. Each step
outputs ``o = s[22]`` and then ``s <= {s[21:0], s[22] ^ s[17]}``. Codeword bit ``n`` is XORed with
the ``n``-th output. The sequence restarts at every codeword from
``seed = RAND_SEED[22:0] ^ {row[19:0], cw[2:0]}``, with ``row`` the page's row address
(``{block[11:0], page[7:0]}``, the plane being ``block[0]``) and ``cw`` the codeword index in the
page; a seed of zero is replaced by 1. ``RAND_EN = 0`` turns the randomizer off.

Bit-flip decoding
-----------------

Column-layered hard-decision bit flipping with a fixed update lag. State: the hard bits ``c``
(``N_b * Z``) and the syndrome ``S`` (``M_b * Z`` bits).

- Ingest: ``c`` is the read codeword; ``S`` is computed from it. If ``S = 0`` the decode succeeds
  with 0 iterations.
- Pass (one iteration): block columns ``j = 0 .. N_b - 1`` in order. At the start of the pass,
  with syndrome weight ``w = popcount(S)``, the threshold is ``T = BF_THR_T[0]`` if
  ``w >= BF_THR_W[0]``, else ``BF_THR_T[1]`` if ``w >= BF_THR_W[1]``, else ``BF_THR_T[2]`` if
  ``w >= BF_THR_W[2]``, else ``BF_THR_T[3]`` (registers; ``T`` from 1 to 4).
- For column ``j`` with ``d_j`` circulants ``(i_t, j, s_t)``: bit ``k`` has
  ``u_k = sum over t of S'_(i_t)[(k - s_t) mod Z]``, i.e. the unsatisfied-check vector of row
  ``i_t`` is ``rot(S'_(i_t), (Z - s_t) mod Z)``; the flip vector is
  ``f[k] = (u_k >= min(T, d_j))``; ``c_j ^= f``; and every row gets ``S_(i_t) ^= rot(f, s_t)``.
- ``S'`` is the syndrome that column ``j`` sees: the syndrome at the start of the pass with the
  updates of columns ``0 .. j - BF_LAG - 1`` of this pass applied, but not those of columns
  ``j - BF_LAG .. j - 1``. ``BF_LAG = 4`` in every configuration. (This fixed lag lets the RTL
  pipeline the read, rotate, count and update steps; the reference model applies each column's
  update ``BF_LAG`` columns late.)
- After the pass, with every update applied: ``S = 0`` succeeds; otherwise, when the pass count
  reaches ``BF_MAX_ITER`` (register, 1 to 63), the decode fails; else another pass.
- Result: success flag, iterations (passes run), flips (total bits flipped over all passes, a bit
  flipped twice counting twice, saturating at 65,535). On success the information part of ``c``
  (block columns ``0 .. K_b - 1``) is written back to the slot, except when no bit was flipped
  (the slot already holds it: a clean codeword costs no write-back); on failure the slot is
  untouched.

Offset min-sum decoding
-----------------------

Layered offset min-sum on integer log-domain messages. Widths: posterior ``P`` 8-bit two's
complement saturated to [-127, 127]; ``Q`` the same; check-message magnitudes 5 bits (0 to 31).
Positive means bit 0.

- Input: hard jobs ``P = +MS_HARD_MAG`` for a 0 bit and ``-MS_HARD_MAG`` for a 1 bit; soft jobs
  take the 3-bit input ``{sign, mag[1:0]}`` of each bit and set
  ``P = (sign ? -1 : +1) * MS_SOFT_MAG[mag]`` (registers, 7-bit magnitudes).
- Compact check message per layer and check row ``r``: ``min1``, ``min2`` (5 bits each), ``idx``
  (6 bits, the edge index of ``min1``) and one sign bit ``rs_e`` per edge. The decoded message of
  edge ``e`` is ``R_e = (rs_e ? -1 : +1) * max((e == idx ? min2 : min1) - MS_OFFSET, 0)``. At the
  start of a decode every ``R_e`` is 0.
- Layer ``i``, for each check ``r`` (``Z`` in parallel) and edge ``e`` with circulant
  ``(i, j_e, s_e)``: ``P_e = P[j_e][(r + s_e) mod Z]``; ``Q_e = sat(P_e - R_e_old)``;
  ``m_e = min(|Q_e|, 31)``; ``min1 = min m_e``; ``idx`` the smallest ``e`` with
  ``m_e = min1``; ``min2 = min over e != idx of m_e``; ``sq_e = (Q_e < 0)``;
  ``rs_e = sq_e XOR (XOR over all edges of sq)``; ``R_e_new`` from the new compact message;
  ``P[j_e][(r + s_e) mod Z] = sat(Q_e + R_e_new)``.
- Layers run in block-row order 0 .. ``M_b - 1``; an iteration is one pass over all layers. Each
  layer reads the posteriors that every earlier layer wrote: the decoder's hazard logic keeps this
  order exactly, whatever the interleaving with the other codeword.
- Early termination: an iteration ends the decode successfully when, in every layer, the hard
  decisions of the posteriors as read (``P_e < 0`` means 1) satisfy all ``Z`` checks, and no
  posterior written during the iteration changed its sign. Then the final hard decisions satisfy
  ``H``. Otherwise, at ``MS_MAX_ITER`` iterations (register, 1 to 63), the decode fails.
- Result: success flag, iterations run. On success the hard decisions of the information part are
  written back to the slot (for a soft job, to the job's write-back slot); on failure the slot is
  untouched.

Soft-read combiner
------------------

A soft job streams one codeword from three slots, read at the three offset sets of the soft
step, in lockstep. For each bit the triple ``t = {b2, b1, b0}`` (``b0`` from the first slot)
selects ``SOFT_LLR[t]`` (register table, eight 3-bit entries ``{sign, mag[1:0]}``), which feeds the
min-sum decoder's soft input. A hard min-sum job streams one slot with ``{bit, 2'b00}`` per bit
(the decoder ignores the magnitude of hard jobs).

Read-retry ladder
-----------------

``RETRY_SET[k]`` (k = 0 .. 7) holds an offset set: four bytes written to the vendor read-offset
feature address by set-features before the read. ``RETRY_STEPS`` (0 to 8) is the ladder length.
Soft decoding reads at ``RETRY_SET[SOFT_SET[0..2]]``. The default set (index value 0xF) is the
die's power-on setting, restored through the next read op (the Recovery controller page).

Codec unit ports
----------------

All codec units sit on ``clk``/``rst_n``. Slot and word indices use ``SLOT_W = $clog2(BUF_SLOTS)``
and ``WORD_W = $clog2(BC_MAX * Z_MAX / W)`` bits.

Buffer ports (the Interfaces page, "Buffer agent port") connect each unit to the buffer
manager: a read request (slot, first word, word count) answered by an in-order data stream, and a
word-addressed write stream.

Code-table broadcast (from the register file to each consumer copy):
``ctab_wr_valid``, ``ctab_wr_code[1:0]``, ``ctab_wr_addr[12:0]`` (image word address; 13 bits
because the boot-2ch image reaches word 4,735),
``ctab_wr_data[31:0]``; each consumer drives ``<unit>_code_busy[NUM_CODES-1:0]`` (a job is using
the code), which the register file ORs to refuse writes, and takes ``ctab_hold[NUM_CODES-1:0]``
(a write of the code in flight: accept no job of it).

Job and result handshakes (valid/ready, payload named):

.. list-table::
   :header-rows: 1

   * - unit
     - job in
     - result out
   * - ``bnf_ldpc_enc``
     - ``enc_job_*``: ``slot``, ``code[1:0]``, ``tag``
     - ``enc_done_*``: ``slot``, ``tag``
   * - ``bnf_ldpc_bf``
     - ``bf_job_*``: ``slot``, ``code[1:0]``, ``ctx``
     - ``bf_res_*``: ``ctx``, ``ok``, ``iter[5:0]``, ``flips[15:0]``
   * - ``bnf_ldpc_soft``
     - ``sc_job_*``: ``soft``, ``slot0``, ``slot1``, ``slot2``, ``code[1:0]``
     - LLR stream ``sc_llr_*``: ``data[Z_MAX*3-1:0]``, one block column per beat in column
       order (bit ``k`` of the column in bits ``3k+2:3k``), ``last`` on column ``N_b - 1``
   * - ``bnf_ldpc_ms``
     - ``ms_job_*``: ``soft``, ``wb_slot``, ``code[1:0]``, ``ctx``, taken only while the
       combiner holds the pair's record; then the LLR stream of the record's column count
     - ``ms_res_*``: ``ctx``, ``ok``, ``iter[5:0]``

Pair record (combiner to min-sum decoder): ``sc_pair_valid``, ``sc_pair_n_b[9:0]``, and back
``ms_pair_take``. The combiner decides a pair's column count (its ``n_b`` at its acceptance, 0
for a code never loaded) and holds it until the decoder accepts the pair's job, which loads that
many columns, so the two units never disagree on a stream (the Soft-read combiner page, "Pair
record").

The encoder reads the ``K_b * Z / W`` information words of its slot and writes the
``M_b * Z / W`` parity words after them. The bit-flip decoder reads all ``N_b * Z / W`` words and,
on success, writes the ``K_b * Z / W`` information words back before its result. The min-sum
decoder writes its ``K_b * Z / W`` information words to ``wb_slot`` on success before its result.

Default settings
----------------

Reset values of the codec registers, chosen with the reference model on the resident codes at
the error counts of "Decoding performance" (search runs of the statistics program with its
tuning options; the figures quoted are from 300 to 2,000 fixed-seed codewords each).

.. list-table::
   :header-rows: 1

   * - register
     - reset
     - reason
   * - ``BF_MAX_ITER``
     - 12
     - successful decodes need at most 11 passes at the bit-flip error counts; 16 or 63
       rescue at most one miss in 2,000, and a failing codeword escalates after 12 passes
   * - ``BF_THR_W0``
     - 48
     - at 48 unsatisfied checks or more (about 12 errors or more) only bits with every check
       unsatisfied flip; 64 cost 0.4% more misses on enterprise-8ch code 1 at 15 errors
   * - ``BF_THR_W1``
     - 16
     - with ``T1 = T2`` this bound has no effect at reset; kept between ``W2`` and ``W0``
   * - ``BF_THR_W2``
     - 10
     - below 10 unsatisfied checks (two or three residual errors) bits with two unsatisfied
       checks flip; 14 cost 3.2% misses on enterprise-8ch code 1 at 15 errors and 20 cost 9%
       on code 3 at 6 (false flips in dense layers), 8 cost 0.6% more on code 2 at 10
   * - ``BF_THR_T0``
     - 4
     - all four checks of a weight-4 column (``min(T, d)`` for lighter columns)
   * - ``BF_THR_T1``
     - 3
     - three of four checks while the syndrome is moderate
   * - ``BF_THR_T2``
     - 3
     - as ``T1``
   * - ``BF_THR_T3``
     - 2
     - two checks, for the last few errors; ``T3 = 3`` corrected 97% instead of 99.4 to
       99.8% at 20 errors (rate-0.903 codes, 500 codewords, bounds 64, 24, 8), ``T3 = 1``
       flips whole checks (2.6% misses on enterprise-8ch code 0 at 20 errors)
   * - ``MS_MAX_ITER``
     - 20
     - successful decodes need at most 15 iterations at the hard and soft error counts (the
       rate-0.903 codes at most 15 even at 100 hard or 240 soft errors); a failing codeword
       escalates after 20
   * - ``MS_OFFSET``
     - 1
     - 0 corrected none of the hard codewords (0 of 20 at 60 errors, 0 of 300 at 120,
       enterprise-8ch code 0: equal input magnitudes cancel to ``P = 0``); 2 with twice the
       magnitudes gave the same results as 1
   * - ``MS_HARD_MAG``
     - 8
     - best of 4 .. 24 at 120 hard errors on enterprise-8ch code 0 (99.7%); above the 31
       message cap, 32 and up cost code 0 1.7% or more misses at 60 errors
   * - ``MS_SOFT_MAG0``
     - 1
     - read triples that no monotone read produces (default ``SOFT_LLR`` 1, 2, 3, 6): least
       reliable
   * - ``MS_SOFT_MAG1``
     - 2
     - the reads disagree: the cell lies between two references (weak)
   * - ``MS_SOFT_MAG2``
     - 5
     - not used by the default table; between weak and strong for other tables
   * - ``MS_SOFT_MAG3``
     - 10
     - the three reads agree (strong); weak 2 with strong 9 or 10 was best of the pairs 1:3
       to 4:24 at 240 centre-read errors with ``DELTA = 0.2`` (96%, 300 codewords); at the
       channel's ``DELTA = 0.3`` the pairs 2:8, 2:10 and 3:12 lie within 2.5% of each other
       at 300 errors
   * - ``SOFT_LLR0``
     - 3
     - ``t = 0`` (all reads 0): strong 0, ``{0, 3}``
   * - ``SOFT_LLR1``
     - 4
     - ``t = 1`` (only the centre read 1): inconsistent, centre read, ``{1, 0}``
   * - ``SOFT_LLR2``
     - 0
     - ``t = 2`` (only the lower read 1): inconsistent, centre read, ``{0, 0}``
   * - ``SOFT_LLR3``
     - 4
     - ``t = 3``: inconsistent, centre read, ``{1, 0}``
   * - ``SOFT_LLR4``
     - 1
     - ``t = 4`` (only the higher read 1): the cell lies between the centre and the higher
       reference, weak 0, ``{0, 1}``
   * - ``SOFT_LLR5``
     - 5
     - ``t = 5`` (centre and higher read 1): between the lower reference and the centre, weak 1,
       ``{1, 1}``
   * - ``SOFT_LLR6``
     - 0
     - ``t = 6``: inconsistent, centre read, ``{0, 0}``
   * - ``SOFT_LLR7``
     - 7
     - ``t = 7`` (all reads 1): strong 1, ``{1, 3}``

The default ``SOFT_LLR`` table expects slot 0 to hold the read at the centre (default)
reference, slot 1 the read at the lower reference and slot 2 the read at the higher reference;
a read returns 1 for a cell below its reference (bit 1 is the low state). A soft step whose
offset sets come in another order needs the table permuted to match.

Decoding performance
--------------------

Measured by ``make test-codec_stats`` (``dv/model/codec_stats.cpp`` on the reference model,
about 50 s at ``-O2`` on one core). For every resident code, 2,000 codewords from a fixed seed:
random information bits, encoded and checked with ``H * c = 0``, then per decoder a fixed
number of bit errors at distinct random positions, decoded at the default settings above. A
codeword counts as corrected when the decoder reports success and its output equals the
transmitted codeword (a miscorrection counts as a miss; none occurred). The test fails when a
rate is below 99% or when soft decoding does not correct more than hard decoding on the soft
channel.

Error counts. The rate-0.903 codes are held to the specification's floor: 20 bit errors per
18,432-bit codeword for bit-flip decoding and 60 for hard min-sum. The other codes scale with
their parity bits: hard min-sum and the soft channel in proportion (``60 * P / 1,792``,
``200 * P / 1,792``), bit-flip about with the square of the proportion (denser layers make
false flips more likely). Enterprise-8ch code 3 (``M_b = 8``) is held lower: its layers carry
the full 64 edges and 25 of its information columns have weight 3 (four circulants per column do
not fit 64-edge layers), which weakens both hard decoders.

.. list-table::
   :header-rows: 1

   * - code
     - rate
     - bit-flip errors
     - hard min-sum errors
     - soft channel errors
   * - enterprise-8ch 0, boot-2ch 0
     - 0.903
     - 20
     - 60
     - 200
   * - enterprise-8ch 1, boot-2ch 1
     - 0.915
     - 15
     - 51
     - 171
   * - enterprise-8ch 2
     - 0.929
     - 10
     - 43
     - 143
   * - enterprise-8ch 3
     - 0.942
     - 5
     - 30
     - 114

Soft channel. Bit ``b`` has the threshold voltage ``V = (1 - 2b) + sigma * g``, ``g`` standard
normal (bit 1 is the low state). A read at reference ``v`` returns 1 when ``V < v``. Read 0
(slot 0, ``b0``) is at reference 0, read 1 (``b1``) at ``-DELTA``, read 2 (``b2``) at
``+DELTA``, with ``DELTA = 0.3``. The channel has exactly ``E`` centre-read errors (the table's
soft channel count): ``E`` distinct bits, chosen uniformly, draw ``V`` from the part of the law
beyond 0 (the wrong side), every other bit from the rest, with ``sigma = 1 / Qinv(E / N)``
(``E`` errors expected in ``N = N_b * Z`` bits, ``Qinv`` the inverse of the normal tail
function). At ``E = 200`` (``sigma = 0.436``) 87% of the wrong bits and 4.4% of the correct
bits lie within ``DELTA`` of the centre and read as weak. The three reads pass through the
combiner with the default ``SOFT_LLR`` table into a soft min-sum job. The same centre reads
decoded as a hard min-sum job (first 200 codewords of each code) show what soft decoding adds.

Results (``make test-codec_stats``, default settings):

.. list-table::
   :header-rows: 1

   * - code
     - bit-flip
     - hard min-sum
     - soft min-sum
     - hard min-sum on the soft channel
   * - enterprise-8ch 0
     - 1,987 / 2,000 (99.35%)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - 0 / 200
   * - enterprise-8ch 1
     - 1,991 / 2,000 (99.55%)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - 0 / 200
   * - enterprise-8ch 2
     - 1,986 / 2,000 (99.30%)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - 0 / 200
   * - enterprise-8ch 3
     - 1,997 / 2,000 (99.85%)
     - 1,994 / 2,000 (99.70%)
     - 2,000 / 2,000
     - 0 / 200
   * - boot-2ch 0
     - 1,989 / 2,000 (99.45%)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - 0 / 200
   * - boot-2ch 1
     - 1,985 / 2,000 (99.25%)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - 0 / 200

BCH-enabled codes (``make test-codec_stats-enterprise-bch``, ``test-codec_stats-boot-bch``;
the Outer BCH code page): 1,664 parity bits, so bit-flip 17, hard min-sum 56 and soft 186
errors by the scaling above; the information bits 0 .. 16,639 random, the BCH parity from the
outer BCH model. Each result also passes the recovery step of the Outer BCH code page (the BCH
decode after a success with nonzero syndromes or a min-sum stop at the iteration limit), counted
as corrected when the 16,640 + 15 ``t`` covered and parity bits are right; that rate must reach
99% too.

.. list-table::
   :header-rows: 1

   * - code
     - bit-flip
     - hard min-sum
     - soft min-sum
     - with the BCH step (bit-flip, hard, soft)
   * - enterprise-8ch BCH (``t = 8``)
     - 1,997 / 2,000 (99.85%; misses 171, 488, 1811)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - the same: 1,997, 2,000, 2,000 (none rescued)
   * - boot-2ch BCH (``t = 4``)
     - 1,994 / 2,000 (99.70%; misses 66, 178, 883, 1561, 1679, 1890)
     - 2,000 / 2,000
     - 2,000 / 2,000
     - the same: 1,994, 2,000, 2,000 (none rescued)

At these counts every decoder result that the BCH step sees is already correct or a bit-flip
stop (which goes to hard min-sum, not to the BCH step), so the step rescues nothing here; its
effect on the error floor needs iteration limits low enough to leave residual errors (the
top-level test of the Outer BCH code page, not yet built). With the statistics program's tuning
options at such limits (``--only enterprise:bch --n 200 --set 8=3 --set 0=2``: three min-sum
iterations, two bit-flip passes; the binary of ``make test-codec_stats``), hard min-sum alone
corrected none of 200 codewords at 56 errors and 143 with the BCH step, soft min-sum none at 186
centre-read errors and 164 with it; bit-flip 180 either way (its stops go to hard min-sum).

Iterations of the corrected codewords: bit-flip mean 1.1 to 2.0 passes, at most 11; hard
min-sum mean 5.0 to 5.8, at most 15 (code 3); soft min-sum mean 4.9 to 5.1, at most 10.

Misses (codeword index in the test's sequence, every miss at the table's error count):

- enterprise-8ch 0, bit-flip (20 errors): 555, 952, 1055, 1099, 1175, 1218, 1503, 1545, 1585,
  1798, 1813, 1890, 1984.
- enterprise-8ch 1, bit-flip (15): 460, 921, 1002, 1088, 1585, 1731, 1756, 1779, 1812.
- enterprise-8ch 2, bit-flip (10): 54, 347, 437, 457, 512, 749, 773, 1211, 1269, 1324, 1332,
  1444, 1454, 1875.
- enterprise-8ch 3, bit-flip (5): 448, 1048, 1120; hard min-sum (30): 271, 376, 712, 800, 1103,
  1476.
- boot-2ch 0, bit-flip (20): 2, 199, 360, 469, 538, 664, 682, 1220, 1247, 1283, 1609.
- boot-2ch 1, bit-flip (15): 108, 586, 679, 710, 711, 924, 944, 1064, 1171, 1203, 1311, 1389,
  1493, 1845, 1942.

Soft min-sum corrects more than hard decoding does: on the soft channel above, at 200
centre-read errors on the rate-0.903 codes (and the scaled counts on the others), soft min-sum
corrected every codeword and hard min-sum of the same centre reads none.

Where the misses come from. About half of the bit-flip misses end with two wrong bits at the
same index of two adjacent parity columns ``p_t`` and ``p_(t+1)``: both columns have weight 2
and shift 0, so the pair satisfies their shared check and each bit sees one unsatisfied check
out of two, which no threshold flips (9 of 17 misses in 4,000 codewords of enterprise-8ch code
0 at 20 errors). The rest are small sets of bits stuck after false flips. The min-sum misses of
enterprise-8ch code 3 fail outright: a correct bit in one check with an error drops to
``P = MS_OFFSET`` and then contributes zero messages, which its 64-edge layers spread widely.

Headroom, measured with the statistics program's tuning options (``--n``, ``--bf``, ``--ms``,
``--soft``) on enterprise-8ch code 0 and boot-2ch code 0 at the default settings: bit-flip
corrected 30 errors in 98.0% and 98.2% of 500 codewords; hard min-sum 100 errors in 500 of 500
and 130 errors in 90.5% of 200; soft min-sum 240 centre-read errors in 500 of 500 and 260 in
98.5% and 99.5% of 200.
