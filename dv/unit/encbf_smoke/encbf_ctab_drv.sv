// encbf_ctab_drv: drives the code-table broadcast from an image: words 1 upwards (within the
// 13-bit address), header word 0 last, with random one-cycle gaps.
class encbf_ctab_drv;
  virtual encbf_ctl_if vif;

  function new(virtual encbf_ctl_if vif);
    this.vif = vif;
  endfunction

  task load(encbf_code_model m, int code);
    int n = (m.img_len < CTAB_ADDR_LIMIT) ? m.img_len : CTAB_ADDR_LIMIT;
    for (int k = 1; k <= n; k++) begin
      int a = (k == n) ? 0 : k;
      @(negedge vif.clk);
      if ($urandom_range(3) == 0) begin
        vif.ctab_wr_valid = 1'b0;
        @(negedge vif.clk);
      end
      vif.ctab_wr_valid = 1'b1;
      vif.ctab_wr_code  = 2'(code);
      vif.ctab_wr_addr  = 13'(a);
      vif.ctab_wr_data  = m.img[a];
    end
    @(negedge vif.clk);
    vif.ctab_wr_valid = 1'b0;
  endtask
endclass
