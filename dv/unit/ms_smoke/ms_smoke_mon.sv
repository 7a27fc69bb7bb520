// ms_smoke_mon: drives ms_res_ready and ms_wr_ready with random stalls and records every buffer
// write (per slot and word, with a count of writes per word) and every result.
class ms_smoke_mon;

  typedef struct {
    int ctx;
    bit ok;
    int iter;
    longint cycle;
  } res_t;

  virtual bnf_ms_smoke_if vif;
  int stall_pct;
  logic [AXI_DW-1:0] words[int][int];
  int writes[int][int];
  res_t results[$];
  longint cycle;

  function new(virtual bnf_ms_smoke_if vif, int stall_pct);
    this.vif       = vif;
    this.stall_pct = stall_pct;
    this.cycle     = 0;
  endfunction

  function void clear_slot(int slot);
    words.delete(slot);
    writes.delete(slot);
  endfunction

  task run();
    vif.ms_res_ready = 1'b0;
    vif.ms_wr_ready  = 1'b0;
    forever begin
      @(negedge vif.clk);
      cycle++;
      vif.ms_res_ready = ($urandom_range(99) >= stall_pct);
      vif.ms_wr_ready  = ($urandom_range(99) >= stall_pct);
      #1;
      if (vif.rst_n && vif.ms_wr_valid && vif.ms_wr_ready) begin
        int s;
        int w;
        s = int'(vif.ms_wr_slot);
        w = int'(vif.ms_wr_word);
        words[s][w] = vif.ms_wr_data;
        if (writes.exists(s) && writes[s].exists(w)) writes[s][w]++;
        else writes[s][w] = 1;
      end
      if (vif.rst_n && vif.ms_res_valid && vif.ms_res_ready) begin
        res_t r;
        r.ctx   = int'(vif.ms_res_ctx);
        r.ok    = vif.ms_res_ok;
        r.iter  = int'(vif.ms_res_iter);
        r.cycle = cycle;
        results.push_back(r);
      end
    end
  endtask
endclass
