bnf_buf_barrier.v
bnf_buf_rd_port.v
bnf_buf_wr_port.v
bnf_buf_bank.v
bnf_buf_pool.v
bnf_buf.v
bnf_dma_h2s_bch.v
bnf_dma_h2s_enc.v
bnf_dma_h2s.v
bnf_dma_s2h_wstr.v
bnf_dma_s2h_fin.v
bnf_dma_s2h.v
bnf_dma_res.v
bnf_dma.v
