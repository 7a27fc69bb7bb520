bnf_buf_barrier_chk.sv
bnf_buf_wr_port_chk.sv
bnf_buf_rd_port_chk.sv
bnf_buf_bank_chk.sv
bnf_buf_pool_chk.sv
bnf_buf_chk.sv
bnf_dma_h2s_bch_chk.sv
bnf_dma_h2s_enc_chk.sv
bnf_dma_h2s_chk.sv
bnf_dma_s2h_wstr_chk.sv
bnf_dma_s2h_fin_chk.sv
bnf_dma_s2h_chk.sv
bnf_ldpc_soft_chk.sv
bnf_rcv_evt_chk.sv
bnf_rcv_evt_sel_chk.sv
bnf_rcv_disp_chk.sv
bnf_rcv_rpt_chk.sv
bnf_rcv_jobs_chk.sv
bnf_rcv_free_chk.sv
bnf_rcv_chk.sv
