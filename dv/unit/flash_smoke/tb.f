+incdir+.
bnf_fs_phy_if.sv
bnf_fs_buf_if.sv
bnf_fs_ref.sv
bnf_fs_nand.sv
bnf_fs_buf.sv
bnf_flash_smoke_tb.sv
