// Environment and scoreboard of a codec unit test: the buffer-slot memory model on the unit's
// buffer port, the code-table loader, the job driver, the result monitor, the resident codes and
// the register settings. The derived unit test makes jobs (slot contents and the model's
// expectations), packs their payloads and checks the result fields; this class runs them with
// at most `window` jobs outstanding, matches each result to its job by tag or ctx, and checks
// the slot: every word the model expects written holds the model's value and was written
// exactly once, every other word is untouched, and the job made the read requests of the
// specification (one, or consecutive requests of rreq_chunk words when the unit's page reads in
// requests; none for a job that reads nothing), all by the time of the result; a read of or a
// write to a slot that no
// job owns is an error. <unit>_code_busy must be high for a job's code from the cycle
// after its acceptance through its result, and low once the unit is idle.
virtual class bnf_tb_unit_test extends bnf_tb_test;
  localparam int CTAB_SETTLE = 8;
  virtual bnf_tb_ctab_if ctab_vif;
  virtual bnf_tb_buf_if buf_vif;
  virtual bnf_tb_hs_if job_vif;
  virtual bnf_tb_hs_if res_vif;
  bnf_tb_codes codes;
  bnf_tb_settings set;
  bnf_tb_buf_mem mem;
  bnf_tb_ctab_loader loader;
  bnf_tb_apb_driver apb;  // the register file's APB port (set by the tb top)
  bnf_tb_job_driver jdrv;
  bnf_tb_res_monitor rmon;

  bnf_tb_job pushed[$];  // in push order
  bnf_tb_job by_id[int unsigned];
  int unsigned free_slots[$];
  int unsigned free_ids[$];
  int unsigned n_seen_acc;
  int unsigned n_seen_res;
  int unsigned n_made;
  int unsigned n_checked;
  int unsigned window;  // jobs made and not yet checked
  int unsigned max_inflight;  // most jobs accepted and without result at once
  int unsigned n_ok;
  int unsigned n_not_ok;
  bit needs_rows;  // the unit keeps the row-major view of the code table, not the column-major
  int unsigned verbose;  // +verbose=1: one line per job
  int unsigned n_dropped;  // jobs lost to a reset under traffic
  bit skip_load[NUM_CODES];  // codes that start() and a reset do not load
  bit loaded[NUM_CODES];  // codes loaded into the unit since its last reset
  int unsigned rreq_chunk;  // words per read request of the unit's specification; 0: one request

  function new(string name, virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, string unit, bit [63:0] res_mask, int unsigned n_ids);
    super.new(name, ctl);
    this.ctab_vif = ctab_vif;
    this.buf_vif = buf_vif;
    this.job_vif = job_vif;
    this.res_vif = res_vif;
    codes = new();
    set = new();
    mem = new(unit, buf_vif);
    loader = new(ctab_vif);
    jdrv = new({unit, "_job"}, job_vif);
    rmon = new({unit, "_res"}, res_vif, res_mask);
    window = 4;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    for (int unsigned s = 0; s < BUF_SLOTS; s++) free_slots.push_back(s);
    for (int unsigned t = 0; t < n_ids; t++) free_ids.push_back(t);
  endfunction

  // The unit's job payload, the id (tag or ctx) of a result payload, and the check of a
  // result's fields against the job's expectations.
  pure virtual function bit [63:0] job_payload(bnf_tb_job j);
  pure virtual function int unsigned result_id(bit [63:0] p);
  pure virtual function void check_result(bnf_tb_job j, bit [63:0] p);
  // Job k of the test on the given slot and id, with its slot contents and expectations set.
  pure virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);

  // The unit's configuration inputs from the settings (ctl.cfg); called while the unit is idle.
  virtual function void drive_cfg();
    ctl.cfg = '0;
  endfunction

  // Called when a job is handed to the job driver (the min-sum test queues its LLR stream).
  virtual function void on_submit(bnf_tb_job j);
  endfunction

  // Called when the unit is reset under traffic (the min-sum test drops its LLR stream).
  virtual function void on_reset();
  endfunction

  virtual task run_components();
    fork
      mem.run();
      jdrv.run();
      rmon.run();
    join_none
    if (apb != null) begin
      apb.idle();
      fork
        apb.run();
      join_none
    end
  endtask

  // Random stalls on every port of the unit.
  virtual function void set_stalls(int unsigned pct, int unsigned max_len);
    mem.set_stalls(pct, max_len, 1 + max_len);
    loader.gap.set(pct, max_len);
    jdrv.gap.set(pct, max_len);
    rmon.stall.set(pct, max_len);
  endfunction

  static function string code_dir();
    string d = "dv/tests/cases";
    if ($value$plusargs("codes=%s", d)) begin
    end
    return d;
  endfunction

  // Loads code c through the broadcast (while the unit is idle or runs other codes), then waits
  // CTAB_SETTLE cycles: a consumer's copy takes the header a few cycles after its write
  // ("Code-table copy (bnf_ldpc_ctab)", "Latency and throughput"), and in the block a job on a code
  // follows its load by far more than that.
  task load_code(int c);
    string why = loader.check(codes, c, needs_rows ? CTAB_WORDS : CTAB_ROW_BASE);
    if (why != "") fail(why);
    loader.load(codes, c);
    repeat (CTAB_SETTLE) @(negedge ctl.clk);
    loaded[c] = 1'b1;
    progress();
  endtask

  // Loads every code not marked in skip_load; after a reset no code is loaded.
  task load_codes();
    for (int c = 0; c < NUM_CODES; c++) begin
      loaded[c] = 1'b0;
      if (!skip_load[c]) load_code(c);
    end
  endtask

  // Reset, the resident codes into the model and through the broadcast into the unit.
  task start();
    string why;
    ctl.rst_n = 1'b0;
    ctl.perf_clear = 1'b0;
    loader.idle();
    why = codes.load_all(code_dir());
    if (why != "") begin
      fail(why);
      return;
    end
    set.apply_model();
    drive_cfg();
    run_components();
    repeat (5) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    repeat (2) @(negedge ctl.clk);
    load_codes();
    progress();
  endtask

  // Changes the settings of the model and the unit; waits until the unit is idle first.
  task apply_settings();
    wait_idle(20);
    set.apply_model();
    @(negedge ctl.clk);
    drive_cfg();
    repeat (2) @(negedge ctl.clk);
  endtask

  task wait_idle(int unsigned cycles);
    while (n_checked < n_made && n_fail == 0) step();
    repeat (cycles) step();
  endtask

  function void submit(bnf_tb_job j);
    pushed.push_back(j);
    by_id[j.id] = j;
    mem.open_slot(j.slot);
    on_submit(j);
    jdrv.push(job_payload(j));
  endfunction

  function void check_slot(bnf_tb_job j);
    int bad = 0;
    for (int w = 0; w < WPS; w++) begin
      bit [W-1:0] got = mem.read_word(j.slot, w);
      int unsigned nw = mem.writes(j.slot, w);
      n_checks++;
      if (got != j.exp[w] || nw != 32'(j.exp_wr[w])) begin
        if (bad == 0)
          fail($sformatf(
               "%s: slot word %0d is %h written %0d times, model %h written %0d times",
               j.describe(),
               w,
               got,
               nw,
               j.exp[w],
               j.exp_wr[w]
               ));
        bad++;
      end
    end
    if (bad > 1) fail($sformatf("%s: %0d slot words differ from the model", j.describe(), bad));
    // the read requests of the job: one of the specification's words from word 0, or none
    n_checks++;
    if (j.exp_rreq_len < 0) begin
      if (mem.slot_rreq_len[j.slot].size() != 0)
        fail($sformatf(
             "%s: %0d read requests, none expected", j.describe(), mem.slot_rreq_len[j.slot].size()
             ));
    end else if (rreq_chunk != 0) begin
      check_chunks(j);
    end else if (mem.slot_rreq_len[j.slot].size() != 1 || mem.slot_rreq_word[j.slot][0] != 0 ||
                 mem.slot_rreq_len[j.slot][0] != 32'(j.exp_rreq_len))
      fail($sformatf(
           "%s: %0d read requests (first word %0d len %0d), expected one of word 0 len %0d",
           j.describe(),
           mem.slot_rreq_len[j.slot].size(),
           (mem.slot_rreq_word[j.slot].size() != 0) ? int'(mem.slot_rreq_word[j.slot][0]) : -1,
           (mem.slot_rreq_len[j.slot].size() != 0) ? int'(mem.slot_rreq_len[j.slot][0]) : -1,
           j.exp_rreq_len
           ));
  endfunction

  // Read requests in rreq_chunk-word pieces: request i asks for words i * rreq_chunk on, all
  // rreq_chunk words but the last; together they cover words 0 .. exp_rreq_len, or, for a job
  // whose reads may stop early, a prefix of them.
  function void check_chunks(bnf_tb_job j);
    int unsigned total = 32'(j.exp_rreq_len) + 1;
    int unsigned next = 0;
    int unsigned nreq = mem.slot_rreq_len[j.slot].size();
    for (int unsigned i = 0; i < nreq; i++) begin
      int unsigned w = mem.slot_rreq_word[j.slot][i];
      int unsigned n = mem.slot_rreq_len[j.slot][i] + 1;
      int unsigned exp_n = (total - next > rreq_chunk) ? rreq_chunk : total - next;
      if (next >= total || w != next || n != exp_n) begin
        fail($sformatf(
             "%s: read request %0d is word %0d len %0d, expected word %0d len %0d of %0d words",
             j.describe(),
             i,
             w,
             n - 1,
             next,
             exp_n - 1,
             total
             ));
        return;
      end
      next += n;
    end
    if (next != total && !j.rreq_may_stop)
      fail($sformatf("%s: %0d of %0d words requested", j.describe(), next, total));
  endfunction

  function void on_result(bit [63:0] p, longint unsigned cyc);
    int unsigned id = result_id(p);
    bnf_tb_job   j;
    if (!by_id.exists(id) || by_id[id].accept_cycle < 0) begin
      fail($sformatf("result %h for id %0d, which no accepted job has", p, id));
      return;
    end
    j = by_id[id];
    j.done_cycle = cyc;
    j.valid_cycle = longint'(rmon.got_valid_cycle[n_seen_res]);
    j.prev_done_cycle = (n_seen_res == 0) ? -1 : longint'(rmon.got_cycle[n_seen_res-1]);
    if (verbose != 0)
      $display(
          "INFO: %s: %s accepted in cycle %0d, result %h in cycle %0d",
          name,
          j.describe(),
          j.accept_cycle,
          p,
          cyc
      );
    check_slot(j);
    check_result(j, p);
    if (j.exp_ok) n_ok++;
    else n_not_ok++;
    mem.close_slot(j.slot);
    by_id.delete(id);
    free_slots.push_back(j.slot);
    free_ids.push_back(j.id);
    n_checked++;
    progress();
  endfunction

  // One cycle of the scoreboard, CHECK_DLY after the falling edge (the components have sampled
  // the handshakes of the coming rising edge).
  task step();
    @(negedge ctl.clk);
    #(CHECK_DLY);
    foreach (by_id[i]) begin
      bnf_tb_job j = by_id[i];
      if (j.accept_cycle >= 0 && j.accept_cycle < longint'(ctl.cycle) && !ctl.code_busy[j.code])
        fail($sformatf(
             "code_busy[%0d] low in cycle %0d while %s runs (accepted in cycle %0d)",
             j.code,
             ctl.cycle,
             j.describe(),
             j.accept_cycle
             ));
    end
    while (n_seen_acc < jdrv.n_sent) begin
      pushed[n_seen_acc].accept_cycle = longint'(jdrv.accept_cycle[n_seen_acc]);
      if (verbose != 0) $display("INFO: %s: %s accepted", name, pushed[n_seen_acc].describe());
      n_seen_acc++;
    end
    while (n_seen_res < rmon.n_got) begin
      on_result(rmon.got[n_seen_res], rmon.got_cycle[n_seen_res]);
      n_seen_res++;
    end
    begin
      int unsigned inflight = 0;
      foreach (by_id[i]) if (by_id[i].accept_cycle >= 0) inflight++;
      if (inflight > max_inflight) max_inflight = inflight;
    end
    if (mem.n_err != 0 && n_fail == 0) fail(mem.first_err);
    if (rmon.n_err != 0 && n_fail == 0) fail(rmon.first_err);
  endtask

  // Fills the window with jobs (at most n), if slots and ids allow.
  function void fill(int unsigned last);
    while (n_made < last && (n_made - n_checked) < window && free_slots.size() != 0 &&
           free_ids.size() != 0) begin
      int si = $urandom_range(free_slots.size() - 1);
      int ti = $urandom_range(free_ids.size() - 1);
      bnf_tb_job j = make_job(n_made, free_slots[si], free_ids[ti]);
      free_slots.delete(si);
      free_ids.delete(ti);
      n_made++;
      submit(j);
    end
  endfunction

  // Reset under traffic: fills the window, waits until a job is in flight and a random 0 to
  // max_wait cycles more, then resets the unit for five cycles. Every job not yet checked is
  // dropped (its slot closed: a later write to it is an error), the code table is loaded again.
  task reset_under_traffic(int unsigned max_wait);
    while (n_seen_acc == n_seen_res && n_fail == 0) begin
      fill(n_made + window);
      step();
    end
    repeat ($urandom_range(max_wait)) step();
    @(negedge ctl.clk);
    ctl.rst_n = 1'b0;
    jdrv.flush();
    mem.flush();
    on_reset();
    foreach (by_id[i]) begin
      mem.close_slot(by_id[i].slot);
      free_slots.push_back(by_id[i].slot);
      free_ids.push_back(by_id[i].id);
      n_dropped++;
      n_checked++;
    end
    by_id.delete();
    while (pushed.size() > n_seen_acc) void'(pushed.pop_back());
    repeat (5) @(negedge ctl.clk);
    ctl.rst_n = 1'b1;
    repeat (2) @(negedge ctl.clk);
    load_codes();
    progress();
  endtask

  // Runs n more jobs, at most `window` made and not checked at a time (fewer when slots or ids
  // run out), then checks that the unit goes idle with code_busy low.
  task run_jobs(int unsigned n);
    int unsigned target = n_checked + n;
    int unsigned last = n_made + n;
    while (n_checked < target && n_fail == 0) begin
      fill(last);
      step();
    end
    repeat (50) step();
    if (n_fail == 0 && ctl.code_busy[NUM_CODES-1:0] != '0)
      fail($sformatf("code_busy = %b with no job", ctl.code_busy[NUM_CODES-1:0]));
    if (n_fail == 0 && !mem.idle()) fail("read requests outstanding with no job");
  endtask
  // One APB write that must be accepted (expect_err 0) or refused with PSLVERR (expect_err 1).
  task apb_write(bit [15:0] addr, bit [31:0] data, bit expect_err, string what);
    bit err;
    apb.write(addr, data, err);
    n_checks++;
    if (err != expect_err)
      fail(
          $sformatf(
          "APB write of %h to %h (%s): pslverr %0d, expected %0d", data, addr, what, err, expect_err
          ));
    if (apb.n_err != 0) fail(apb.first_err);
  endtask

  task apb_read(bit [15:0] addr, output bit [31:0] data);
    bit err;
    apb.read(addr, data, err);
    n_checks++;
    if (err) fail($sformatf("APB read of %h: pslverr", addr));
    if (apb.n_err != 0) fail(apb.first_err);
  endtask

  // A refused CTAB_DATA write: PSLVERR, no broadcast to the consumers, ERR_STATUS[9] set (then
  // cleared by W1C).
  task ctab_write_refused(int c, int unsigned addr, bit [31:0] data, string why);
    bit [31:0] d;
    int unsigned b0 = apb.n_bcast;
    apb_write(bnf_tb_apb_driver::A_CTAB_SEL, (32'(addr) << 16) | 32'(c), 1'b0, "CTAB_SEL");
    apb_write(bnf_tb_apb_driver::A_CTAB_DATA, data, 1'b1, $sformatf("code %0d, %s", c, why));
    repeat (4) @(negedge ctl.clk);
    n_checks++;
    if (apb.n_bcast != b0)
      fail($sformatf("a refused CTAB_DATA write to code %0d (%s) reached the code table", c, why));
    apb_read(bnf_tb_apb_driver::A_ERR_STATUS, d);
    n_checks++;
    if (!d[bnf_tb_apb_driver::ERR_CTAB_REFUSED])
      fail($sformatf("ERR_STATUS %h: no refused-write bit after a refused write to code %0d", d, c
           ));
    apb_write(bnf_tb_apb_driver::A_ERR_STATUS, 32'(1) << bnf_tb_apb_driver::ERR_CTAB_REFUSED, 1'b0,
              "ERR_STATUS clear");
    apb_read(bnf_tb_apb_driver::A_ERR_STATUS, d);
    n_checks++;
    if (d[bnf_tb_apb_driver::ERR_CTAB_REFUSED])
      fail($sformatf("ERR_STATUS %h: the refused-write bit did not clear", d));
  endtask

  // Loads code c through the register file as firmware does (CTAB_SEL at word 1, the entries
  // through CTAB_DATA with the address incremented by the register file, then header word 0);
  // every write must be accepted and broadcast once with its code, address and data. Only the
  // words that the unit's ctab_wr_addr reaches are written (bnf_tb_ctab_loader).
  task ctab_load_apb(int c);
    int unsigned n = codes.img_len[c];
    string why = loader.check(codes, c, needs_rows ? CTAB_WORDS : CTAB_ROW_BASE);
    if (why != "") fail(why);
    if (n > (1 << loader.aw)) n = 1 << loader.aw;
    apb_write(bnf_tb_apb_driver::A_CTAB_SEL, (32'(1) << 16) | 32'(c), 1'b0, "CTAB_SEL");
    for (int unsigned k = 1; k <= n && n_fail == 0; k++) begin
      int unsigned a = (k == n) ? 0 : k;
      int unsigned b0 = apb.n_bcast;
      if (k == n) apb_write(bnf_tb_apb_driver::A_CTAB_SEL, 32'(c), 1'b0, "CTAB_SEL of the header");
      apb_write(bnf_tb_apb_driver::A_CTAB_DATA, codes.img[c][a], 1'b0, $sformatf(
                "code %0d word %0d, code idle", c, a));
      @(negedge ctl.clk);
      n_checks++;
      if (apb.n_bcast != b0 + 1 || int'(apb.last_code) != c || int'(apb.last_addr) != int'(a) ||
          apb.last_data != codes.img[c][a])
        fail($sformatf(
             "CTAB_DATA write of code %0d word %0d: %0d broadcasts, last %0d/%0d/%h",
             c,
             a,
             apb.n_bcast - b0,
             apb.last_code,
             apb.last_addr,
             apb.last_data
             ));
    end
    repeat (CTAB_SETTLE) @(negedge ctl.clk);
    loaded[c] = 1'b1;
    progress();
  endtask

  // The code-table port while a job uses code cb ("LDPC codec: formats and algorithms", "Code-table
  // image"; the register file refuses writes to a code whose <unit>_code_busy bit is set): the test
  // has submitted one long job on cb. Once it is accepted, CTAB_STATUS must show cb busy; a write
  // of a column entry and one of the header of cb must be refused; at boot-2ch a write to a code at
  // or above NUM_CODES too; the job must still be running after the refusals. Then code ci (idle)
  // is loaded again through the register file while cb decodes. The job's result is checked by the
  // scoreboard: the refused writes left cb's table intact.
  task ctab_busy_sequence(int cb, int ci);
    bit [31:0] d;
    bnf_tb_job j;
    bit done = 1'b0;
    int unsigned first = n_made;
    if (apb == null) begin
      fail("no APB driver: the tb top has no register file");
      return;
    end
    window = 1;
    fill(n_made + 1);
    j = pushed[first];
    while (n_seen_acc <= first && n_fail == 0) step();
    step();
    fork
      begin
        apb_read(bnf_tb_apb_driver::A_CTAB_STATUS, d);
        n_checks++;
        if (!d[cb])
          fail($sformatf("CTAB_STATUS %h: code %0d not busy while %s runs", d, cb, j.describe()));
        ctab_write_refused(cb, CTAB_COL_BASE, ~codes.img[cb][CTAB_COL_BASE], "column entry");
        ctab_write_refused(cb, 0, 32'h0, "header word 0");
        if (NUM_CODES < 4) ctab_write_refused(NUM_CODES, 1, 32'h0, "code out of range");
        n_checks++;
        if (!by_id.exists(j.id) || !ctl.code_busy[cb])
          fail($sformatf("%s ended before the refused writes were over", j.describe()));
        ctab_load_apb(ci);
        done = 1'b1;
      end
    join_none
    while (!done && n_fail == 0) step();
    wait_idle(20);
  endtask
endclass
