// bnf_xor_test: tests of the stripe context store bnf_xor_store against bnf_xor_ref (the
// Cross-die XOR parity page). Two processes share the contexts: the accumulate process sends
// member sector streams to one context at a time (words in order, back to back or with random
// gaps, one in ten cut short; now and then a clear instead), the readout process reads sectors
// of contexts not being accumulated, with requests back to back and random xr_ready. Checks:
// every readout word against the model (zeros for an empty sector), a dropped write only for a
// context that had a stream cut short since its last clear, the empty flags at the end, and the
// whole store read out at the end.
//   +test=random  the mix above
//   +test=reset   the mix, then a reset at a random cycle under traffic: afterwards every
//                 sector reads zero, then the mix again
//   +test=rate    two back-to-back pages into one context, then its readout with xr_ready
//                 always high; MEASURE lines give the accumulate and readout rates
class bnf_xor_test #(
    int XOR_CTX = 4,
    int W = 128,
    int WORD_W = 10,
    int IW = 130
);
  typedef bit [W-1:0] word_t;
  typedef bnf_xor_ref#(XOR_CTX, W, IW) ref_t;

  virtual bnf_xor_tb_if #(
      .XOR_CTX(XOR_CTX),
      .W(W),
      .WORD_W(WORD_W)
  ) vif;
  ref_t model;
  int n_fail;
  int n_checks;
  int n_drops;
  int n_truncated;
  int n_streams;
  int n_readouts;
  bit acc_busy[XOR_CTX];
  int rd_busy[XOR_CTX];
  bit truncated[XOR_CTX];
  bit stop;
  // expected readouts in request order: context and words
  int exp_ctx[$];
  word_t exp_words[$][$];

  function new(
  virtual bnf_xor_tb_if #(
  .XOR_CTX(XOR_CTX),
  .W(W),
  .WORD_W(WORD_W)
  ) vif);
    this.vif = vif;
    model = new();
  endfunction

  function void fail(string msg);
    n_fail++;
    if (n_fail <= 10) $display("ERROR: %0t: %s", $time, msg);
  endfunction

  function word_t rand_word();
    word_t d;
    for (int i = 0; i < W; i += 32) d[i+:32] = $urandom;
    return d;
  endfunction

  task idle_inputs();
    vif.xa_valid = 1'b0;
    vif.xa_ctx = '0;
    vif.xa_sec = '0;
    vif.xa_word = '0;
    vif.xa_data = '0;
    vif.xr_req_valid = 1'b0;
    vif.xr_req_ctx = '0;
    vif.xr_req_sec = '0;
    vif.xr_ready = 1'b0;
    vif.xc_valid = 1'b0;
    vif.xc_ctx = '0;
  endtask

  task reset_dut();
    idle_inputs();
    vif.rst_n = 1'b0;
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    @(negedge vif.clk);
  endtask

  // Drops: a dropped write is a failed member's, so only after a stream cut short.
  task monitor_drops();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n && vif.xa_drop_valid) begin
        n_drops++;
        if (!truncated[vif.xa_drop_ctx]) begin
          fail($sformatf("write of context %0d dropped without a stream cut short", vif.xa_drop_ctx
               ));
        end
        model.broken[vif.xa_drop_ctx] = 1'b1;
      end
    end
  endtask

  // One sector stream of n words (n < IW: cut short) into sector s of context c.
  task stream(int c, int s, int n, bit gaps);
    for (int w = 0; w < n; w++) begin
      word_t d = rand_word();
      if (gaps) begin
        while ($urandom_range(
            3
        ) == 0) begin
          vif.xa_valid = 1'b0;
          @(negedge vif.clk);
        end
      end
      vif.xa_valid = 1'b1;
      vif.xa_ctx   = 4'(c);
      vif.xa_sec   = 3'(s);
      vif.xa_word  = WORD_W'(w);
      vif.xa_data  = d;
      model.accumulate(c, s, w, d);
      @(negedge vif.clk);
    end
    vif.xa_valid = 1'b0;
  endtask

  function int pick_ctx(bit for_readout);
    int cand[$];
    for (int c = 0; c < XOR_CTX; c++) begin
      if (for_readout ? !acc_busy[c] : (rd_busy[c] == 0)) cand.push_back(c);
    end
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  task acc_proc();
    while (!stop) begin
      int c = pick_ctx(1'b0);
      if (c < 0) begin
        @(negedge vif.clk);
        continue;
      end
      acc_busy[c] = 1'b1;
      if ($urandom_range(11) == 0) begin
        vif.xc_valid = 1'b1;
        vif.xc_ctx   = 4'(c);
        model.clear(c);
        truncated[c] = 1'b0;
        @(negedge vif.clk);
        vif.xc_valid = 1'b0;
      end else begin
        bit gaps = $urandom_range(1);
        int nsec = $urandom_range(1, 8);
        for (int k = 0; k < nsec; k++) begin
          int s = $urandom_range(7);
          int n = IW;
          if ($urandom_range(9) == 0) begin
            n = $urandom_range(1, IW - 1);
            truncated[c] = 1'b1;
            n_truncated++;
          end
          stream(c, s, n, gaps);
          n_streams++;
        end
      end
      // The store writes a word two cycles after its pulse, and reports a drop then.
      repeat (4) @(negedge vif.clk);
      acc_busy[c] = 1'b0;
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 20)) @(negedge vif.clk);
    end
  endtask

  task request(int c, int s);
    word_t q[$];
    vif.xr_req_valid = 1'b1;
    vif.xr_req_ctx   = 4'(c);
    vif.xr_req_sec   = 3'(s);
    rd_busy[c]++;
    while (1) begin
      bit taken = vif.xr_req_ready;
      @(negedge vif.clk);
      if (taken) break;
    end
    vif.xr_req_valid = 1'b0;
    model.readout(c, s, q);
    exp_ctx.push_back(c);
    exp_words.push_back(q);
    n_readouts++;
  endtask

  task rd_proc();
    while (!stop) begin
      int c = pick_ctx(1'b1);
      if (c < 0 || exp_ctx.size() >= 2) begin
        @(negedge vif.clk);
        continue;
      end
      request(c, $urandom_range(7));
      if ($urandom_range(2) == 0) repeat ($urandom_range(1, 30)) @(negedge vif.clk);
    end
  endtask

  // Collects readout words; xr_ready random, or always high with always_ready.
  bit always_ready;
  task collect_proc();
    int w = 0;
    forever begin
      vif.xr_ready = always_ready || ($urandom_range(3) != 0);
      @(posedge vif.clk);
      if (vif.rst_n && vif.xr_valid && vif.xr_ready) begin
        if (exp_ctx.size() == 0) begin
          fail("readout word without a request");
        end else begin
          int c = exp_ctx[0];
          if (!model.broken[c]) begin
            n_checks++;
            if (vif.xr_data !== exp_words[0][w]) begin
              fail($sformatf(
                   "context %0d readout word %0d: %h, expected %h",
                   c,
                   w,
                   vif.xr_data,
                   exp_words[0][w]
                   ));
            end
          end
          if (vif.xr_last !== (w == IW - 1))
            fail($sformatf("xr_last %b at word %0d", vif.xr_last, w));
          w++;
          if (w == IW) begin
            w = 0;
            void'(exp_ctx.pop_front());
            void'(exp_words.pop_front());
            rd_busy[c]--;
          end
        end
      end
      @(negedge vif.clk);
    end
  endtask

  task wait_readouts();
    int t = 0;
    while (exp_ctx.size() != 0 && t < 10000) begin
      @(negedge vif.clk);
      t++;
    end
    if (exp_ctx.size() != 0) fail("readouts did not complete");
  endtask

  task run_mix(int cycles);
    stop = 1'b0;
    fork
      acc_proc();
      rd_proc();
      begin
        repeat (cycles) @(negedge vif.clk);
        stop = 1'b1;
      end
    join
    wait_readouts();
  endtask

  // Reads every sector of every context and checks it against the model.
  task check_all();
    for (int c = 0; c < XOR_CTX; c++) begin
      for (int s = 0; s < 8; s++) begin
        if (vif.xs_empty[c*8+s] !== model.empty[c][s]) begin
          fail($sformatf("empty flag of context %0d sector %0d: %b", c, s, vif.xs_empty[c*8+s]));
        end
        request(c, s);
      end
    end
    wait_readouts();
  endtask

  task run_rate();
    int t0;
    int t1;
    vif.xc_valid = 1'b1;
    vif.xc_ctx   = 4'd0;
    model.clear(0);
    @(negedge vif.clk);
    vif.xc_valid = 1'b0;
    t0 = $time;
    for (int m = 0; m < 2; m++) for (int s = 0; s < 8; s++) stream(0, s, IW, 1'b0);
    t1 = $time;
    $display("MEASURE xor_accumulate_cycles_per_word %0.3f (%0d words, no stall by design)",
             real'(t1 - t0) / 10.0 / (16 * IW), 16 * IW);
    repeat (4) @(negedge vif.clk);
    always_ready = 1'b1;
    t0 = $time;
    for (int s = 0; s < 8; s++) request(0, s);
    wait_readouts();
    t1 = $time;
    $display("MEASURE xor_readout_cycles %0d for %0d words", (t1 - t0) / 10, 8 * IW);
    if ((t1 - t0) / 10 > 8 * IW + 32) fail("readout slower than one word per cycle");
    always_ready = 1'b0;
  endtask

  task run(string name);
    reset_dut();
    fork
      monitor_drops();
      collect_proc();
    join_none
    if (name == "rate") begin
      run_rate();
    end else begin
      run_mix(20000);
      if (name == "reset") begin
        int n0;
        stop = 1'b0;
        fork
          begin
            fork
              acc_proc();
              rd_proc();
            join
          end
          begin
            repeat ($urandom_range(200, 3000)) @(negedge vif.clk);
          end
        join_any
        disable fork;
        // Reset at once, mid-stream and mid-readout.
        idle_inputs();
        vif.rst_n = 1'b0;
        exp_ctx.delete();
        exp_words.delete();
        model.reset();
        for (int c = 0; c < XOR_CTX; c++) begin
          acc_busy[c]  = 1'b0;
          rd_busy[c]   = 0;
          truncated[c] = 1'b0;
        end
        repeat (3) @(negedge vif.clk);
        vif.rst_n = 1'b1;
        @(negedge vif.clk);
        fork
          monitor_drops();
          collect_proc();
        join_none
        n0 = n_checks;
        check_all();
        if (n_checks - n0 != XOR_CTX * 8 * IW) fail("not every word was checked after reset");
        run_mix(10000);
      end
    end
    check_all();
    $display(
        "MEASURE xor_store streams %0d (cut short %0d), readouts %0d, drops %0d, words checked %0d",
        n_streams, n_truncated, n_readouts, n_drops, n_checks);
    if (n_checks == 0) fail("nothing checked");
    if (bnf_chk_pkg::chk_errors != 0)
      fail($sformatf(
           "%0d checker failures, first: %s", bnf_chk_pkg::chk_errors, bnf_chk_pkg::chk_first_msg));
    if (n_fail == 0) $display("TEST PASSED: xor %s", name);
    else $display("TEST FAILED: xor %s: %0d errors", name, n_fail);
    $finish;
  endtask
endclass
