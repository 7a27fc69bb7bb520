// Basalt-NFC RTL file list (use with -F; paths are relative to this file).
-F common/common.f
-F regs/regs.f
-F axi/axi.f
-F qm/qm.f
-F sched/sched.f
-F chseq/chseq.f
-F phy/phy.f
-F buf/buf.f
-F ldpc/ldpc.f
-F ldpc/soft.f
-F rcv/rcv.f
-F xor/xor.f
-F top/top.f
