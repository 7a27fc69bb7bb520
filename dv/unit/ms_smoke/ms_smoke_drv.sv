// ms_smoke_drv: drives the code-table broadcast, the job port and the LLR stream of a job, with
// random idle cycles between beats. Everything is driven after the falling clock edge and
// sampled one time unit later; a transfer happens at the next rising edge.
class ms_smoke_drv;

  virtual bnf_ms_smoke_if vif;
  int gap_pct;

  function new(virtual bnf_ms_smoke_if vif, int gap_pct);
    this.vif     = vif;
    this.gap_pct = gap_pct;
  endfunction

  task step();
    @(negedge vif.clk);
  endtask

  task idle();
    vif.ctab_wr_valid <= 1'b0;
    vif.ctab_wr_code  <= '0;
    vif.ctab_wr_addr  <= '0;
    vif.ctab_wr_data  <= '0;
    vif.ms_job_valid  <= 1'b0;
    vif.ms_job_soft   <= 1'b0;
    vif.ms_job_wb_slot <= '0;
    vif.ms_job_code   <= '0;
    vif.ms_job_ctx    <= '0;
    vif.sc_llr_valid  <= 1'b0;
    vif.sc_llr_data   <= '0;
    vif.sc_llr_last   <= 1'b0;
  endtask

  // Broadcast the image, header word 0 last (the code becomes usable with it).
  task load_code(ms_smoke_code c);
    for (int i = 1; i <= c.img.size(); i++) begin
      int a;
      a = i % c.img.size();
      step();
      vif.ctab_wr_valid = 1'b1;
      vif.ctab_wr_code  = 2'(c.index);
      vif.ctab_wr_addr  = CTAB_AW'(a);
      vif.ctab_wr_data  = c.img[a];
    end
    step();
    vif.ctab_wr_valid = 1'b0;
  endtask

  // Job handshake, then the N_b beats of its LLR stream.
  task send(ms_smoke_job j);
    step();
    vif.ms_job_valid   = 1'b1;
    vif.ms_job_soft    = j.is_soft;
    vif.ms_job_wb_slot = SLOT_W'(j.slot);
    vif.ms_job_code    = 2'(j.code.index);
    vif.ms_job_ctx     = SLOT_W'(j.ctx);
    #1;
    while (!vif.ms_job_ready) begin
      step();
      #1;
    end
    step();
    vif.ms_job_valid = 1'b0;
    for (int col = 0; col < j.code.n_b; col++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        vif.sc_llr_valid = 1'b0;
        step();
      end
      vif.sc_llr_valid = 1'b1;
      vif.sc_llr_data  = j.beat(col);
      vif.sc_llr_last  = (col == j.code.n_b - 1);
      #1;
      while (!vif.sc_llr_ready) begin
        step();
        #1;
      end
      step();
    end
    vif.sc_llr_valid = 1'b0;
    vif.sc_llr_last  = 1'b0;
  endtask
endclass
