// Min-sum smoke test (paths relative to this file).
+incdir+.
ms_smoke_cfg_pkg.sv
bnf_ms_smoke_if.sv
ms_smoke_pkg.sv
bnf_ldpc_ms_smoke_tb.sv
