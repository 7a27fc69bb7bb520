// encbf_smoke_pkg: smoke test of the encoder and the bit-flip decoder (not the sign-off
// testbench; that one lives in dv/unit/enc and dv/unit/bf): the test classes, one per file.
package encbf_smoke_pkg;
  timeunit 1ns; timeprecision 1ps;

  import encbf_smoke_cfg_pkg::*;

  `include "encbf_stall.sv"
  `include "encbf_code_model.sv"
  `include "encbf_slot_mem.sv"
  `include "encbf_ctab_drv.sv"
  `include "encbf_smoke_test.sv"

endpackage
