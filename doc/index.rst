Basalt-NFC specification
========================

The specification of the Basalt-NFC NAND flash back-end controller: the architecture, the
interfaces and formats shared by the units, one microarchitecture page per unit, the register map,
the integration notes and the test plan. Each page marks the parts that are not yet in RTL.

.. toctree::
   :maxdepth: 1
   :caption: Block

   architecture
   interfaces
   codec
   registers
   integration

.. toctree::
   :maxdepth: 1
   :caption: Units

   regs
   axi
   qm
   sched
   chseq
   phy
   buf
   dma
   ldpc_ctab
   ldpc_enc
   ldpc_bf
   ldpc_ms
   ldpc_soft
   bch
   rlt
   xor
   rcv
   common

.. toctree::
   :maxdepth: 1
   :caption: Verification

   testplan
