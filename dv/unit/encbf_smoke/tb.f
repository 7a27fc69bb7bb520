+incdir+.
encbf_smoke_cfg_pkg.sv
encbf_buf_if.sv
encbf_ctl_if.sv
encbf_smoke_pkg.sv
encbf_smoke_tb.sv
