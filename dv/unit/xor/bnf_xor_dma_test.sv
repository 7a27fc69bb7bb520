// bnf_xor_dma_test: stripe staging through the DMA's host-to-slot half (bnf_dma_h2s) and the
// XOR engine (bnf_xor), from the Cross-die XOR parity page. The test plays the queue manager
// (staging jobs in tag order), the buffer (slot grants, writes with random backpressure,
// frees), the AXI memory (random AR backpressure and R gaps, an SLVERR on chosen jobs), the
// encoder (random latency) and the scheduler (random dh_stg backpressure; slots of a job are
// freed once all its reports are in, after their content is checked).
// Expected values come from the page: a member's slot holds its host data with the CRC-32 of
// bytes 0 .. 2,075; a parity program whose count matches the members before it in staging order
// (none failed) holds, per sector, the XOR of those members' bytes 0 .. 2,075 with its CRC-32
// recomputed; otherwise it reports one staging failure with the STRIPE_INCOMPLETE mark, and its
// context starts the next stripe empty. CRC-32 is this file's own bitwise implementation of the
// zlib polynomial.
//   +test=stripe  a fixed sequence of stripes (matching, short, empty, broken by an AXI error,
//                 interleaved contexts, a member after the parity starting the next stripe)
//   +test=mixed   200 random jobs on random contexts, one parity in five with a wrong count
class bnf_xor_dma_test #(
    int W = 128,
    int WORD_W = 8,
    int SLOT_W = 4,
    int TAG_W = 3,
    int XOR_CTX = 4
);
  localparam int NBY = W / 8;
  localparam int IW = 2080 / NBY;
  localparam int DW = 2048 / NBY;
  localparam int CRC_WORD = 2076 / NBY;
  localparam int CRC_OFF = 2076 % NBY;
  localparam int NSLOT = 1 << SLOT_W;
  localparam int NTAG = 1 << TAG_W;
  localparam int CNT = 4;  // codewords per page in this test
  typedef bit [W-1:0] word_t;

  typedef struct {
    int mode;  // 0 plain, 1 member, 2 parity
    int ctx;
    int xcnt;
    bit axi_err;
    int tag;
    bit done;
    int n_ok;
    int n_err;
    bit sinc;
    int slots[CNT];
    bit got_cw[CNT];
  } job_t;

  virtual bnf_xor_dma_if #(
      .W(W),
      .WORD_W(WORD_W),
      .SLOT_W(SLOT_W),
      .TAG_W(TAG_W),
      .XOR_CTX(XOR_CTX)
  ) vif;
  job_t jobs[$];
  word_t host[longint];
  word_t slot_mem[NSLOT][IW];
  int free_slots[$];
  int tag_job[NTAG];
  bit tag_busy[NTAG];
  int n_fail;
  int n_checks;
  int n_words_checked;
  int ar_q_addr[$];
  int ar_q_len[$];
  int enc_q[$];
  longint enc_due[$];
  longint cyc;

  function new(virtual bnf_xor_dma_if #(
               .W(W),
               .WORD_W(WORD_W),
               .SLOT_W(SLOT_W),
               .TAG_W(TAG_W),
               .XOR_CTX(XOR_CTX)
               ) vif);
    this.vif = vif;
  endfunction

  function void fail(string msg);
    n_fail++;
    if (n_fail <= 10) $display("ERROR: %0t: %s", $time, msg);
  endfunction

  function longint daddr(int j);
    return 64'h100000 * (j + 1);
  endfunction
  function longint maddr(int j);
    return 64'h8000000 + 64'h1000 * j;
  endfunction
  // The job whose host data holds byte address a (-1: none).
  function int addr_job(longint a);
    if (a >= 64'h8000000) return int'((a - 64'h8000000) / 64'h1000);
    return int'(a / 64'h100000) - 1;
  endfunction

  function word_t rand_word();
    word_t d;
    for (int i = 0; i < W; i += 32) d[i+:32] = $urandom;
    return d;
  endfunction

  function void add_job(int mode, int ctx, int xcnt, bit axi_err);
    job_t j;
    int   n = jobs.size();
    j.mode = mode;
    j.ctx = ctx % XOR_CTX;  // the plan's contexts 2 and 3 are 0 and 1 at two contexts
    j.xcnt = xcnt;
    j.axi_err = axi_err;
    j.done = 0;
    j.n_ok = 0;
    j.n_err = 0;
    j.sinc = 0;
    for (int i = 0; i < CNT; i++) j.got_cw[i] = 0;
    jobs.push_back(j);
    if (mode != 2) begin
      for (int s = 0; s < CNT; s++) begin
        for (int w = 0; w < DW; w++) host[(daddr(n)+2048*s+NBY*w)/NBY] = rand_word();
        for (int w = 0; w < 32 / NBY; w++) host[(maddr(n)+32*s+NBY*w)/NBY] = rand_word();
      end
    end
  endfunction

  // Information word w of sector s of job j as the host holds it (CRC bytes not yet inserted).
  function word_t host_word(int j, int s, int w);
    if (w < DW) return host[(daddr(j)+2048*s+NBY*w)/NBY];
    return host[(maddr(j)+32*s+NBY*(w-DW))/NBY];
  endfunction

  function bit [31:0] crc32(input byte unsigned b[$]);
    bit [31:0] c = 32'hFFFFFFFF;
    foreach (b[i]) begin
      c ^= 32'(b[i]);
      for (int k = 0; k < 8; k++) c = c[0] ? ((c >> 1) ^ 32'hEDB88320) : (c >> 1);
    end
    return ~c;
  endfunction

  // The expected information part of a sector: words with the CRC inserted.
  function void with_crc(ref word_t q[IW]);
    byte unsigned b[$];
    bit [31:0] c;
    for (int w = 0; w < IW; w++) for (int k = 0; k < NBY; k++) b.push_back(q[w][8*k+:8]);
    b = b[0:2075];
    c = crc32(b);
    q[CRC_WORD][8*CRC_OFF+:32] = c;
  endfunction

  // ---------------------------------------------------------------- agents
  task drive_jobs();
    for (int n = 0; n < jobs.size(); n++) begin
      int t = -1;
      while (t < 0) begin
        for (int k = 0; k < NTAG; k++) if (!tag_busy[k] && t < 0) t = k;
        if (t < 0) @(negedge vif.clk);
      end
      tag_busy[t] = 1;
      tag_job[t] = n;
      jobs[n].tag = t;
      vif.qm_h2s_valid = 1;
      vif.qm_h2s_tag = TAG_W'(t);
      vif.qm_h2s_daddr = 48'(daddr(n));
      vif.qm_h2s_maddr = 48'(maddr(n));
      vif.qm_h2s_cw_cnt = 4'(CNT);
      vif.qm_h2s_xmode = 2'(jobs[n].mode);
      vif.qm_h2s_xctx = 4'(jobs[n].ctx);
      vif.qm_h2s_xcnt = 5'(jobs[n].xcnt);
      while (1) begin
        bit taken = vif.qm_h2s_ready;
        @(negedge vif.clk);
        if (taken) break;
      end
      vif.qm_h2s_valid = 0;
      if ($test$plusargs("debug")) $display("%0t job %0d taken, tag %0d", $time, n, t);
      if ($urandom_range(3) == 0) repeat ($urandom_range(1, 200)) @(negedge vif.clk);
    end
  endtask

  // Buffer, AXI, encoder and report ports, one step per cycle: decisions at the negedge,
  // transfers seen at the posedge.
  task agents();
    int grant_left = 0;
    bit done_xfer;
    int r_beat = 0;
    bit r_on = 0;
    forever begin
      @(posedge vif.clk);
      cyc++;
      if (vif.dh_alloc_valid && vif.dh_alloc_ready) grant_left = vif.dh_alloc_n;
      if ($test$plusargs("trace") && cyc < 3000)
        $display(
            "%0d: alloc %b/%b ar %b/%b r %b/%b wr %b/%b enc %b/%b done %b/%b stg %b/%b",
            cyc,
            vif.dh_alloc_valid,
            vif.dh_alloc_ready,
            vif.dh_ar_valid,
            vif.dh_ar_ready,
            vif.dh_r_valid,
            vif.dh_r_ready,
            vif.dh_wr_valid,
            vif.dh_wr_ready,
            vif.enc_job_valid,
            vif.enc_job_ready,
            vif.enc_done_valid,
            vif.enc_done_ready,
            vif.dh_stg_valid,
            vif.dh_stg_ready
        );
      if (vif.dh_wr_valid && vif.dh_wr_ready)
        slot_mem[vif.dh_wr_slot][vif.dh_wr_word] = vif.dh_wr_data;
      if (vif.dh_free_valid && vif.dh_free_ready) free_slots.push_back(vif.dh_free_slot);
      if (vif.dh_ar_valid && vif.dh_ar_ready) begin
        ar_q_addr.push_back(int'(vif.dh_ar_addr));
        ar_q_len.push_back(int'(vif.dh_ar_len));
      end
      if (vif.dh_r_valid && vif.dh_r_ready) begin
        r_on = 0;
        if (vif.dh_r_last) begin
          void'(ar_q_addr.pop_front());
          void'(ar_q_len.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (vif.enc_job_valid && vif.enc_job_ready) begin
        enc_q.push_back(vif.enc_job_slot);
        enc_due.push_back(cyc + $urandom_range(3, 40));
      end
      done_xfer = vif.enc_done_valid && vif.enc_done_ready;
      if (done_xfer) begin
        void'(enc_q.pop_front());
        void'(enc_due.pop_front());
      end
      if (vif.dh_stg_valid && vif.dh_stg_ready)
        report(vif.dh_stg_tag, vif.dh_stg_cw, vif.dh_stg_slot, vif.dh_stg_err, vif.dh_stg_sinc);
      @(negedge vif.clk);
      vif.dh_alloc_ready = vif.dh_alloc_valid && (free_slots.size() >= vif.dh_alloc_n) &&
          (grant_left == 0);
      vif.dh_agnt_valid = 0;
      if (grant_left > 0 && !vif.dh_alloc_ready) begin
        vif.dh_agnt_valid = 1;
        vif.dh_agnt_slot  = SLOT_W'(free_slots.pop_front());
        grant_left--;
      end
      vif.dh_wr_ready   = ($urandom_range(3) != 0);
      vif.dh_free_ready = 1;
      vif.dh_ar_ready   = ($urandom_range(2) != 0);
      if (!r_on && ar_q_addr.size() > 0 && $urandom_range(4) != 0) begin
        longint a = longint'(ar_q_addr[0]) + NBY * r_beat;
        int j = addr_job(a);
        r_on = 1;
        vif.dh_r_valid = 1;
        vif.dh_r_data = host.exists(a / NBY) ? host[a/NBY] : '0;
        vif.dh_r_resp = (j >= 0 && jobs[j].axi_err && r_beat == 0) ? 2'b10 : 2'b00;
        vif.dh_r_last = (r_beat == ar_q_len[0]);
      end else if (!r_on) begin
        vif.dh_r_valid = 0;
      end
      vif.enc_job_ready = ($urandom_range(3) != 0);
      if (done_xfer) vif.enc_done_valid = 0;
      if (!vif.enc_done_valid && enc_q.size() > 0 && cyc >= enc_due[0]) begin
        vif.enc_done_valid = 1;
        vif.enc_done_slot  = SLOT_W'(enc_q[0]);
      end
      vif.enc_done_ready = 1;
      vif.dh_stg_ready   = ($urandom_range(2) != 0);
      vif.dh_tt_aborted  = 0;
    end
  endtask

  function void report(int tag, int cw, int slot, bit err, bit sinc);
    int n = tag_job[tag];
    if ($test$plusargs("debug"))
      $display(
          "%0t report tag %0d job %0d cw %0d slot %0d err %0b sinc %0b",
          $time,
          tag,
          n,
          cw,
          slot,
          err,
          sinc
      );
    if (!tag_busy[tag]) begin
      fail($sformatf("report for tag %0d without a job", tag));
      return;
    end
    if (err) begin
      jobs[n].n_err++;
      jobs[n].sinc = sinc;
    end else begin
      if (jobs[n].got_cw[cw]) fail($sformatf("job %0d codeword %0d reported twice", n, cw));
      jobs[n].got_cw[cw] = 1;
      jobs[n].slots[cw]  = slot;
      jobs[n].n_ok++;
    end
    if (err || jobs[n].n_ok == CNT) begin
      jobs[n].done = 1;
      check_job(n);
      // The scheduler's part: a staged page's slots go back after the program.
      if (!err) for (int i = 0; i < CNT; i++) free_slots.push_back(jobs[n].slots[i]);
      tag_busy[tag] = 0;
    end
  endfunction

  // ---------------------------------------------------------------- expected results
  // Members of job n's stripe: the members of its context after the last parity before n.
  function void stripe_of(int n, ref int mem[$], ref bit broken);
    mem.delete();
    broken = 0;
    for (int k = n - 1; k >= 0; k--) begin
      if (jobs[k].ctx != jobs[n].ctx || jobs[k].mode == 0) continue;
      if (jobs[k].mode == 2) break;
      if (jobs[k].axi_err) broken = 1;
      else mem.push_front(k);
    end
  endfunction

  function void check_job(int n);
    word_t q[IW];
    int mem[$];
    bit broken;
    bit exp_ok = 1;
    n_checks++;
    if (jobs[n].mode != 2) begin
      exp_ok = !jobs[n].axi_err;
      if (!exp_ok) begin
        if (jobs[n].n_err != 1 || jobs[n].sinc)
          fail($sformatf("job %0d: AXI error not reported", n));
        return;
      end
    end else begin
      stripe_of(n, mem, broken);
      exp_ok = !broken && (mem.size() == jobs[n].xcnt);
      if (!exp_ok) begin
        if (jobs[n].n_err != 1 || !jobs[n].sinc || jobs[n].n_ok != 0)
          fail($sformatf(
               "job %0d: parity of context %0d (count %0d, %0d members%s) not reported incomplete",
               n,
               jobs[n].ctx,
               jobs[n].xcnt,
               mem.size(),
               broken ? ", broken" : ""
               ));
        return;
      end
    end
    if (jobs[n].n_err != 0) begin
      fail($sformatf("job %0d (mode %0d) failed its staging", n, jobs[n].mode));
      return;
    end
    for (int s = 0; s < CNT; s++) begin
      for (int w = 0; w < IW; w++) begin
        q[w] = '0;
        if (jobs[n].mode != 2) q[w] = host_word(n, s, w);
        else foreach (mem[i]) q[w] ^= host_word(mem[i], s, w);
      end
      with_crc(q);
      for (int w = 0; w < IW; w++) begin
        n_words_checked++;
        if (slot_mem[jobs[n].slots[s]][w] !== q[w])
          fail($sformatf(
               "job %0d (mode %0d) sector %0d word %0d: %h, expected %h",
               n,
               jobs[n].mode,
               s,
               w,
               slot_mem[jobs[n].slots[s]][w],
               q[w]
               ));
      end
    end
  endfunction

  // ---------------------------------------------------------------- tests
  task plan_stripe();
    add_job(1, 0, 0, 0);
    add_job(1, 0, 0, 0);
    add_job(1, 0, 0, 0);
    add_job(2, 0, 3, 0);  // matching
    add_job(1, 1, 0, 0);
    add_job(1, 0, 0, 0);
    add_job(0, 0, 0, 0);  // a plain program between
    add_job(1, 1, 0, 0);
    add_job(2, 1, 2, 0);  // matching, interleaved with context 0
    add_job(1, 0, 0, 0);
    add_job(2, 0, 2, 0);  // matching
    add_job(1, 0, 0, 0);  // next stripe of context 0
    add_job(2, 0, 1, 0);
    add_job(2, 2, 1, 0);  // no member: incomplete
    add_job(1, 3, 0, 0);
    add_job(1, 3, 0, 0);
    add_job(2, 3, 3, 0);  // short: incomplete
    add_job(1, 3, 0, 0);
    add_job(2, 3, 1, 0);  // the context was cleared: matching
    add_job(1, 2, 0, 1);  // AXI error: breaks context 2
    add_job(1, 2, 0, 0);
    add_job(2, 2, 1, 0);  // broken: incomplete
    add_job(1, 2, 0, 0);
    add_job(2, 2, 1, 0);  // cleared: matching
    add_job(2, 2, 1, 0);  // immediately after a parity: no member, incomplete
  endtask

  task plan_mixed();
    int cnt[XOR_CTX];
    for (int c = 0; c < XOR_CTX; c++) cnt[c] = 0;
    for (int n = 0; n < 200; n++) begin
      int c = $urandom_range(XOR_CTX - 1);
      int r = $urandom_range(9);
      if (cnt[c] >= 30) r = 6;
      if (r < 6) begin
        bit e = ($urandom_range(19) == 0);
        add_job(1, c, 0, e);
        cnt[c]++;
      end else if (r < 8) begin
        int x = (cnt[c] == 0) ? 1 : cnt[c];
        if ($urandom_range(4) == 0) x = (x == 31) ? 1 : x + 1;
        add_job(2, c, x, 0);
        cnt[c] = 0;
      end else begin
        add_job(0, 0, 0, 0);
      end
    end
  endtask

  task run(string name);
    vif.qm_h2s_valid = 0;
    vif.dh_alloc_ready = 0;
    vif.dh_agnt_valid = 0;
    vif.dh_wr_ready = 0;
    vif.dh_free_ready = 0;
    vif.dh_ar_ready = 0;
    vif.dh_r_valid = 0;
    vif.enc_job_ready = 0;
    vif.enc_done_valid = 0;
    vif.enc_done_ready = 0;
    vif.dh_stg_ready = 0;
    vif.qm_abort_valid = 0;
    vif.qm_abort_tag = '0;
    vif.dh_tt_aborted = 0;
    for (int s = 0; s < NSLOT; s++) free_slots.push_back(s);
    for (int t = 0; t < NTAG; t++) tag_busy[t] = 0;
    if (name == "mixed") plan_mixed();
    else plan_stripe();
    if ($test$plusargs("debug")) $display("%0t planned %0d jobs", $time, jobs.size());
    vif.rst_n = 0;
    repeat (3) @(negedge vif.clk);
    vif.rst_n = 1;
    fork
      agents();
    join_none
    drive_jobs();
    begin
      int t = 0;
      while (t < 200000) begin
        bit all = 1;
        foreach (jobs[i]) if (!jobs[i].done) all = 0;
        if (all) break;
        @(negedge vif.clk);
        t++;
      end
    end
    foreach (jobs[i])
      if (!jobs[i].done) fail($sformatf("job %0d (mode %0d) never finished", i, jobs[i].mode));
    for (int c = 0; c < XOR_CTX; c++) begin
      if (vif.xs_count[c*5+:5] > 31) fail("count unknown");
    end
    $display("MEASURE xor_dma jobs %0d checked %0d, slot words checked %0d, cycles %0d",
             jobs.size(), n_checks, n_words_checked, cyc);
    if (n_checks != jobs.size()) fail("not every job was checked");
    if (bnf_chk_pkg::chk_errors != 0)
      fail($sformatf(
           "%0d checker failures, first: %s", bnf_chk_pkg::chk_errors, bnf_chk_pkg::chk_first_msg));
    if (n_fail == 0) $display("TEST PASSED: xor_dma %s", name);
    else $display("TEST FAILED: xor_dma %s: %0d errors", name, n_fail);
    $finish;
  endtask
endclass
