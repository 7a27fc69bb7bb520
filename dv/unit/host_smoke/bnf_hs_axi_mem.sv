// bnf_hs_axi_mem: AXI4 slave memory model of the smoke test.
//
// A sparse byte memory answers the master's bursts with random ready, random latency and
// in-order responses; a write burst becomes visible when its last beat arrives. Address
// ranges can be marked to answer SLVERR: a read beat in a marked range, or a write burst
// touching one. Bursts longer than 16 beats or crossing 4 KiB fail the test. At a 64-bit port
// a completion entry is two writes, and the one with the phase bit (words 0-1) must come only
// after the OKAY response of the entry's words 2-3: otherwise the test fails.
class bnf_hs_axi_mem;


  typedef struct {
    logic [AXI_IDW-1:0] id;
    logic [AXI_AW-1:0]  addr;
    int                 len;
  } burst_t;

  typedef struct {
    longint lo;
    longint hi;
  } range_t;

  virtual bnf_hs_axi_if       vif;
  byte unsigned               mem[longint];
  burst_t                     ar_q               [$];
  burst_t                     aw_q               [$];
  burst_t                     b_q                [$];
  logic                 [1:0] b_resp_q           [$];
  int unsigned                b_delay_q          [$];
  range_t                     rd_err             [$];
  range_t                     wr_err             [$];
  int unsigned                n_wr_bursts;
  int unsigned                n_rd_bursts;
  int unsigned                ready_pct;
  int unsigned                max_lat;
  int                         w_beat;
  realtime                    last_aw4_time;
  // Completion entries (by address of words 2-3) whose first write has had its OKAY response.
  bit                         cpl_hi_ok[longint];
  int unsigned                n_cpl_split;
  byte unsigned               w_pend[longint];

  function new(virtual bnf_hs_axi_if vif);
    this.vif       = vif;
    this.ready_pct = 70;
    this.max_lat   = 12;
    this.w_beat    = 0;
  endfunction

  function automatic bit in_ranges(ref range_t rs[$], input longint a);
    foreach (rs[i]) begin
      if (a >= rs[i].lo && a < rs[i].hi) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic byte unsigned rd8(longint a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function automatic void wr32(longint a, logic [31:0] v);
    for (int i = 0; i < 4; i++) mem[a+i] = v[i*8+:8];
  endfunction

  function automatic logic [31:0] rd32(longint a);
    logic [31:0] v;
    for (int i = 0; i < 4; i++) v[i*8+:8] = rd8(a + i);
    return v;
  endfunction

  function automatic void check_burst(logic [AXI_AW-1:0] a, logic [7:0] len, string what);
    longint last;
    last = longint'(a) + (int'(len) + 1) * SW - 1;
    if (len > 8'd15 || (last >> 12) != (longint'(a) >> 12) || a[$clog2(SW)-1:0] != 0) begin
      $display("TEST FAILED: %s: illegal %s burst at %h, len %0d", TEST_NAME, what, a, len);
      $fatal(1, "test failed");
    end
  endfunction

  function automatic void add_rd_err(longint lo, longint hi);
    rd_err.push_back('{lo, hi});
  endfunction

  function automatic void add_wr_err(longint lo, longint hi);
    wr_err.push_back('{lo, hi});
  endfunction

  task automatic run();
    vif.awready <= 1'b0;
    vif.wready  <= 1'b0;
    vif.bvalid  <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid  <= 1'b0;
    fork
      run_ar();
      run_r();
      run_aw();
      run_w();
      run_b();
    join_none
  endtask

  task automatic run_ar();
    forever begin
      @(negedge vif.clk);
      vif.arready <= ($urandom_range(99) < ready_pct);
      #0.2;
      if (vif.arvalid && vif.arready) begin
        check_burst(vif.araddr, vif.arlen, "read");
        ar_q.push_back('{vif.arid, vif.araddr, int'(vif.arlen) + 1});
        n_rd_bursts++;
      end
    end
  endtask

  // Read data: one burst at a time, after a random latency; beats with random gaps.
  task automatic run_r();
    burst_t              b;
    int                  beat;
    logic   [AXI_DW-1:0] d;
    bit                  err;
    forever begin
      @(negedge vif.clk);
      if (ar_q.size() == 0) continue;
      b = ar_q.pop_front();
      repeat ($urandom_range(max_lat)) @(negedge vif.clk);
      beat = 0;
      while (beat < b.len) begin
        if ($urandom_range(99) < 80) begin
          for (int i = 0; i < SW; i++) d[i*8+:8] = rd8(longint'(b.addr) + beat * SW + i);
          vif.rvalid <= 1'b1;
          vif.rid    <= b.id;
          vif.rdata  <= d;
          // Read errors are answered per beat.
          err = in_ranges(rd_err, longint'(b.addr) + beat * SW);
          vif.rresp <= err ? 2'b10 : 2'b00;
          vif.rlast <= (beat == b.len - 1);
          #0.2;
          while (!vif.rready) begin
            @(negedge vif.clk);
            #0.2;
          end
          beat++;
          @(negedge vif.clk);
          vif.rvalid <= 1'b0;
        end else begin
          vif.rvalid <= 1'b0;
          @(negedge vif.clk);
        end
      end
      vif.rvalid <= 1'b0;
    end
  endtask

  task automatic run_aw();
    forever begin
      @(negedge vif.clk);
      vif.awready <= ($urandom_range(99) < ready_pct);
      #0.2;
      if (vif.awvalid && vif.awready) begin
        check_burst(vif.awaddr, vif.awlen, "write");
        aw_q.push_back('{vif.awid, vif.awaddr, int'(vif.awlen) + 1});
        // The first write of a completion entry: the whole entry at 128 bits, words 2-3 at 64.
        if (vif.awid == 4'd4 && vif.awaddr[3] == (SW == 8)) last_aw4_time = $realtime;
        if (vif.awid == 4'd4 && SW == 8 && vif.awaddr[3] == 1'b0) begin
          if (!cpl_hi_ok.exists(longint'(vif.awaddr) + 8)) begin
            $display("TEST FAILED: %s: completion phase half at %h before its words 2-3",
                     TEST_NAME, vif.awaddr);
            $fatal(1, "test failed");
          end
          cpl_hi_ok.delete(longint'(vif.awaddr) + 8);
          n_cpl_split++;
        end
        n_wr_bursts++;
      end
    end
  endtask

  // Write data: beats consumed in AW order; the memory is written with the strobes.
  task automatic run_w();
    burst_t b;
    int     beat;
    bit     err;
    forever begin
      @(negedge vif.clk);
      vif.wready <= ($urandom_range(99) < ready_pct) && (aw_q.size() != 0);
      #0.2;
      if (vif.wvalid && vif.wready) begin
        b = aw_q[0];
        beat = w_beat;
        for (int i = 0; i < SW; i++) begin
          if (vif.wstrb[i]) w_pend[longint'(b.addr)+beat*SW+i] = vif.wdata[i*8+:8];
        end
        if (vif.wlast !== (beat == b.len - 1)) begin
          $display("TEST FAILED: %s: wlast %0b on beat %0d of %0d", TEST_NAME, vif.wlast, beat,
                   b.len);
          $fatal(1, "test failed");
        end
        w_beat++;
        if (w_beat == b.len) begin
          // A burst becomes visible as a whole.
          foreach (w_pend[a]) mem[a] = w_pend[a];
          w_pend.delete();
          w_beat = 0;
          void'(aw_q.pop_front());
          err = 1'b0;
          for (int k = 0; k < b.len; k++) begin
            if (in_ranges(wr_err, longint'(b.addr) + k * SW)) err = 1'b1;
          end
          b_q.push_back(b);
          b_resp_q.push_back(err ? 2'b10 : 2'b00);
        end
      end
    end
  endtask

  task automatic run_b();
    burst_t b;
    logic [1:0] resp;
    forever begin
      @(negedge vif.clk);
      if (b_q.size() == 0) continue;
      b    = b_q.pop_front();
      resp = b_resp_q.pop_front();
      repeat ($urandom_range(max_lat)) @(negedge vif.clk);
      vif.bvalid <= 1'b1;
      vif.bid    <= b.id;
      vif.bresp  <= resp;
      #0.2;
      while (!vif.bready) begin
        @(negedge vif.clk);
        #0.2;
      end
      if (b.id == 4'd4 && SW == 8 && b.addr[3] == 1'b1 && resp == 2'b00) begin
        cpl_hi_ok[longint'(b.addr)] = 1'b1;
      end
      @(negedge vif.clk);
      vif.bvalid <= 1'b0;
    end
  endtask

endclass
