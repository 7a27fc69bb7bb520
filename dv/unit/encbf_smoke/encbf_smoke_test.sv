// encbf_smoke_test: smoke test of bnf_ldpc_enc and bnf_ldpc_bf against the small
// behavioural model encbf_code_model. Per resident code: encoder jobs (parity against the
// model, H*c = 0, write count), the encoder's cycles per codeword back to back, bit-flip jobs
// with 0 to many bit errors kept two in flight (ok, iter, flips, written-back words, nothing
// written on failure or without flips), an iteration-limit case, and the bit-flip cycles of a
// clean codeword and of one pass (code 0, no stalls). Random stalls on every buffer handshake
// and on the result ready elsewhere.
class encbf_smoke_test;
  virtual encbf_ctl_if vif;
  virtual encbf_buf_if enc_bif;
  virtual encbf_buf_if bf_bif;
  encbf_code_model m[NUM_CODES];
  encbf_slot_mem mem;
  encbf_ctab_drv ctab;
  string fails[$];
  int n_checks;
  // bit-flip configuration (the Codec page, "Default settings")
  int max_iter = 30;
  int thr_w[3] = '{64, 24, 8};
  int thr_t[4] = '{4, 3, 3, 2};
  // encoder done and bit-flip result records
  int enc_done_slot[$];
  int enc_done_tag[$];
  longint unsigned enc_done_cyc[$];
  int res_ctx[$];
  int res_ok[$];
  int res_iter[$];
  int res_flips[$];
  longint unsigned res_cyc[$];
  longint unsigned bf_acc_cyc;
  int unsigned res_stall_pct = 20;

  function new(virtual encbf_ctl_if vif, virtual encbf_buf_if enc_bif, virtual encbf_buf_if bf_bif);
    this.vif = vif;
    this.enc_bif = enc_bif;
    this.bf_bif = bf_bif;
    mem = new(20, 4);
    ctab = new(vif);
  endfunction

  function void fail(string msg);
    if (fails.size() < 20) $display("smoke: FAIL %s", msg);
    fails.push_back(msg);
  endfunction

  function void check(bit cond, string msg);
    n_checks++;
    if (!cond) fail(msg);
  endfunction

  function void rand_cw_info(encbf_code_model cm, ref colv_t info[]);
    info = new[cm.k_b];
    foreach (info[j]) begin
      for (int k = 0; k < Z_MAX; k += 32) info[j][k+:32] = $urandom();
      info[j] &= cm.zmask();
    end
  endfunction

  // Monitors: encoder done (always ready) and bit-flip results (random ready). Drive at the
  // falling edge, sample one time unit later (the transfer completes at the next rising edge).
  task monitors();
    fork
      forever begin
        @(negedge vif.clk);
        vif.enc_done_ready = 1'b1;
        #1;
        if (vif.enc_done_valid && vif.enc_done_ready) begin
          enc_done_slot.push_back(int'(vif.enc_done_slot));
          enc_done_tag.push_back(int'(vif.enc_done_tag));
          enc_done_cyc.push_back(vif.cycle);
        end
      end
      forever begin
        encbf_stall st = new(res_stall_pct);
        @(negedge vif.clk);
        st.pct = res_stall_pct;
        vif.bf_res_ready = !st.stall();
        #1;
        if (vif.bf_res_valid && vif.bf_res_ready) begin
          res_ctx.push_back(int'(vif.bf_res_ctx));
          res_ok.push_back(int'(vif.bf_res_ok));
          res_iter.push_back(int'(vif.bf_res_iter));
          res_flips.push_back(int'(vif.bf_res_flips));
          res_cyc.push_back(vif.cycle);
        end
      end
    join_none
  endtask

  task enc_submit(int slot, int code, int tag);
    @(negedge vif.clk);
    vif.enc_job_valid = 1'b1;
    vif.enc_job_slot  = SLOT_W'(slot);
    vif.enc_job_code  = 2'(code);
    vif.enc_job_tag   = TAG_W'(tag);
    #1;
    while (!vif.enc_job_ready) begin
      @(negedge vif.clk);
      #1;
    end
    @(negedge vif.clk);
    vif.enc_job_valid = 1'b0;
  endtask

  task bf_submit(int slot, int code);
    @(negedge vif.clk);
    vif.bf_job_valid = 1'b1;
    vif.bf_job_slot  = SLOT_W'(slot);
    vif.bf_job_code  = 2'(code);
    vif.bf_job_ctx   = SLOT_W'(slot);
    #1;
    while (!vif.bf_job_ready) begin
      @(negedge vif.clk);
      #1;
    end
    bf_acc_cyc = vif.cycle;
    @(negedge vif.clk);
    vif.bf_job_valid = 1'b0;
  endtask

  // Bit-flip latency: one job alone, no stalls, a buffer latency of one to two cycles; the
  // cycles from the job transfer to the result transfer. The result is checked against the
  // model as well.
  task bf_latency(int code, int nerr, int limit, output longint lat);
    encbf_code_model cm = m[code];
    colv_t info[];
    colv_t cw[];
    colv_t out[];
    bit used[int];
    int it;
    int fl;
    bit ok;
    rand_cw_info(cm, info);
    cm.encode(info, cw);
    for (int e = 0; e < nerr; e++) begin
      int b;
      do b = $urandom_range(cm.n_b * cm.z - 1); while (used.exists(b));
      used[b] = 1'b1;
      cw[b/cm.z][b%cm.z] ^= 1'b1;
    end
    ok = cm.bf_decode(cw, limit, thr_w, thr_t, it, fl, out);
    mem.put_cw(0, cw, cm.z_log2);
    mem.stall_pct = 0;
    mem.lat_max = 1;
    res_stall_pct = 0;
    vif.cfg_bf_max_iter = 6'(limit);
    res_ctx.delete();
    res_ok.delete();
    res_iter.delete();
    res_flips.delete();
    res_cyc.delete();
    bf_submit(0, code);
    wait (res_ctx.size() == 1);
    lat = longint'(res_cyc[0] - bf_acc_cyc);
    check(res_ok[0] == ok && res_iter[0] == it && res_flips[0] == fl, $sformatf(
          "bf latency code %0d (%0d errors, limit %0d): ok %0d iter %0d flips %0d, exp %0d %0d %0d",
          code,
          nerr,
          limit,
          res_ok[0],
          res_iter[0],
          res_flips[0],
          ok,
          it,
          fl
          ));
    vif.cfg_bf_max_iter = 6'(max_iter);
    mem.stall_pct = 20;
    mem.lat_max = 4;
    res_stall_pct = 20;
  endtask

  // Encoder: n jobs one after the other, each checked against the model.
  task enc_jobs(int code, int n);
    encbf_code_model cm = m[code];
    for (int r = 0; r < n; r++) begin
      colv_t info[];
      colv_t exp_cw[];
      colv_t got[];
      colv_t syn[];
      colv_t junk[];
      int slot = $urandom_range(BUF_SLOTS - 1);
      int tag = $urandom_range(NUM_TAGS - 1);
      int wr0;
      rand_cw_info(cm, info);
      cm.encode(info, exp_cw);
      cm.syndrome(exp_cw, syn);
      check(cm.weight(syn) == 0, $sformatf("model: code %0d: encoded codeword has H*c != 0", code));
      // Parity columns start as junk so that every parity word must be written.
      junk = new[cm.n_b];
      foreach (junk[j]) junk[j] = (j < cm.k_b) ? info[j] : ~colv_t'(0) & cm.zmask();
      mem.put_cw(slot, junk, cm.z_log2);
      wr0 = mem.writes[slot];
      enc_submit(slot, code, tag);
      wait (enc_done_slot.size() != 0);
      check(enc_done_slot[0] == slot && enc_done_tag[0] == tag, $sformatf(
            "enc code %0d: done slot %0d tag %0d, expected %0d %0d",
            code,
            enc_done_slot[0],
            enc_done_tag[0],
            slot,
            tag
            ));
      void'(enc_done_slot.pop_front());
      void'(enc_done_tag.pop_front());
      void'(enc_done_cyc.pop_front());
      mem.get_cw(slot, cm.n_b, cm.z_log2, got);
      for (int j = 0; j < cm.n_b; j++) begin
        check(got[j] == exp_cw[j], $sformatf(
              "enc code %0d job %0d: column %0d is %h, expected %h", code, r, j, got[j], exp_cw[j]
              ));
      end
      cm.syndrome(got, syn);
      check(cm.weight(syn) == 0, $sformatf("enc code %0d job %0d: H*c != 0", code, r));
      check(mem.writes[slot] - wr0 == (cm.m_b * cm.z) / AXI_DW, $sformatf(
            "enc code %0d: %0d words written, expected %0d",
            code,
            mem.writes[slot] - wr0,
            (cm.m_b * cm.z) / AXI_DW
            ));
    end
  endtask

  // Encoder throughput: n jobs back to back, no stalls, a buffer latency of one to two cycles.
  task enc_rate(int code, int n, output real per_cw);
    encbf_code_model cm = m[code];
    mem.stall_pct = 0;
    mem.lat_max   = 1;
    fork
      for (int r = 0; r < n; r++) begin
        colv_t info[];
        rand_cw_info(cm, info);
        mem.put_cw(r, info, cm.z_log2);
        enc_submit(r, code, r);
      end
    join
    wait (enc_done_slot.size() == n);
    per_cw = real'(enc_done_cyc[n-1] - enc_done_cyc[0]) / real'(n - 1);
    enc_done_slot.delete();
    enc_done_tag.delete();
    enc_done_cyc.delete();
    mem.stall_pct = 20;
    mem.lat_max   = 4;
  endtask

  // Bit-flip: one job per entry of nerr, submitted as fast as the decoder takes them.
  task bf_jobs(int code, int nerr[$], string what);
    encbf_code_model cm = m[code];
    int slots[$];
    bit exp_ok[$];
    int exp_iter[$];
    int exp_flips[$];
    colv_t exp_slot[$][];
    int exp_writes[$];
    int n = nerr.size();
    bit used[int];
    for (int r = 0; r < n; r++) begin
      colv_t info[];
      colv_t cw[];
      colv_t out[];
      int it;
      int fl;
      bit ok;
      int slot = (r * 7 + 3) % BUF_SLOTS;
      rand_cw_info(cm, info);
      cm.encode(info, cw);
      used.delete();
      for (int e = 0; e < nerr[r]; e++) begin
        int b;
        do b = $urandom_range(cm.n_b * cm.z - 1); while (used.exists(b));
        used[b] = 1'b1;
        cw[b/cm.z][b%cm.z] ^= 1'b1;
      end
      ok = cm.bf_decode(cw, max_iter, thr_w, thr_t, it, fl, out);
      slots.push_back(slot);
      exp_ok.push_back(ok);
      exp_iter.push_back(it);
      exp_flips.push_back(fl);
      // Expected slot contents: the decoded information part on success with flips.
      if (ok && fl != 0) begin
        for (int j = cm.k_b; j < cm.n_b; j++) out[j] = cw[j];
        exp_slot.push_back(out);
        exp_writes.push_back((cm.k_b * cm.z) / AXI_DW);
      end else begin
        exp_slot.push_back(cw);
        exp_writes.push_back(0);
      end
      mem.put_cw(slot, cw, cm.z_log2);
      mem.writes[slot] = 0;
    end
    res_ctx.delete();
    res_ok.delete();
    res_iter.delete();
    res_flips.delete();
    for (int r = 0; r < n; r++) bf_submit(slots[r], code);
    wait (res_ctx.size() == n);
    begin
      string sum = "";
      foreach (exp_ok[i])
      sum = {sum, $sformatf(" %0d:%0d/%0d/%0d", nerr[i], exp_ok[i], exp_iter[i], exp_flips[i])};
      $display("smoke: bf code %0d %s errors:ok/iter/flips%s", code, what, sum);
    end
    for (int q = 0; q < n; q++) begin
      int r = -1;
      colv_t got[];
      foreach (slots[i]) if (slots[i] == res_ctx[q]) r = i;
      if (r < 0) begin
        fail($sformatf("bf code %0d: result for unknown ctx %0d", code, res_ctx[q]));
        continue;
      end
      check(res_ok[q] == exp_ok[r] && res_iter[q] == exp_iter[r] && res_flips[q] == exp_flips[r],
            $sformatf(
            "bf code %0d %s job %0d (%0d errors): ok %0d iter %0d flips %0d, expected %0d %0d %0d",
            code,
            what,
            r,
            nerr[r],
            res_ok[q],
            res_iter[q],
            res_flips[q],
            exp_ok[r],
            exp_iter[r],
            exp_flips[r]
            ));
      check(mem.writes[slots[r]] == exp_writes[r], $sformatf(
            "bf code %0d %s job %0d: %0d words written, expected %0d",
            code,
            what,
            r,
            mem.writes[slots[r]],
            exp_writes[r]
            ));
      mem.get_cw(slots[r], cm.n_b, cm.z_log2, got);
      for (int j = 0; j < cm.n_b; j++) begin
        check(got[j] == exp_slot[r][j], $sformatf(
              "bf code %0d %s job %0d: slot column %0d differs", code, what, r, j));
      end
    end
  endtask

  task run();
    string err;
    real   per_cw;
    vif.ctab_wr_valid = 1'b0;
    vif.enc_job_valid = 1'b0;
    vif.bf_job_valid = 1'b0;
    vif.enc_done_ready = 1'b1;
    vif.bf_res_ready = 1'b1;
    vif.cfg_bf_max_iter = 6'(max_iter);
    vif.cfg_bf_thr_w = {16'(thr_w[2]), 16'(thr_w[1]), 16'(thr_w[0])};
    vif.cfg_bf_thr_t = {3'(thr_t[3]), 3'(thr_t[2]), 3'(thr_t[1]), 3'(thr_t[0])};
    for (int c = 0; c < NUM_CODES; c++) begin
      m[c] = new();
      err  = m[c].load($sformatf("dv/tests/cases/codes_%s_%0d.hex", CFG_NAME, c));
      if (err != "") begin
        fail(err);
        return;
      end
    end
    $display("smoke: images read");
    fork
      mem.serve_read(enc_bif, "enc");
      mem.serve_write(enc_bif, "enc");
      mem.serve_read(bf_bif, "bf");
      mem.serve_write(bf_bif, "bf");
    join_none
    monitors();
    $display("smoke: waiting for reset");
    wait (vif.rst_n === 1'b1);
    for (int c = 0; c < NUM_CODES; c++) ctab.load(m[c], c);
    $display("smoke: %0d codes loaded at cycle %0d", NUM_CODES, vif.cycle);
    repeat (4) @(posedge vif.clk);
    for (int c = 0; c < NUM_CODES; c++) begin
      int nerr[$];
      enc_jobs(c, 4);
      $display("smoke: code %0d encoder jobs done at cycle %0d", c, vif.cycle);
      enc_rate(c, 6, per_cw);
      if (CFG_NAME == "enterprise")
        $display(
            "MEASURE enc_cycles_per_cw %0d code %0d (%s) target <= 330",
            int'(per_cw + 0.5),
            c,
            CFG_NAME
        );
      else $display("MEASURE enc_cycles_per_cw %0d code %0d (%s)", int'(per_cw + 0.5), c, CFG_NAME);
      if (CFG_NAME == "enterprise") check(per_cw <= 330.0, "encoder above 330 cycles per codeword");
      nerr = '{0, 1, 3, 8, 0, 20, 12, 5, 20, 2};
      bf_jobs(c, nerr, "sparse");
      $display("smoke: code %0d sparse decodes done at cycle %0d", c, vif.cycle);
      nerr = '{400, 0, 60};
      bf_jobs(c, nerr, "heavy");
      if (c == 0) begin
        longint lat0;
        longint lat1;
        longint lat3;
        bf_latency(c, 0, max_iter, lat0);
        bf_latency(c, 400, 1, lat1);
        bf_latency(c, 400, 3, lat3);
        $display("MEASURE bf_clean_cycles %0d code %0d (%s)", lat0, c, CFG_NAME);
        $display("MEASURE bf_pass_cycles %0d code %0d (%s)", (lat3 - lat1) / 2, c, CFG_NAME);
        $display("MEASURE bf_one_pass_fail_cycles %0d code %0d (%s)", lat1, c, CFG_NAME);
      end
    end
    // Iteration limit: heavy errors with a limit of 2, and a limit of 0.
    begin
      int nerr[$] = '{40, 300, 25};
      max_iter = 2;
      vif.cfg_bf_max_iter = 6'(max_iter);
      bf_jobs(0, nerr, "limit2");
      max_iter = 0;
      vif.cfg_bf_max_iter = 6'(max_iter);
      nerr = '{30, 0};
      bf_jobs(0, nerr, "limit0");
      max_iter = 30;
      vif.cfg_bf_max_iter = 6'(max_iter);
    end
    foreach (mem.errors[i]) fail(mem.errors[i]);
  endtask
endclass
