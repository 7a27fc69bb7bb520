// bnf_hs_pkg: classes of the host-side smoke test.
package bnf_hs_pkg;
  import bnf_hs_cfg_pkg::*;
  `include "bnf_hs_apb_drv.sv"
  `include "bnf_hs_axi_mem.sv"
  `include "bnf_hs_plan.sv"
  `include "bnf_hs_unit_stub.sv"
  `include "bnf_hs_dma_req.sv"
  `include "bnf_hs_test.sv"
endpackage
