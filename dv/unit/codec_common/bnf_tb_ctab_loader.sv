// Code-table loader: drives the code-table broadcast (ctab_wr_*) from a code image, one word per
// write, with random gaps between writes. Word addresses 1 upwards first and header word 0 last,
// since a code is usable once word 0 has been written after its entries ("LDPC codec: formats and
// algorithms", "Code-table image"). Words at addresses ctab_wr_addr cannot reach are not written.
class bnf_tb_ctab_loader;
  virtual bnf_tb_ctab_if vif;
  bnf_tb_stall gap;
  int unsigned aw;  // ctab_wr_addr width of the unit
  int unsigned n_writes;

  function new(virtual bnf_tb_ctab_if vif);
    this.vif = vif;
    gap = new(0, 1);
    aw = CTAB_AW;
  endfunction

  function void idle();
    vif.wr_valid = 1'b0;
    vif.wr_code  = CODE_W'($urandom());
    vif.wr_addr  = CTAB_AW'($urandom());
    vif.wr_data  = $urandom();
  endfunction

  // Returns "" or why the image cannot be loaded through the broadcast: a word the unit needs
  // (below address `needed`) that is nonzero at an address ctab_wr_addr cannot reach.
  function string check(bnf_tb_codes codes, int c, int unsigned needed);
    for (int unsigned a = 1 << aw; a < needed && a < codes.img_len[c]; a++) begin
      if (codes.img[c][a] != 0)
        return $sformatf("code %0d: word %0d is nonzero, ctab_wr_addr has %0d bits", c, a, aw);
    end
    return "";
  endfunction

  task load(bnf_tb_codes codes, int c);
    int unsigned n = codes.img_len[c];
    if (n > (1 << aw)) n = 1 << aw;
    for (int k = 1; k <= n; k++) begin
      int a = (k == n) ? 0 : k;
      @(negedge vif.clk);
      while (gap.tick()) begin
        idle();
        @(negedge vif.clk);
      end
      vif.wr_valid = 1'b1;
      vif.wr_code  = CODE_W'(c);
      vif.wr_addr  = CTAB_AW'(a);
      vif.wr_data  = codes.img[c][a];
      n_writes++;
    end
    @(negedge vif.clk);
    idle();
  endtask
endclass
