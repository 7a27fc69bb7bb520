// bnf_sm_test: the directed smoke test. Builds the agents, runs the cycle loop, loads the code
// header of code 0 from the committed code image, and runs the scenarios: pool after reset,
// program staging (two jobs, 4 KiB splits), the read recovery ladder on every tier, AXI errors
// in both directions, a re-read removed without an abort, aborts (in a decoder, with a re-read
// dropped, during staging, of a staging job still waiting at the queue manager's output, after
// the tag table marked the tag), and a reset under traffic. Tags stay below 8 (boot-2ch has 8) and are reused only after their
// command has finished. Expected values come from the specification's rules applied in
// bnf_sm_case and from the reference CRC, never from the design.
class bnf_sm_test;
  bnf_sm_store st;
  string cfg_name;
  bnf_sm_axi axi;
  bnf_sm_phy phy[];
  bnf_sm_enc enc;
  bnf_sm_bf bf[];
  bnf_sm_ms ms;
  bnf_sm_sched sched;
  bnf_sm_qm qm;
  bnf_sm_agent agents[$];
  int unsigned gen;
  longint unsigned limit;
  int ev_tier[4];
  int ev_uncorr;
  int retry_steps;

  function new(virtual bnf_bufrcv_smoke_if vif, string cfg_name);
    st = new(vif);
    this.cfg_name = cfg_name;
    gen = 32'h1234_5678;
    limit = 60000;
    retry_steps = 2;
    axi = new(st, 11);
    agents.push_back(axi);
    phy = new[NUM_CH];
    foreach (phy[c]) begin
      phy[c] = new(st, 100 + c, c);
      agents.push_back(phy[c]);
    end
    enc = new(st, 21);
    agents.push_back(enc);
    bf = new[NUM_BF];
    foreach (bf[i]) begin
      bf[i] = new(st, 31 + i, i);
      agents.push_back(bf[i]);
    end
    ms = new(st, 41);
    agents.push_back(ms);
    sched = new(st, 51, phy);
    agents.push_back(sched);
    qm = new(st, 61);
    agents.push_back(qm);
    foreach (ev_tier[t]) ev_tier[t] = 0;
    ev_uncorr = 0;
  endfunction

  function string test_name();
    return (cfg_name == "boot") ? "bufrcv_smoke_boot" : "bufrcv_smoke";
  endfunction

  function int unsigned rnd32();
    gen = gen * 32'd1664525 + 32'd1013904223;
    return gen;
  endfunction

  function void finish_fail(string why);
    foreach (st.cases[id]) begin
      if (!st.cases[id].reported)
        $display(
            "  unreported codeword %0d: step %0d, re-reads %0d",
            id,
            st.cases[id].step,
            st.cases[id].rereads_seen
        );
    end
    $display("  staged reports held: %0d, pool free %0d", qm.stg.size(), st.vif.sts_pool_free);
    $display("TEST FAILED: %s: %s", test_name(), why);
    $fatal(1, "bufrcv_smoke failed");
  endfunction

  // One cycle: drive at the falling edge, sample 4 ns later, count events, watch the cycle limit.
  task cycle_loop();
    forever begin
      @(negedge st.vif.clk);
      st.cycle++;
      // Agents drive in reset too, so that no input is left undefined.
      foreach (agents[i]) agents[i].drive();
      #4;
      if (st.vif.rst_n) begin
        foreach (agents[i]) agents[i].sample();
        for (int t = 0; t < 4; t++) if (st.vif.rc_ev_tier[t]) ev_tier[t]++;
        if (st.vif.rc_ev_uncorr) ev_uncorr++;
      end
      if (bnf_chk_pkg::chk_errors != 0)
        finish_fail({"bound checker: ", bnf_chk_pkg::chk_first_msg});
      if (st.cycle > limit) finish_fail($sformatf("watchdog: no end after %0d cycles", limit));
    end
  endtask

  task wait_cycles(int n);
    repeat (n) @(posedge st.vif.clk);
  endtask

  // Code header of code 0 (image word 0) from the committed code image.
  task load_code_header();
    int fd;
    string line;
    int unsigned w0;
    bit got;
    string path;
    path = $sformatf("dv/tests/cases/codes_%s_0.hex", cfg_name);
    fd   = $fopen(path, "r");
    if (fd == 0) finish_fail({"cannot open ", path});
    got = 1'b0;
    while (!got && $fgets(
        line, fd
    ) != 0) begin
      if (line.len() >= 8 && line.substr(0, 1) != "//") begin
        void'($sscanf(line, "%h", w0));
        got = 1'b1;
      end
    end
    $fclose(fd);
    if (!got) finish_fail({"no header word in ", path});
    st.z_log2  = int'(w0 & 32'hF);
    st.n_b     = int'((w0 >> 16) & 32'h3FF);
    st.n_words = (st.n_b << st.z_log2) / W;
    @(negedge st.vif.clk);
    st.vif.ctab_wr_valid = 1'b1;
    st.vif.ctab_wr_code  = 2'd0;
    st.vif.ctab_wr_addr  = 13'd0;
    st.vif.ctab_wr_data  = w0;
    @(negedge st.vif.clk);
    st.vif.ctab_wr_valid = 1'b0;
  endtask

  task reset();
    st.vif.rst_n             = 1'b0;
    st.vif.ctab_wr_valid     = 1'b0;
    st.vif.ctab_wr_code      = '0;
    st.vif.ctab_wr_addr      = '0;
    st.vif.ctab_wr_data      = '0;
    st.vif.cfg_pool_read_min = 8'(BUF_SLOTS / 4);
    // SOFT_LLR: a monotone table, entry t = {sign, mag}, bit b0 of t the first read.
    st.vif.cfg_soft_llr      = {3'b111, 3'b110, 3'b101, 3'b100, 3'b001, 3'b010, 3'b011, 3'b000};
    st.vif.cfg_retry_steps   = 4'(retry_steps);
    repeat (5) @(posedge st.vif.clk);
    @(negedge st.vif.clk);
    st.vif.rst_n = 1'b1;
  endtask

  task check_pool_full(string when);
    wait_cycles(40);
    if (int'(st.vif.sts_pool_free) != BUF_SLOTS)
      st.fail($sformatf("%s: %0d slots free, expected %0d", when, st.vif.sts_pool_free, BUF_SLOTS));
  endtask

  // ---------------------------------------------------------------- program staging
  function void setup_program(int tag, longint unsigned daddr, longint unsigned maddr, int n);
    bnf_sm_qm::h2s_t j;
    for (int i = 0; i < n; i++) begin
      byte unsigned info[];
      bit [31:0] crc;
      info = new[SECTOR_INFO_BYTES];
      for (int b = 0; b < SECTOR_DATA_BYTES; b++) begin
        longint unsigned a;
        a = daddr + longint'(i * 2048) + longint'(b);
        st.mem[a] = 8'(rnd32() >> 8);
        info[b] = st.mem[a];
      end
      for (int b = 0; b < META_REC_BYTES; b++) begin
        longint unsigned a;
        a = maddr + longint'(i * 32) + longint'(b);
        st.mem[a] = 8'(rnd32() >> 8);
        if (b < SECTOR_META_BYTES) info[SECTOR_DATA_BYTES+b] = st.mem[a];
      end
      crc = bnf_sm_crc::crc32(info, SECTOR_CRC_BYTES);
      for (int b = 0; b < 4; b++) info[SECTOR_CRC_BYTES+b] = crc[8*b+:8];
      st.prog_info[tag*8+i] = info;
    end
    j.tag = tag;
    j.daddr = daddr;
    j.maddr = maddr;
    j.cw_cnt = n;
    // A new allocation of the tag clears its abort mark in the tag table.
    qm.tt_aborted[tag] = 1'b0;
    qm.h2s.push_back(j);
  endfunction

  function int count_stg(int tag, bit err);
    int n;
    n = 0;
    foreach (qm.stg[i]) if (qm.stg[i].tag == tag && qm.stg[i].err == err) n++;
    return n;
  endfunction

  task scenario_program();
    bnf_sm_phy_job rj[$];
    int slots[$];
    $display("[%0d] scenario: program staging", st.cycle);
    setup_program(1, 64'h0010_0F40, 64'h0020_0060, 4);
    setup_program(2, 64'h0031_0010, 64'h0040_0FE0, 2);
    while (count_stg(1, 0) + count_stg(2, 0) < 6 && st.errors == 0) wait_cycles(10);
    foreach (qm.stg[i]) begin
      if (qm.stg[i].err) st.fail($sformatf("staging of tag %0d reported an error", qm.stg[i].tag));
      if (!st.stg_sector.exists(qm.stg[i].slot) || st.stg_sector[qm.stg[i].slot] != qm.stg[i].cw)
        st.fail($sformatf(
                "dh_stg tag %0d cw %0d names slot %0d, which holds another sector",
                qm.stg[i].tag,
                qm.stg[i].cw,
                qm.stg[i].slot
                ));
      slots.push_back(qm.stg[i].slot);
    end
    // Read every staged slot back through the PHY port (information and parity) and free it.
    foreach (slots[i]) begin
      bnf_sm_phy_job j;
      j = new(bnf_sm_phy_job::PJ_SLOT_READ);
      j.slot = slots[i];
      phy[i%NUM_CH].jobs.push_back(j);
      rj.push_back(j);
    end
    foreach (rj[i]) begin
      while (!rj[i].done) wait_cycles(1);
      foreach (rj[i].rd_data[k]) begin
        if (rj[i].rd_data[k] !== st.slot_img[rj[i].slot][k]) begin
          st.fail($sformatf(
                  "staged slot %0d word %0d is %h, expected %h",
                  rj[i].slot,
                  k,
                  rj[i].rd_data[k],
                  st.slot_img[rj[i].slot][k]
                  ));
          break;
        end
      end
    end
    foreach (slots[i]) begin
      bnf_sm_phy_job j;
      j = new(bnf_sm_phy_job::PJ_FREE);
      j.slot = slots[i];
      phy[i%NUM_CH].jobs.push_back(j);
    end
    qm.stg.delete();
    check_pool_full("after program staging");
  endtask

  // ---------------------------------------------------------------- read codewords
  function bnf_sm_case new_case(int tag, int cw, int cw_start, int succeed, int ch);
    bnf_sm_case c;
    bit [31:0] crc;
    c = new(tag * 8 + cw, tag, cw);
    c.code = 0;
    c.ch = ch % NUM_CH;
    c.ce = (tag + cw) % DIES_PER_CH;
    c.row = int'(rnd32() & 32'hFFFFF);
    c.retry_steps = retry_steps;
    c.succeed = succeed;
    c.info = new[SECTOR_INFO_BYTES];
    for (int b = 0; b < SECTOR_CRC_BYTES; b++) c.info[b] = 8'(rnd32() >> 8);
    crc = bnf_sm_crc::crc32(c.info, SECTOR_CRC_BYTES);
    for (int b = 0; b < 4; b++) c.info[SECTOR_CRC_BYTES+b] = crc[8*b+:8];
    c.parity = new[st.n_words - INFO_WORDS];
    foreach (c.parity[i]) begin
      for (int k = 0; k < W / 32; k++) c.parity[i][32*k+:32] = rnd32();
    end
    st.cases[c.id] = c;
    qm.tt_daddr[tag] = 64'h0100_0000 + tag * 64'h4_0000 + 64'h10 * tag;
    qm.tt_maddr[tag] = 64'h0200_0000 + tag * 64'h1000;
    qm.tt_cw_start[tag] = cw_start;
    // The tag's command is allocated anew: the tag table clears its abort mark.
    qm.tt_aborted[tag] = 1'b0;
    return c;
  endfunction

  function void start_read(bnf_sm_case c);
    bnf_sm_phy_job j;
    c.expect_report();
    j = new(bnf_sm_phy_job::PJ_READ);
    j.case_id = c.id;
    j.reads.push_back(0);
    phy[c.ch].jobs.push_back(j);
  endfunction

  task wait_reported(bnf_sm_case cs[$]);
    foreach (cs[i]) begin
      while (!cs[i].reported && st.errors == 0) wait_cycles(10);
    end
  endtask

  // Host memory of a codeword reported OK: data and the record (metadata and stored CRC).
  function void check_host(bnf_sm_case c);
    longint unsigned da;
    longint unsigned ma;
    int rel;
    rel = c.cw - qm.tt_cw_start[c.tag];
    da  = qm.tt_daddr[c.tag] + rel * 2048;
    ma  = qm.tt_maddr[c.tag] + rel * 32;
    for (int b = 0; b < SECTOR_DATA_BYTES; b++) begin
      if (st.rd_byte(da + longint'(b)) != c.info[b]) begin
        st.fail($sformatf(
                "codeword %0d: host data byte %0d is %h, expected %h",
                c.id,
                b,
                st.rd_byte(
                    da + longint'(b)
                ),
                c.info[b]
                ));
        return;
      end
    end
    for (int b = 0; b < META_REC_BYTES; b++) begin
      if (st.rd_byte(ma + longint'(b)) != c.info[SECTOR_DATA_BYTES+b]) begin
        st.fail($sformatf(
                "codeword %0d: host record byte %0d is %h, expected %h",
                c.id,
                b,
                st.rd_byte(
                    ma + longint'(b)
                ),
                c.info[SECTOR_DATA_BYTES+b]
                ));
        return;
      end
    end
  endfunction

  task scenario_ladder();
    bnf_sm_case cs[$];
    int exp_tier[4];
    int exp_unc;
    $display("[%0d] scenario: recovery ladder", st.cycle);
    cs.push_back(new_case(3, 0, 0, 0, 0));
    cs[0].clean = 1'b1;
    cs.push_back(new_case(3, 1, 0, 0, 1));
    cs.push_back(new_case(3, 2, 0, 1, 2));
    cs.push_back(new_case(3, 3, 0, 2, 3));
    cs.push_back(new_case(4, 2, 2, 5, 4));
    cs.push_back(new_case(4, 3, 2, 6, 5));
    cs.push_back(new_case(4, 4, 2, -1, 6));
    cs.push_back(new_case(4, 5, 2, 0, 7));
    cs[7].miscorrect = 1'b1;
    foreach (ev_tier[t]) exp_tier[t] = ev_tier[t];
    exp_unc = ev_uncorr;
    foreach (cs[i]) start_read(cs[i]);
    wait_reported(cs);
    foreach (cs[i]) if (cs[i].exp_status == 8'h00) check_host(cs[i]);
    exp_tier[0] += 2;
    exp_tier[1] += 1;
    exp_tier[2] += 2;
    exp_tier[3] += 1;
    exp_unc += 2;
    wait_cycles(5);
    foreach (ev_tier[t])
      if (ev_tier[t] != exp_tier[t])
        st.fail($sformatf("rc_ev_tier[%0d] counted %0d, expected %0d", t, ev_tier[t], exp_tier[t]));
    if (ev_uncorr != exp_unc)
      st.fail($sformatf("rc_ev_uncorr counted %0d, expected %0d", ev_uncorr, exp_unc));
    if (ms.soft_jobs != 2) st.fail($sformatf("%0d soft min-sum jobs, expected 2", ms.soft_jobs));
    check_pool_full("after the recovery ladder");
  endtask

  // ---------------------------------------------------------------- AXI errors
  task scenario_errors();
    bnf_sm_case c;
    bnf_sm_case cs[$];
    int unc0;
    $display("[%0d] scenario: AXI errors", st.cycle);
    // Host read error in sector 1 of a 3-sector program: one dh_stg with err, slots freed.
    setup_program(5, 64'h0050_0000, 64'h0060_0000, 3);
    axi.rd_err_lo.push_back(64'h0050_0800 + 64'h200);
    axi.rd_err_hi.push_back(64'h0050_0800 + 64'h210);
    while (count_stg(5, 1) == 0 && st.errors == 0) wait_cycles(10);
    wait_cycles(200);
    if (count_stg(5, 1) != 1) st.fail($sformatf("%0d error reports for tag 5", count_stg(5, 1)));
    if (count_stg(5, 0) > 1) st.fail("more sectors staged than can precede the failing one");
    foreach (qm.stg[i]) begin
      if (!qm.stg[i].err) begin
        bnf_sm_phy_job j;
        j = new(bnf_sm_phy_job::PJ_FREE);
        j.slot = qm.stg[i].slot;
        phy[0].jobs.push_back(j);
      end
    end
    qm.stg.delete();
    // Host write error: HOST_WR_ERR for that codeword.
    c = new_case(6, 1, 0, 0, 1);
    c.clean = 1'b1;
    axi.wr_err_lo.push_back(qm.tt_daddr[6] + 2048 + 64'h100);
    axi.wr_err_hi.push_back(qm.tt_daddr[6] + 2048 + 64'h110);
    start_read(c);
    c.exp_status = 8'h04;
    cs.push_back(c);
    wait_reported(cs);
    check_pool_full("after the AXI errors");
    // A re-read that the scheduler removes without an abort reports the drop's status, not
    // ABORTED: UNCORR (counted as uncorrectable), then TIMEOUT and DIE_OFFLINE (not counted).
    cs.delete();
    unc0 = ev_uncorr;
    c = new_case(2, 0, 0, -1, 0);
    c.drop_reread = 1'b1;
    c.status_only = 1'b1;
    start_read(c);
    c.exp_status = 8'h08;
    cs.push_back(c);
    wait_reported(cs);
    wait_cycles(5);
    if (ev_uncorr != unc0 + 1)
      st.fail($sformatf(
              "rc_ev_uncorr counted %0d for a dropped re-read, expected 1", ev_uncorr - unc0));
    cs.delete();
    c = new_case(2, 1, 0, -1, 1);
    c.drop_reread = 1'b1;
    c.drop_status = 8'h07;
    c.status_only = 1'b1;
    start_read(c);
    c.exp_status = 8'h07;
    cs.push_back(c);
    c = new_case(2, 2, 0, -1, 0);
    c.drop_reread = 1'b1;
    c.drop_status = 8'h0B;
    c.status_only = 1'b1;
    start_read(c);
    c.exp_status = 8'h0B;
    cs.push_back(c);
    wait_reported(cs);
    wait_cycles(5);
    if (ev_uncorr != unc0 + 1)
      st.fail(
          $sformatf(
          "rc_ev_uncorr counted %0d for dropped re-reads (one UNCORR), expected 1", ev_uncorr - unc0
          ));
    check_pool_full("after a dropped re-read");
  endtask

  // ---------------------------------------------------------------- abort
  task scenario_abort();
    bnf_sm_case a;
    bnf_sm_case b;
    bnf_sm_case d;
    bnf_sm_case cs[$];
    int ab0;
    $display("[%0d] scenario: abort", st.cycle);
    // In a decoder: the result is discarded.
    a = new_case(7, 0, 0, 0, 0);
    a.hold_bf = 1'b1;
    start_read(a);
    a.aborted = 1'b1;
    a.exp_status = 8'h0A;
    // A first read of a tag the tag table already marks aborted: the DMA stops it.
    d = new_case(3, 5, 0, 0, 0);
    d.clean = 1'b1;
    qm.tt_aborted[3] = 1'b1;
    start_read(d);
    d.aborted = 1'b1;
    d.exp_status = 8'h0A;
    while (a.step == 0 && st.errors == 0) wait_cycles(5);
    ab0 = st.n_bf_abort_end;
    qm.aborts.push_back(7);
    wait_cycles(30);
    // The held decode must have seen its context marked on rc_cx_aborted and ended.
    if (st.n_bf_abort_end != ab0 + 1)
      st.fail($sformatf(
              "rc_cx_aborted did not end the held decode (%0d ends)", st.n_bf_abort_end - ab0));
    a.hold_bf = 1'b0;
    // Waiting for a re-read that the scheduler drops after the abort, with a status other than
    // ABORTED: the aborted context reports ABORTED.
    b = new_case(0, 1, 0, -1, 1);
    b.drop_reread = 1'b1;
    b.drop_status = 8'h07;
    start_read(b);
    b.aborted = 1'b1;
    b.exp_status = 8'h0A;
    while (b.rereads_seen == 0 && st.errors == 0) wait_cycles(5);
    qm.aborts.push_back(0);
    cs.push_back(a);
    cs.push_back(b);
    cs.push_back(d);
    wait_reported(cs);
    // During staging: the encoder holds its first job until the abort has been seen.
    enc.hold = 400;
    setup_program(1, 64'h0070_0000, 64'h0080_0000, 4);
    wait_cycles(150);
    qm.aborts.push_back(1);
    while (count_stg(1, 1) == 0 && st.errors == 0) wait_cycles(10);
    if (count_stg(1, 0) != 0) st.fail("an aborted program reported a staged sector");
    qm.stg.delete();
    // Waiting at the queue manager's output: two programs hold both job records (the encoder
    // holds their jobs), a third waits and is aborted there; it must end with one error report
    // and stage nothing, the other two stage in full and their slots are freed afterwards.
    enc.hold = 300;
    setup_program(2, 64'h00D0_0000, 64'h00E0_0000, 2);
    setup_program(4, 64'h00D1_0000, 64'h00E1_0000, 2);
    setup_program(5, 64'h00D2_0000, 64'h00E2_0000, 2);
    while (qm.h2s.size() > 1 && st.errors == 0) wait_cycles(1);
    wait_cycles(20);
    if (qm.h2s.size() != 1 || qm.h2s[0].tag != 5)
      st.fail("the third staging job did not wait at the queue manager's output");
    qm.aborts.push_back(5);
    while ((count_stg(
        2, 0
    ) + count_stg(
        4, 0
    ) < 4 || count_stg(
        5, 1
    ) == 0) && st.errors == 0)
      wait_cycles(10);
    wait_cycles(100);
    if (count_stg(5, 0) != 0 || count_stg(5, 1) != 1)
      st.fail($sformatf(
              "a job aborted while waiting: %0d good and %0d error reports, expected 0 and 1",
              count_stg(
                  5, 0
              ),
              count_stg(
                  5, 1
              )
              ));
    foreach (qm.stg[i]) begin
      if (qm.stg[i].err && qm.stg[i].tag != 5)
        st.fail($sformatf("staging of tag %0d reported an error", qm.stg[i].tag));
      if (!qm.stg[i].err) begin
        bnf_sm_phy_job j;
        j = new(bnf_sm_phy_job::PJ_FREE);
        j.slot = qm.stg[i].slot;
        phy[0].jobs.push_back(j);
      end
    end
    qm.stg.delete();
    check_pool_full("after the aborts");
  endtask

  // ---------------------------------------------------------------- reset under traffic
  // The reset comes while a program is staging and reads are decoding and escalating: after it
  // the free list is full again, and a clean and an escalating read pass end to end.
  task scenario_reset();
    bnf_sm_case cs[$];
    bnf_sm_case c;
    int in_flight;
    int reset_at;
    $display("[%0d] scenario: reset under traffic", st.cycle);
    setup_program(6, 64'h00B0_0000, 64'h00C0_0000, 4);
    c = new_case(5, 0, 0, 0, 0);
    cs.push_back(c);
    c = new_case(5, 1, 0, 3, 1);
    cs.push_back(c);
    c = new_case(5, 2, 0, 6, 2);
    cs.push_back(c);
    c = new_case(5, 3, 0, -1, 3);
    cs.push_back(c);
    foreach (cs[i]) start_read(cs[i]);
    // +reset_at=N moves the reset (600 cycles after the traffic starts by default).
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 600;
    wait_cycles(reset_at);
    in_flight = 0;
    foreach (cs[i]) if (!cs[i].reported) in_flight++;
    if (in_flight == 0 || count_stg(6, 0) == 4)
      st.fail("the reset came after the traffic had finished");
    @(negedge st.vif.clk);
    st.vif.rst_n = 1'b0;
    foreach (agents[i]) agents[i].reset_state();
    foreach (cs[i]) if (!cs[i].reported) st.cases.delete(cs[i].id);
    repeat (5) @(posedge st.vif.clk);
    @(negedge st.vif.clk);
    st.vif.rst_n = 1'b1;
    load_code_header();
    wait_cycles(BUF_SLOTS);
    check_pool_full("after a reset under traffic");
    cs.delete();
    c = new_case(5, 4, 0, 0, 0);
    c.clean = 1'b1;
    cs.push_back(c);
    c = new_case(5, 5, 0, 3, 1);
    cs.push_back(c);
    foreach (cs[i]) start_read(cs[i]);
    wait_reported(cs);
    foreach (cs[i]) check_host(cs[i]);
    check_pool_full("after the traffic that follows a reset");
  endtask

  // ---------------------------------------------------------------- measurements
  // Without backpressure and with the shortest AXI latency: staging rate, buffer read rate,
  // combiner rate (hard and soft), the recovery controller's dispatch latency and the time from
  // a bit-flip result to the codeword report (DMA write of the sector included).
  task scenario_measure();
    bnf_sm_case c0;
    bnf_sm_case c1;
    bnf_sm_case cs[$];
    longint unsigned t0;
    longint unsigned t_prog;
    real bpc;
    $display("[%0d] scenario: measurements", st.cycle);
    st.perf = 1'b1;
    t0 = st.cycle;
    setup_program(4, 64'h0090_0000, 64'h00A0_0000, 4);
    while (count_stg(4, 0) < 4 && st.errors == 0) wait_cycles(1);
    t_prog = st.cycle - t0;
    foreach (qm.stg[i]) begin
      bnf_sm_phy_job j;
      j = new(bnf_sm_phy_job::PJ_FREE);
      j.slot = qm.stg[i].slot;
      phy[0].jobs.push_back(j);
    end
    qm.stg.delete();
    c0 = new_case(2, 0, 0, 0, 0);
    c0.clean = 1'b1;
    start_read(c0);
    cs.push_back(c0);
    wait_reported(cs);
    c1 = new_case(2, 1, 0, 2 + 2 * retry_steps, 1);
    start_read(c1);
    cs.push_back(c1);
    wait_reported(cs);
    st.perf = 1'b0;
    bpc = 4.0 * SECTOR_INFO_BYTES / real'(t_prog);
    $display("%s%s", $sformatf("MEASURE bufrcv_smoke %s staging 4 sectors: %0d cycles, ", cfg_name,
                               t_prog), $sformatf("%0.2f B/cycle (%0.0f MB/s at 500 MHz)", bpc,
                                                  bpc * 500.0));
    $display(
        "MEASURE bufrcv_smoke %s buffer read of %0d words: %0d cycles from request to last word",
        cfg_name, st.n_words, st.m_bf_ingest);
    $display("MEASURE bufrcv_smoke %s combiner hard: %0d columns in %0d cycles; soft: %0d in %0d",
             cfg_name, st.m_llr_cols[0], st.m_llr_cycles[0], st.m_llr_cols[1], st.m_llr_cycles[1]);
    $display("MEASURE bufrcv_smoke %s ph_cw to bf_job: %0d cycles; bf_res to rc_cw: %0d cycles",
             cfg_name, st.t_bf_job[c0.id] - st.t_cw[c0.id], st.t_rpt[c0.id] - st.t_bf_res[c0.id]);
    $display("MEASURE bufrcv_smoke %s sector W stream: %0d beats in %0d cycles", cfg_name,
             st.m_w_beats, st.m_w_last - st.m_w_first + 1);
    if (st.m_llr_cols[0] != st.m_llr_cycles[0] || st.m_llr_cols[1] != st.m_llr_cycles[1])
      st.fail("the combiner did not sustain one column per cycle");
    check_pool_full("after the measurements");
  endtask

  task run();
    fork
      cycle_loop();
    join_none
    reset();
    load_code_header();
    $display("[%0d] %s: n_b %0d, Z %0d, %0d words per codeword", st.cycle, cfg_name, st.n_b,
             1 << st.z_log2, st.n_words);
    // The free list fills one slot per cycle after reset.
    wait_cycles(BUF_SLOTS);
    check_pool_full("after reset");
    if (st.errors == 0) scenario_program();
    if (st.errors == 0) scenario_ladder();
    if (st.errors == 0) scenario_errors();
    if (st.errors == 0) scenario_abort();
    if (st.errors == 0) scenario_reset();
    if (st.errors == 0) scenario_measure();
    foreach (st.cases[id])
      if (!st.cases[id].reported) st.fail($sformatf("codeword %0d never reported", id));
    if (bnf_chk_pkg::chk_errors != 0) st.fail({"bound checker: ", bnf_chk_pkg::chk_first_msg});
    if (st.errors != 0) finish_fail(st.first_error);
    $display("%s%s", $sformatf("[%0d] %0d reports, %0d bit-flip jobs, %0d min-sum jobs, ",
                               st.cycle, qm.reports,
                               bf[0].jobs + ((NUM_BF > 1) ? bf[NUM_BF-1].jobs : 0), ms.jobs),
             $sformatf("%0d re-reads, %0d AR and %0d AW bursts", sched.rereads, axi.ar_bursts,
                       axi.aw_bursts));
    $display("TEST PASSED: %s", test_name());
    $finish;
  endtask
endclass
