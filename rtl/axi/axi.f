bnf_axi_slice.v
bnf_axi_mst.v
