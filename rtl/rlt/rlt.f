// Read-level tracking units (paths relative to this file); part of rtl/bnf.f.
// bnf_rlt_ones needs bnf_popcount from rtl/common/common.f.
+incdir+.
bnf_rlt_ones.v
bnf_rlt_valley.v
bnf_rlt_table.v
bnf_rlt_sweep.v
