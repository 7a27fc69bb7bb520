// ms_smoke_pkg: classes of the min-sum smoke test (one class per file).
package ms_smoke_pkg;
  import ms_smoke_cfg_pkg::*;

  `include "ms_smoke_code.sv"
  `include "ms_smoke_job.sv"
  `include "ms_smoke_drv.sv"
  `include "ms_smoke_mon.sv"
  `include "ms_smoke_test.sv"
endpackage
