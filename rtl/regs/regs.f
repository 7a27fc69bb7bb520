bnf_regs_irq.v
bnf_regs_cnt.v
bnf_regs_die.v
bnf_regs_glob.v
bnf_regs_log.v
bnf_regs_chan.v
bnf_regs_codec.v
bnf_regs_rlt.v
bnf_regs.v
bnf_regs_xor.v
bnf_regs_bch.v
