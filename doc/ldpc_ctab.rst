Code-table copy (bnf_ldpc_ctab)
===============================

``bnf_ldpc_ctab`` is one consumer's copy of the code table in the column-major view: the view
of the encoder (one instance) and of each bit-flip decoder (two instances each, one for the
ingest of a codeword and one for the decoding passes, so both can read in the same cycle). It
captures the code-table broadcast of the register file (the Codec page, section "Code-table
image") and answers column reads: for block column ``j`` of code ``c``, the up to four
circulants of the column (block row and shift of each) in one read. The row-major section of
the image is not stored here; the min-sum decoder keeps its own row-major copy.

Parameters
----------

``Z_MAX``, ``BC_MAX``, ``BR_MAX``, ``NUM_CODES``, ``AXI_DW`` (the configuration's values).
Checked at elaboration: ``Z_MAX`` a power of two from 2 to 256 and at most ``AXI_DW``;
``AXI_DW`` a power of two; ``NUM_CODES`` from 1 to 4; ``BR_MAX`` from 4 to 64; ``BC_MAX`` above
``BR_MAX`` and at most 1,023 (``n_b`` is a 10-bit field); the whole image (``16 + 8 * BC_MAX + 2 * BR_MAX`` words: 1,196 at
enterprise-8ch, 4,736 at boot-2ch) within the 13-bit image address.

Derived widths: ``ZL_W = $clog2($clog2(Z_MAX) + 1)`` (``z_log2``), ``SH_W = $clog2(Z_MAX)``
(shift), ``ROW_W = $clog2(BR_MAX)`` (block row), ``MB_W = $clog2(BR_MAX + 1)`` (``m_b``),
``COL_W = $clog2(BC_MAX)`` (block column), ``NB_W = $clog2(BC_MAX + 1)`` (``n_b``, ``k_b``).
``CIRC_MAX = 4`` circulants per column.

Ports
-----

.. list-table::
   :header-rows: 1

   * - group
     - signals
     - meaning
   * - clock, reset
     - ``clk``, ``rst_n``
     - core clock, active-low asynchronous reset
   * - code-table broadcast (in)
     - ``ctab_wr_valid``, ``ctab_wr_code[1:0]``, ``ctab_wr_addr[12:0]``, ``ctab_wr_data[31:0]``
     - one image word per cycle at most, no ready
   * - loaded codes (out)
     - ``loaded[NUM_CODES-1:0]``
     - code ``c`` holds a valid header written after its entries
   * - header lookup
     - in: ``hdr_code[1:0]``; out: ``hdr_loaded``, ``hdr_z_log2``, ``hdr_m_b``, ``hdr_n_b``,
       ``hdr_k_b``
     - combinational from the header flops of code ``hdr_code``
   * - column read
     - in: ``rd_en``, ``rd_code[1:0]``, ``rd_col[COL_W-1:0]``; out: ``rd_circ_valid[3:0]``,
       ``rd_circ_row[4*ROW_W-1:0]``, ``rd_circ_shift[4*SH_W-1:0]``
     - synchronous read: the circulants of column ``rd_col`` appear in the cycle after
       ``rd_en`` and stay until the next ``rd_en``; circulant ``t`` in field ``t``, the column's
       circulants by block row ascending from ``t = 0``, ``rd_circ_valid`` marking them

Storage
-------

- Headers: per code, flops for ``z_log2``, ``m_b``, ``n_b`` (word 0), ``k_b`` and ``n_col``
  (word 1) and the ``loaded`` bit. ``loaded``, ``k_b`` and ``n_col`` are reset to zero (they
  decide which writes reach the RAM and whether a header is valid); the word 0 fields are
  datapath, written with their enable and used only while ``loaded`` is set.
- Column words: one ``bnf_ram_2p`` of ``NUM_CODES * BC_MAX`` words, word ``c * BC_MAX + j``
  holding column ``j`` of code ``c`` as four fields ``{valid, row[ROW_W-1:0], shift[SH_W-1:0]}``
  (48 bits in both shipped configurations; 27,648 bits at enterprise-8ch, 55,296 at boot-2ch).
  The write port takes the broadcast, the read port the consumer, so a broadcast write never
  waits for or stalls a consumer read: the broadcast has no ready, and a one-port array would
  have to stall the consumer's column pipeline on every write to another code.

Capture pipeline
----------------

::

   broadcast --> [s1: registered write] --> column assembly --> RAM write port
                                        \--> header decode --> header flops, loaded

Stage 1 registers the broadcast. In the next cycle a column-major entry (image word
``16 .. 16 + 4 * BC_MAX - 1``) is placed into its column word: the copy keeps the column being
assembled (code, block column, image address of the last entry, fields filled so far, word). An
entry of the same code and block column at the next image address fills the next field;
any other entry starts a new column word in field 0. The assembled word is written through in
every such cycle, so the RAM always holds the column as far as it has been written. Entries of
one column must therefore be written consecutively and in image order, as the image lists them;
a fifth entry of a column is dropped (the specification allows four).

Header and ``loaded``: a write of image word 1 stores ``k_b`` and ``n_col`` (only the first
``n_col`` words of the column-major section are entries; the rest is zero padding, which would
otherwise read as circulants of block column 0, so word 1 must be written before the entries,
as the image order "word address 0 upwards" of the Codec page gives); a write of word 0
stores ``z_log2``, ``m_b`` and ``n_b`` and sets ``loaded`` if the header passes the
block-structure part of the code-table rule (the Codec page, "Code structure": ``z_log2``,
``m_b``, ``n_b`` within the configuration, ``k_b = n_b - m_b`` with the ``k_b`` of word 1, and
``m_b``, ``n_b`` multiples of ``AXI_DW / Z``), evaluated by ``f_ctab_geom_ok`` of
``bnf_ctab_rule.vh``, the definition the register file's whole rule uses. A header that fails
the whole rule reaches the copy with ``n_b = 0`` (the register file's refusal) and fails here
too. Any write of another word of code ``c`` clears ``loaded[c]``, so a code being rewritten is
unusable until its header is written last, as the specification requires.

Read path
---------

``rd_en`` reads RAM word ``rd_code * BC_MAX + rd_col`` (a constant multiply: shifts and adds);
the field unpacking is wiring. A read of the word that the capture pipeline writes in the same
cycle is not performed (the RAM forbids it) and the output keeps the previous word: this only
happens when a code in use is rewritten, which the register file refuses (the Codec page,
section "Code-table image").

Latency and throughput
----------------------

- Column read: one cycle, one read per cycle.
- Broadcast to RAM: a write is in the RAM two cycles after its broadcast; a header is effective
  (``loaded``, header outputs) one cycle after its broadcast is registered.

Error behaviour
---------------

- Words outside the first ``n_col`` words of the column-major section (the row-major section
  included, up to word 8,191), for a code at or above ``NUM_CODES``, or naming a block column at
  or above ``BC_MAX`` are not stored (only ``loaded`` is cleared).
- A consumer must not read a code that is not loaded; column words of columns that the image
  did not write hold older contents.

Checks
------

``dv/checkers/bnf_ldpc_ctab_chk.sv``: no unknown value on the control outputs after reset, reads
within the RAM depth, the assembly field index below four, no broadcast write to the word being
read in the same cycle (a code in use being rewritten), ``loaded`` cleared by every non-header
write.

Not implemented
---------------

- No error report for a malformed image beyond the ``loaded`` bit.
- The outer BCH code's strength field ``bch_t`` (header word 2 ``[19:16]``) is not stored in
  this copy: the register file keeps it per code and checks it against ``T_MAX`` (the Outer BCH
  code page, "Code-table field"); the copy ignores those bits.
