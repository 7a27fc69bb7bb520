// bnf_apb_driver: APB4 master of the testbench.
//
// One transfer at a time (a semaphore serializes callers): setup phase (psel, address, write,
// data, strobes), access phase (penable), then the transfer ends at the first edge with
// pready high, where prdata and pslverr are taken. Reads drive pstrb low, as APB4 requires.
// A transfer without pready for max_wait cycles is reported as an error.
class bnf_apb_driver;

  virtual bnf_apb_if vif;
  std::semaphore     lock;
  int unsigned       max_wait;
  int unsigned       n_writes;
  int unsigned       n_reads;
  int unsigned       n_slverr;
  realtime           last_end_ns;  // time of the edge that ended the last transfer

  function new(virtual bnf_apb_if vif);
    this.vif = vif;
    lock     = new(1);
    max_wait = 64;
  endfunction

  // Idle values, set directly (at time zero, before any clock edge) and through the clocking
  // block, whose drives only take effect on a change of its own copy of each signal.
  function void drive_idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'b0;
    vif.paddr   = 16'h0000;
    vif.pwdata  = 32'h0;
    vif.pstrb   = 4'h0;
    vif.pprot   = 3'b000;
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite  <= 1'b0;
    vif.cb.paddr   <= 16'h0000;
    vif.cb.pwdata  <= 32'h0;
    vif.cb.pstrb   <= 4'h0;
    vif.cb.pprot   <= 3'b000;
  endfunction

  task access (bit wr, logic [15:0] addr, logic [31:0] wdata, logic [3:0] strb,
               output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    lock.get();
    @(vif.cb);
    vif.cb.paddr   <= addr;
    vif.cb.pwrite  <= wr;
    vif.cb.pwdata  <= wr ? wdata : 32'h0;
    vif.cb.pstrb   <= wr ? strb : 4'h0;
    vif.cb.pprot   <= 3'b000;
    vif.cb.psel    <= 1'b1;
    vif.cb.penable <= 1'b0;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    waited = 0;
    forever begin
      @(vif.cb);
      if (vif.cb.pready === 1'b1) break;
      waited++;
      if (waited >= max_wait) begin
        bnf_report::error("apb", $sformatf("no pready for %0d cycles at %04h", waited, addr));
        break;
      end
    end
    rdata  = vif.cb.prdata;
    slverr = (vif.cb.pslverr !== 1'b0);
    vif.cb.psel    <= 1'b0;
    vif.cb.penable <= 1'b0;
    if (wr) n_writes++;
    else n_reads++;
    if (slverr) n_slverr++;
    last_end_ns = $realtime;
    lock.put();
  endtask

  task write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb, output bit slverr);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, unused, slverr);
  endtask

  task read(logic [15:0] addr, output logic [31:0] data, output bit slverr);
    access (1'b0, addr, 32'h0, 4'h0, data, slverr);
  endtask

endclass
