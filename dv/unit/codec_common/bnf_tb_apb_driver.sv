// APB4 requester of the codec unit testbenches: one transfer at a time, setup phase then access
// phase until pready, driven at the falling edge and sampled SAMPLE_DLY later. Also watches the
// register file's code-table broadcast (rg_vif) and counts its writes, so that a test can tell
// whether a CTAB_DATA write reached the consumers.
class bnf_tb_apb_driver;
  // Register offsets ("Registers")
  localparam bit [15:0] A_ERR_STATUS = 16'h0208;
  localparam bit [15:0] A_CTAB_SEL = 16'h0640;
  localparam bit [15:0] A_CTAB_DATA = 16'h0644;
  localparam bit [15:0] A_CTAB_STATUS = 16'h0648;
  localparam int ERR_CTAB_REFUSED = 9;  // ERR_STATUS bit: code-table write refused
  localparam int MAX_WAIT = 16;  // cycles an access phase may wait for pready

  virtual bnf_tb_apb_if vif;
  virtual bnf_tb_ctab_if rg_vif;
  int unsigned n_bcast;  // broadcast writes seen from the register file
  bit [CODE_W-1:0] last_code;
  bit [CTAB_AW-1:0] last_addr;
  bit [31:0] last_data;
  int unsigned n_err;
  string first_err;

  function new(virtual bnf_tb_apb_if vif, virtual bnf_tb_ctab_if rg_vif);
    this.vif = vif;
    this.rg_vif = rg_vif;
  endfunction

  function void idle();
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite  = 1'($urandom_range(1));
    vif.paddr   = 16'($urandom());
    vif.pwdata  = $urandom();
    vif.pstrb   = 4'($urandom());
  endfunction

  // One transfer; returns pslverr, and the read data in rdata.
  task xfer(bit write, bit [15:0] addr, bit [31:0] wdata, output bit err, output bit [31:0] rdata);
    int unsigned waited = 0;
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = write ? 4'hF : 4'h0;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    #(SAMPLE_DLY);
    while (!vif.pready) begin
      waited++;
      if (waited > MAX_WAIT) begin
        n_err++;
        if (n_err == 1) first_err = $sformatf("APB: no pready on %h for %0d cycles", addr, waited);
        break;
      end
      @(negedge vif.clk);
      #(SAMPLE_DLY);
    end
    err   = vif.pslverr;
    rdata = vif.prdata;
    @(negedge vif.clk);
    idle();
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit err);
    bit [31:0] unused;
    xfer(1'b1, addr, data, err, unused);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit err);
    xfer(1'b0, addr, 32'($urandom()), err, data);
  endtask

  // Counts the register file's broadcast writes (sampled like the other components).
  task run();
    forever begin
      @(negedge rg_vif.clk);
      #(SAMPLE_DLY);
      if (rg_vif.rst_n && rg_vif.wr_valid === 1'b1) begin
        n_bcast++;
        last_code = rg_vif.wr_code;
        last_addr = rg_vif.wr_addr;
        last_data = rg_vif.wr_data;
      end
    end
  endtask
endclass
