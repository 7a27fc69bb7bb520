// ms_smoke_test: smoke test of bnf_ldpc_ms against the reference model.
//
// Loads every resident code of the configuration, runs directed jobs (clean, sparse, heavy,
// soft, iteration limit, a clean codeword beside a noisy one, every code) with random gaps on the
// LLR stream and random stalls on the result and write ports, and checks each result (ok, iter)
// and each written-back word against the model (a stop at the iteration limit writes its final
// hard decisions back as a success does); register writes while jobs run must not reach them.
// Then it measures the edge-update rate over one iteration span with two codewords in flight
// (and with one), from the decoder's own counters.
class ms_smoke_test;

  virtual bnf_ms_smoke_if vif;
  ms_smoke_drv drv;
  ms_smoke_mon mon;
  ms_smoke_code codes[$];
  ms_smoke_job pending[int];
  string fail_reason;
  int next_id;
  int checked;
  int max_iter;

  function new(virtual bnf_ms_smoke_if vif);
    this.vif = vif;
    drv = new(vif, 20);
    mon = new(vif, 25);
    fail_reason = "";
    next_id = 0;
    checked = 0;
  endfunction

  function void fail(string why);
    if (fail_reason == "") fail_reason = why;
  endfunction

  // Decoder registers and model settings together (only while the decoder is idle).
  function void set_cfg(int iter_max, int offset, int hard_mag, int soft_mag[4]);
    max_iter = iter_max;
    vif.cfg_ms_max_iter = 6'(iter_max);
    vif.cfg_ms_offset = 3'(offset);
    vif.cfg_ms_hard_mag = 7'(hard_mag);
    for (int i = 0; i < 4; i++) vif.cfg_ms_soft_mag[7*i+:7] = 7'(soft_mag[i]);
    bnf_model_pkg::bnf_m_set_cfg(8, iter_max);
    bnf_model_pkg::bnf_m_set_cfg(9, offset);
    bnf_model_pkg::bnf_m_set_cfg(10, hard_mag);
    for (int i = 0; i < 4; i++) bnf_model_pkg::bnf_m_set_cfg(11 + i, soft_mag[i]);
  endfunction

  function ms_smoke_job make_job(int code_idx, bit is_soft, int nerr);
    ms_smoke_job j;
    int id;
    id = next_id++;
    j  = new(codes[code_idx], is_soft, id % BUF_SLOTS, (id * 5 + 3) % BUF_SLOTS, nerr, 1000 + id);
    j.prepare();
    return j;
  endfunction

  task issue(ms_smoke_job j);
    if (pending.exists(j.ctx)) begin
      fail($sformatf("test reuses ctx %0d while in flight", j.ctx));
      return;
    end
    mon.clear_slot(j.slot);
    pending[j.ctx] = j;
    drv.send(j);
  endtask

  function void check(ms_smoke_mon::res_t r);
    ms_smoke_job j;
    if (!pending.exists(r.ctx)) begin
      fail($sformatf("result for ctx %0d, which is not in flight", r.ctx));
      return;
    end
    j = pending[r.ctx];
    pending.delete(r.ctx);
    checked++;
    if ($test$plusargs("verbose")) begin
      $display("ms_smoke: code %0d %s nerr %0d: ok %0d iter %0d (model %0d %0d), cycle %0d",
               j.code.index, j.is_soft ? "soft" : "hard", j.nerr, r.ok, r.iter, j.exp_ok,
               j.exp_iter, r.cycle);
    end
    if (r.ok != j.exp_ok || r.iter != j.exp_iter) begin
      fail($sformatf(
           "code %0d %s nerr %0d seed %0d: ok %0d iter %0d, model ok %0d iter %0d",
           j.code.index,
           j.is_soft ? "soft" : "hard",
           j.nerr,
           j.seed,
           r.ok,
           r.iter,
           j.exp_ok,
           j.exp_iter
           ));
      return;
    end
    // a decode that ends at the iteration limit writes its final hard decisions back, as a
    // success does; one that was not decoded (no iteration) writes nothing
    if (!j.exp_ok && j.exp_iter == 0) begin
      if (mon.writes.exists(j.slot)) begin
        fail($sformatf("undecoded job (seed %0d) wrote to slot %0d", j.seed, j.slot));
      end
      return;
    end
    for (int w = 0; w < j.exp_words.size(); w++) begin
      if (!mon.writes.exists(j.slot) || !mon.writes[j.slot].exists(w)) begin
        fail($sformatf("seed %0d: word %0d of slot %0d not written", j.seed, w, j.slot));
        return;
      end
      if (mon.writes[j.slot][w] != 1) begin
        fail($sformatf("seed %0d: word %0d written %0d times", j.seed, w, mon.writes[j.slot][w]));
        return;
      end
      if (mon.words[j.slot][w] !== j.exp_words[w]) begin
        fail($sformatf(
             "code %0d seed %0d: word %0d is %h, model %h",
             j.code.index,
             j.seed,
             w,
             mon.words[j.slot][w],
             j.exp_words[w]
             ));
        return;
      end
    end
    if (mon.writes[j.slot].size() != j.exp_words.size()) begin
      fail($sformatf(
           "seed %0d: %0d words written, expected %0d",
           j.seed,
           mon.writes[j.slot].size(),
           j.exp_words.size()
           ));
    end
  endfunction

  task checker_loop();
    forever begin
      @(negedge vif.clk);
      while (mon.results.size() != 0) check(mon.results.pop_front());
    end
  endtask

  task wait_idle(int limit);
    int n;
    n = 0;
    while (pending.size() != 0 && n < limit && fail_reason == "") begin
      @(negedge vif.clk);
      n++;
    end
    if (pending.size() != 0) fail($sformatf("%0d jobs without a result", pending.size()));
  endtask

  // Edge-update rate over span cycles in which the decoding flags stay at want, starting settle
  // cycles after they reach it (past the pipeline fill, so that the writes counted follow from
  // issues in the same regime); the cycles in which stage I1 held a stalled pair or no pair are
  // printed as the breakdown of the loss.
  task measure(string tag, bit [1:0] want, int settle, int span, output real rate);
    longint used;
    longint offered;
    int n;
    int n_stall;
    int n_empty;
    rate = -1.0;
    n = 0;
    n_stall = 0;
    n_empty = 0;
    while (vif.dbg_decoding != want && n < 200000) begin
      @(negedge vif.clk);
      n++;
    end
    if (vif.dbg_decoding != want) return;
    repeat (settle) @(negedge vif.clk);
    if (vif.dbg_decoding != want) return;
    vif.perf_clear = 1'b1;
    @(negedge vif.clk);
    vif.perf_clear = 1'b0;
    for (int i = 0; i < span; i++) begin
      if (vif.dbg_i1_v && !vif.dbg_i1_go) n_stall++;
      if (!vif.dbg_i1_v) n_empty++;
      @(negedge vif.clk);
      if (vif.dbg_decoding != want) return;
    end
    used    = longint'(vif.ms_edges_used);
    offered = longint'(vif.ms_edges_offered);
    if (offered != longint'(span) * CPC * Z_MAX) begin
      fail($sformatf("offered %0d over %0d cycles, expected %0d", offered, span, span * CPC * Z_MAX
           ));
    end
    rate = real'(used) * CPC * Z_MAX / real'(offered);
    $display("MEASURE ms_window_%s %0d cycles: %0d circulants written, I1 stall %0d, empty %0d",
             tag, span, used / longint'(Z_MAX), n_stall, n_empty);
  endtask

  task run();
    int soft_mag[4];
    ms_smoke_job a;
    ms_smoke_job b;
    real rate2;
    real rate1;
    int span;
    soft_mag = '{1, 4, 8, 14};
    drv.idle();
    vif.perf_clear = 1'b0;
    set_cfg(20, 1, 10, soft_mag);
    vif.rst_n = 1'b0;
    repeat (5) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    for (int k = 0; k < NUM_CODES; k++) begin
      ms_smoke_code c;
      string why;
      c   = new(k, $sformatf("dv/tests/cases/codes_%s_%0d.hex", CFG_NAME, k));
      why = c.load();
      if (why != "") begin
        fail(why);
        return;
      end
      codes.push_back(c);
      drv.load_code(c);
    end
    fork
      mon.run();
      checker_loop();
    join_none
    // Directed jobs on code 0, back to back (two contexts in flight).
    issue(make_job(0, 0, 0));
    issue(make_job(0, 0, 20));
    issue(make_job(0, 0, 60));
    issue(make_job(0, 1, 90));
    issue(make_job(0, 0, 900));
    issue(make_job(0, 1, 0));
    // A clean codeword beside a noisy one: the clean one terminates after one iteration while
    // the noisy one's consecutive layers share block columns.
    issue(make_job(0, 0, 70));
    issue(make_job(0, 0, 0));
    issue(make_job(0, 0, 1));
    wait_idle(400000);
    // Every resident code.
    for (int k = 0; k < NUM_CODES; k++) begin
      issue(make_job(k, 0, 30));
      issue(make_job(k, 1, 50));
    end
    wait_idle(400000);
    // Iteration limit.
    set_cfg(2, 1, 10, soft_mag);
    issue(make_job(0, 0, 60));
    issue(make_job(0, 0, 5));
    wait_idle(100000);
    // Edge-update rate: heavy codewords run to the iteration limit, two in flight, then one.
    set_cfg(30, 1, 10, soft_mag);
    span = 2 * (codes[0].n_row / CPC);
    a = make_job(0, 0, 900);
    b = make_job(0, 0, 900);
    fork
      begin
        issue(a);
        issue(b);
      end
      measure("two_cw", 2'b11, span / 2, span, rate2);
    join
    wait_idle(400000);
    a = make_job(0, 0, 900);
    fork
      issue(a);
      measure("one_cw", 2'b01, span / 2, span / 2, rate1);
    join
    wait_idle(400000);
    // Code-table writes to an idle code while two codewords decode (the broadcast takes the
    // table port from the entry prefetch).
    set_cfg(20, 1, 10, soft_mag);
    fork
      begin
        issue(make_job(0, 0, 60));
        issue(make_job(0, 1, 80));
      end
      begin
        repeat (300) @(negedge vif.clk);
        drv.load_code(codes[NUM_CODES-1]);
      end
    join
    wait_idle(400000);
    // Register writes while two jobs run: each job keeps the settings of its acceptance (the
    // model's expectations are those of set_cfg), so new values reach only later jobs.
    set_cfg(20, 1, 10, soft_mag);
    a = make_job(0, 0, 60);
    b = make_job(0, 1, 80);
    fork
      begin
        issue(a);
        issue(b);
      end
      begin
        int n_acc;
        n_acc = 0;
        while (n_acc < 2) begin
          // after the driver's negedge updates: valid and ready high mean acceptance at the
          // next rising edge
          @(negedge vif.clk);
          #2;
          if (vif.ms_job_valid && vif.ms_job_ready) n_acc++;
        end
        @(posedge vif.clk);
        #1;
        vif.cfg_ms_max_iter = 6'd1;
        vif.cfg_ms_offset   = 3'd4;
        vif.cfg_ms_hard_mag = 7'd3;
        vif.cfg_ms_soft_mag = {4{7'd2}};
      end
    join
    wait_idle(400000);
    set_cfg(20, 1, 10, soft_mag);
    // A code with half the circulant size (Z < Z_MAX) in the last code index.
    begin
      ms_smoke_code half_z;
      string why;
      string tmpdir;
      if (!$value$plusargs("tmpdir=%s", tmpdir)) tmpdir = ".";
      half_z = new(NUM_CODES - 1, {tmpdir, "/ms_smoke_small_code.hex"});
      why = half_z.derive(codes[NUM_CODES-1], codes[NUM_CODES-1].z_log2 - 1);
      if (why != "") begin
        fail(why);
        return;
      end
      drv.load_code(half_z);
      codes[NUM_CODES-1] = half_z;
      issue(make_job(NUM_CODES - 1, 0, 0));
      issue(make_job(NUM_CODES - 1, 0, 12));
      issue(make_job(NUM_CODES - 1, 1, 20));
      issue(make_job(0, 0, 30));
      wait_idle(400000);
    end
    if (rate2 < 0.0) fail("no window with two codewords decoding");
    $display("MEASURE ms_edge_updates_per_cycle %.1f of %0d target >= %.1f (two codewords)", rate2,
             CPC * Z_MAX, 230.0 * CPC * Z_MAX / 256.0);
    $display("MEASURE ms_edge_updates_per_cycle_one_cw %.1f of %0d", rate1, CPC * Z_MAX);
    if (rate2 >= 0.0 && rate2 < 230.0 * CPC * Z_MAX / 256.0) fail("edge-update rate below target");
    if (checked == 0) fail("no result checked");
    $display("ms_smoke: %0d results checked", checked);
  endtask
endclass
