AXI master (bnf_axi_mst)
========================

``bnf_axi_mst`` is the block's only AXI4 master. It merges two read requesters and two write
requesters (the Interfaces page, section Unit-to-unit interfaces, "Requesters of the AXI
master") onto one 128-bit (enterprise-8ch) or 64-bit (boot-2ch) port with 16 IDs. The RTL is
``rtl/axi/bnf_axi_mst.v`` and the register slice ``rtl/axi/bnf_axi_slice.v``; the bound
checkers are ``dv/checkers/bnf_axi_mst_chk.sv`` and ``dv/checkers/bnf_axi_slice_chk.sv``.

Parameters: ``AXI_DW`` (64 or 128), ``AXI_IDW`` (4), ``AXI_AW`` (32 to 64), ``OUTST``
(outstanding bursts per requester, default 8).

Requesters and IDs
------------------

.. list-table::
   :header-rows: 1

   * - requester
     - channel
     - IDs
     - unit
   * - ``qf``
     - read
     - 0-3 (ring number)
     - queue manager, descriptor fetch
   * - ``dh``
     - read
     - 5-10
     - DMA, program data from the host (ID 5); the XOR rebuild engine's member-list fetch
       (ID 6), which shares the port in front of the master (the Cross-die XOR parity page,
       "Units and interfaces")
   * - ``qc``
     - write
     - 4
     - queue manager, completion entries
   * - ``ds``
     - write
     - 10, 11-15
     - DMA: 11-15 read data to the host, 10 the result area of a read-level sweep (the
       DMA page, "Result areas of sweeps")

Block diagram
-------------

::

   qf AR --+                                            +--> [slice] --> m_axi_ar*
   dh AR --+--> credit gate --> round robin (bnf_arb_rr)+
   m_axi_r* --> [slice] --> ID 0-3 ? qf_r_* : dh_r_*      (credit back on rlast)

   qc AW --+                                            +--> [slice] --> m_axi_aw*
   ds AW --+--> credit gate --> round robin ------------+--> write-order FIFO (source)
   qc W  --+                                                       |
   ds W  --+--> select by the write-order FIFO head ---> [slice] --> m_axi_w*
   m_axi_b* --> [slice] --> ID 4 ? qc_b_* : ds_b_*        (credit back on each B)

Function
--------

- Address channels: a requester is eligible while its ``valid`` is high and its credit counter
  (``bnf_credit_cnt``, ``MAX = INIT = OUTST``) is nonzero; the write side also needs room in
  the write-order FIFO. A two-input round-robin arbiter picks one eligible requester; its
  ready is the slice's input ready and the arbiter pointer moves on the transfer. Credits are
  taken on the requester's address handshake and returned on the last R beat or on the B of
  that requester, so at most ``OUTST`` bursts per requester are outstanding (counted from the
  address handshake, including bursts still in the slice).
- Write data: every granted AW pushes its requester index into a write-order FIFO
  (``bnf_fifo_sync``, ``2 * OUTST`` entries, never full because the two credit pools bound the
  outstanding writes). The FIFO head selects whose W beats pass; ``wlast`` pops it. W beats
  therefore leave in AW order across requesters, and a requester's W beats may wait while the
  other requester's earlier bursts finish. A W beat never enters the W slice before its AW has
  been granted.
- Responses: R and B are routed by ID: R with ID 0-3 to ``qf``, all others to ``dh``; B with
  ID 4 to ``qc``, all others to ``ds``. The slice output's ready is the addressed requester's
  ready, so a stalled requester holds only its own responses at the port. No response is
  dropped.
- Constant attributes: ``awsize = arsize = log2(AXI_DW / 8)``, ``awburst = arburst = INCR``,
  ``awcache = arcache = 4'b0011``, ``awprot = arprot = 3'b000``.
- The master does not split or check bursts: requesters issue legal bursts (at most 16 beats,
  no 4 KiB crossing, full width, aligned). The bound checker asserts these rules at the port.

Register slice
--------------

``bnf_axi_slice`` is a two-entry skid buffer: a main register drives ``out_valid`` and
``out_data`` directly, and a skid register catches the payload that arrives in the cycle the
output stalls; ``in_ready`` is the skid register's empty flag. Both sides are therefore
registered, the slice runs one transfer per cycle in steady state, and a payload accepted in
cycle ``t`` is offered in cycle ``t + 1``. One slice sits on each of the five channels, so
every AXI output is a flop and no AXI ready reaches a requester combinationally.

Latency and throughput
----------------------

- AR, AW, W: one cycle from the requester's handshake to the port (slice), full rate.
- R, B: one cycle from the port to the requester, full rate.
- One address per cycle on each of AR and AW; W one beat per cycle.

Timing
------

The arbitration path is a two-input grant, the credit flags are flops, and all slice
boundaries are registers: the deepest logic between flops is the 2:1 payload multiplexer and
the ID-range decode of R and B (two bits compared).

Errors
------

SLVERR and DECERR responses pass to the requester unchanged; the requesters act on them. A
response with an ID outside every range (not produced by this block) goes to ``dh`` or ``ds``
and the checker reports it.

Verification
------------

The bound checker asserts handshake stability on the five channels and on the requester
side, the burst rules (at most 16 beats, inside one 4 KiB page, aligned, constant attributes),
W beats per burst against ``awlen + 1`` in AW order, ``rlast`` per ID, ID ranges per
requester, routing of R and B, the per-requester outstanding bound, and one-hot grants. The
smoke test (``dv/unit/host_smoke``) runs descriptor fetches, completion writes and
separate DMA-side read and write bursts through the master against a memory model with random
ready and latency.

Not implemented
---------------

- Write gathering across requesters and read reordering are not needed and not done.
- A requester's outstanding limit is a parameter (``OUTST``), not a register.
