// bnf_hs_dma_req: DMA-side AXI requesters (dh reads, ds writes) of the smoke test.
//
// Issues read bursts with IDs 5-10 over a region the test filled with a known pattern and
// checks every returned beat, and write bursts with IDs 11-15 whose data the test checks in
// memory afterwards. Bursts are legal: at most 16 beats, never across 4 KiB.
class bnf_hs_dma_req;


  typedef struct {
    logic [AXI_IDW-1:0] id;
    longint             addr;
    int                 len;
  } burst_t;

  virtual bnf_hs_unit_if vif;
  burst_t                rd_b        [$];
  burst_t                rd_pend     [$];
  burst_t                wr_b        [$];
  burst_t                w_q         [$];
  int unsigned           n_r_beats;
  int unsigned           n_b;
  int unsigned           errors;
  string                 first_error;

  function new(virtual bnf_hs_unit_if vif);
    this.vif    = vif;
    this.errors = 0;
    this.n_b    = 0;
    this.n_r_beats = 0;
  endfunction

  function automatic void add_read(int id, longint addr, int len);
    rd_b.push_back('{4'(id), addr, len});
  endfunction

  function automatic void add_write(int id, longint addr, int len);
    wr_b.push_back('{4'(id), addr, len});
  endfunction

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("dma stub error: %s", msg);
  endfunction

  task automatic run();
    vif.dh_ar_valid <= 1'b0;
    vif.dh_r_ready  <= 1'b0;
    vif.ds_aw_valid <= 1'b0;
    vif.ds_w_valid  <= 1'b0;
    vif.ds_b_ready  <= 1'b0;
    fork
      run_ar();
      run_r();
      run_aw();
      run_w();
      run_b();
    join_none
  endtask

  task automatic run_ar();
    burst_t b;
    forever begin
      @(negedge vif.clk);
      if (rd_b.size() == 0) continue;
      b = rd_b.pop_front();
      vif.dh_ar_valid <= 1'b1;
      vif.dh_ar_id    <= b.id;
      vif.dh_ar_addr  <= b.addr[AXI_AW-1:0];
      vif.dh_ar_len   <= 8'(b.len - 1);
      rd_pend.push_back(b);
      #0.2;
      while (!vif.dh_ar_ready) begin
        @(negedge vif.clk);
        #0.2;
      end
      @(negedge vif.clk);
      vif.dh_ar_valid <= 1'b0;
    end
  endtask

  // R beats of one ID arrive in order, burst after burst.
  task automatic run_r();
    int beat_by_id[int];
    logic [AXI_DW-1:0] exp;
    int idx;
    int id;
    int beat;
    forever begin
      @(negedge vif.clk);
      vif.dh_r_ready <= ($urandom_range(99) < 70);
      #0.2;
      if (!(vif.dh_r_valid && vif.dh_r_ready)) continue;
      id  = vif.dh_r_id;
      idx = -1;
      foreach (rd_pend[i]) begin
        if (idx < 0 && rd_pend[i].id == id) idx = i;
      end
      if (idx < 0) begin
        fail($sformatf("R beat with ID %0d and no burst", id));
        continue;
      end
      if (!beat_by_id.exists(id)) beat_by_id[id] = 0;
      beat = beat_by_id[id];
      for (int i = 0; i < SW; i++) exp[i*8+:8] = dma_rd_pat(rd_pend[idx].addr + beat * SW + i);
      if (vif.dh_r_data !== exp) fail($sformatf("R data %h expected %h", vif.dh_r_data, exp));
      if (vif.dh_r_resp !== 2'b00) fail("R resp not OKAY");
      if (vif.dh_r_last !== (beat == rd_pend[idx].len - 1)) fail("R last");
      n_r_beats++;
      beat_by_id[id] = beat + 1;
      if (beat + 1 == rd_pend[idx].len) begin
        rd_pend.delete(idx);
        beat_by_id[id] = 0;
      end
    end
  endtask

  task automatic run_aw();
    burst_t b;
    forever begin
      @(negedge vif.clk);
      if (wr_b.size() == 0) continue;
      b = wr_b.pop_front();
      vif.ds_aw_valid <= 1'b1;
      vif.ds_aw_id    <= b.id;
      vif.ds_aw_addr  <= b.addr[AXI_AW-1:0];
      vif.ds_aw_len   <= 8'(b.len - 1);
      w_q.push_back(b);
      #0.2;
      while (!vif.ds_aw_ready) begin
        @(negedge vif.clk);
        #0.2;
      end
      @(negedge vif.clk);
      vif.ds_aw_valid <= 1'b0;
    end
  endtask

  task automatic run_w();
    burst_t b;
    logic [AXI_DW-1:0] d;
    forever begin
      @(negedge vif.clk);
      vif.ds_w_valid <= 1'b0;
      if (w_q.size() == 0) continue;
      b = w_q.pop_front();
      for (int k = 0; k < b.len; k++) begin
        for (int i = 0; i < SW; i++) d[i*8+:8] = dma_wr_pat(b.addr + k * SW + i);
        vif.ds_w_valid <= 1'b1;
        vif.ds_w_data  <= d;
        vif.ds_w_strb  <= '1;
        vif.ds_w_last  <= (k == b.len - 1);
        #0.2;
        while (!vif.ds_w_ready) begin
          @(negedge vif.clk);
          #0.2;
        end
        @(negedge vif.clk);
        vif.ds_w_valid <= 1'b0;
      end
    end
  endtask

  task automatic run_b();
    forever begin
      @(negedge vif.clk);
      vif.ds_b_ready <= ($urandom_range(99) < 70);
      #0.2;
      if (vif.ds_b_valid && vif.ds_b_ready) begin
        if (vif.ds_b_id < 11) fail($sformatf("B with ID %0d routed to ds", vif.ds_b_id));
        n_b++;
      end
    end
  endtask

endclass
