// Result monitor: drives ready with random stalls, collects every accepted payload with its
// cycle and the cycle its valid first showed, and flags a result whose valid drops or payload
// changes before ready.
class bnf_tb_res_monitor;
  string name;
  virtual bnf_tb_hs_if vif;
  bnf_tb_stall stall;
  bit [63:0] got[$];
  longint unsigned got_cycle[$];
  longint unsigned got_valid_cycle[$];  // first cycle of each result's valid
  longint unsigned valid_since;
  int unsigned n_got;
  int unsigned n_err;
  string first_err;
  bit wait_q;
  bit [63:0] prev;
  bit [63:0] mask;  // payload bits that carry fields

  function new(string name, virtual bnf_tb_hs_if vif, bit [63:0] mask);
    this.name = name;
    this.vif = vif;
    this.mask = mask;
    stall = new(0, 1);
  endfunction

  function void drive();
    vif.ready = vif.rst_n && !stall.tick();
  endfunction

  function void sample ();
    if (!vif.rst_n) begin
      wait_q = 0;
      return;
    end
    if (wait_q && (!vif.valid || ((vif.payload ^ prev) & mask) != 0)) begin
      n_err++;
      if (n_err == 1) first_err = $sformatf("%s: valid or payload changed before ready", name);
    end
    if (vif.valid && !wait_q) valid_since = vif.cycle;
    if (vif.valid && vif.ready) begin
      got.push_back(vif.payload & mask);
      got_cycle.push_back(vif.cycle);
      got_valid_cycle.push_back(valid_since);
      n_got++;
    end
    wait_q = vif.valid && !vif.ready;
    prev   = vif.payload;
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #(SAMPLE_DLY);
      sample ();
    end
  endtask
endclass
