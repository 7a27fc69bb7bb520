// Top-level testbench file list (paths relative to this file). The RTL (rtl/bnf.f), the bound
// checkers (dv/checkers) and the codec model's C++ files come from dv/tests/top.mk.
+incdir+../env
+incdir+../model
+incdir+../coverage
+incdir+../tests
bnf_tb_cfg_pkg.sv
../model/bnf_model_pkg.sv
../model/bnf_bch_model_pkg.sv
bnf_apb_if.sv
bnf_axi_if.sv
bnf_phy_if.sv
bnf_bus_probe_if.sv
bnf_ctl_if.sv
bnf_dec_mon_pkg.sv
../env/bnf_env_pkg.sv
../tests/bnf_tests_pkg.sv
bnf_dec_mon.sv
bnf_ones_mon.sv
bnf_tb.sv
