// invalid_desc: invalid descriptors complete with INVALID and never reach a die.
//
// One descriptor per rule of Interfaces, "Descriptor": unknown opcodes, a die not below
// NUM_CH * DIES_PER_CH, read codeword ranges that are empty or pass the page, programs that are
// not a whole page, a code not below NUM_CODES or not loaded (the firmware loads all codes but the
// last), data and metadata addresses that are misaligned or have bits above AXI_AW, and every
// reserved field nonzero; spread over the four rings. While they run, no PHY cycle may appear on
// any channel. Then valid commands on every ring (a read ID with misaligned, unchecked addresses
// among them) complete normally, so every ring went on. ERR_STATUS shows the invalid-descriptor
// bit (and the log overflow bit: more invalid commands than log entries), and the error log holds
// only INVALID records of these commands.
class bnf_test_invalid_desc extends bnf_test_base;

  bnf_desc bad[$];

  function new(bnf_env env);
    super.new("invalid_desc", env);
  endfunction

  function bnf_tlm_pred find_pred(bnf_desc d);
    foreach (env.sb.pend[i]) if (env.sb.pend[i].d == d) return env.sb.pend[i];
    return null;
  endfunction

  function int phy_cycles();
    int n;
    n = 0;
    foreach (env.phys[c])
    n += env.phys[c].n_cmd + env.phys[c].n_addr + env.phys[c].n_din + env.phys[c].n_dout;
    return n;
  endfunction

  function void add(bnf_desc d);
    bad.push_back(d);
  endfunction

  function bnf_desc rd(int ring);
    return env.new_read(ring, 0, env.make_row(20, 1), 0, 2);
  endfunction

  function bnf_desc rsvd(int word, int bit_idx);
    bnf_desc d;
    d = rd(RING_HOST_RD);
    d.rsvd[word][bit_idx] = 1'b1;
    return d;
  endfunction

  function void build_bad();
    bnf_desc d;
    // Opcodes
    d = env.new_desc(8'h00, RING_MAINT, 0);
    add(d);
    d = env.new_desc(8'h09, RING_MAINT, 1 % NUM_DIES);
    add(d);
    d = env.new_desc(8'hFF, RING_HOST_RD, 0);
    add(d);
    d = env.new_desc(8'h81, RING_BG, 0);
    add(d);
    // Die range
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, NUM_DIES);
    add(d);
    d = rd(RING_HOST_RD);
    d.die = 255;
    add(d);
    // Read codeword ranges
    d = rd(RING_HOST_RD);
    d.cw_count = 0;
    add(d);
    d = rd(RING_BG);
    d.cw_start = 7;
    d.cw_count = 2;
    add(d);
    d = rd(RING_HOST_RD);
    d.cw_start = 0;
    d.cw_count = 9;
    add(d);
    // Programs that are not a whole page
    d = env.new_program(RING_HOST_WR, 0, env.make_row(21, 0));
    d.cw_start = 1;
    add(d);
    d = env.new_program(RING_BG, 0, env.make_row(21, 1));
    d.cw_count = 7;
    add(d);
    // Codes: the last code is not loaded; at boot 2 and 3 are not below NUM_CODES
    d = rd(RING_HOST_RD);
    d.code = NUM_CODES - 1;
    add(d);
    d = env.new_program(RING_HOST_WR, 0, env.make_row(21, 2), 0);
    d.code = NUM_CODES - 1;
    add(d);
    if (NUM_CODES < 4) begin
      d = rd(RING_BG);
      d.code = 3;
      add(d);
    end
    // Alignment and address range
    d = rd(RING_HOST_RD);
    d.daddr += AXI_SB / 2;
    add(d);
    d = rd(RING_HOST_RD);
    d.maddr += 16;
    add(d);
    d = env.new_program(RING_HOST_WR, 0, env.make_row(21, 3));
    d.daddr += AXI_SB / 2;
    add(d);
    d = env.new_program(RING_HOST_WR, 0, env.make_row(21, 4));
    d.maddr += 8;
    add(d);
    d = rd(RING_BG);
    d.daddr |= 64'h1 << AXI_AW;
    add(d);
    d = rd(RING_HOST_RD);
    d.maddr |= 64'h1 << 63;
    add(d);
    // Reserved fields: word 0 [15:10], word 1 [23:20], word 2 [3], [15:10], [31:24], words 8-15
    add(rsvd(0, 10));
    add(rsvd(0, 15));
    add(rsvd(1, 20));
    add(rsvd(1, 23));
    add(rsvd(2, 3));
    add(rsvd(2, 12));
    add(rsvd(2, 31));
    add(rsvd(8, 0));
    add(rsvd(12, 17));
    add(rsvd(15, 31));
    d = env.new_desc(DOP_READ_ID, RING_MAINT, 0);
    d.rsvd[9][5] = 1'b1;
    add(d);
  endfunction

  virtual task body();
    bnf_desc d;
    bnf_desc p;
    bnf_tlm_pred p_ok;
    bnf_tlm_pred p_id;
    int n_phy;
    int n_first_phase;
    logic [31:0] v;
    logic [127:0] recs[$];
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 30;
    env.fw.ncodes = NUM_CODES - 1;
    init_env();
    if (failed()) return;
    env.wait_cycles(200);
    n_phy = phy_cycles();
    build_bad();
    foreach (bad[i]) env.submit(bad[i]);
    wait_all(400_000);
    if (failed()) return;
    if (phy_cycles() != n_phy)
      fail($sformatf("%0d PHY cycles while only invalid descriptors ran", phy_cycles() - n_phy));
    n_first_phase = env.sb.n_cpl;
    if (n_first_phase != bad.size())
      fail($sformatf("%0d completions for %0d invalid descriptors", n_first_phase, bad.size()));
    env.fw.rd(R_ERR_STATUS, v);
    if (v[ERRB_INVALID] !== 1'b1) fail($sformatf("ERR_STATUS %08h: invalid bit not set", v));
    if (v[ERRB_LOG_OVF] !== 1'b1)
      fail($sformatf("ERR_STATUS %08h: %0d failed commands, log overflow bit not set", v, bad.size()
           ));
    if ((v & 32'h0000_01FF) != 0)
      fail($sformatf("ERR_STATUS %08h: error bits other than invalid and log overflow", v));
    env.fw.read_log(recs);
    if (recs.size() != 16) fail($sformatf("error log holds %0d records, expected 16", recs.size()));
    foreach (recs[i]) begin
      bit known;
      known = 1'b0;
      foreach (bad[k]) if (bad[k].cid == recs[i][15:0]) known = 1'b1;
      if (recs[i][23:16] != ST_INVALID || !known)
        fail($sformatf(
             "log record %0d: command id %04h status %02h, expected an INVALID record",
             i,
             recs[i][15:0],
             recs[i][23:16]
             ));
    end
    env.fw.wr(R_ERR_STATUS, 32'h0000_0FFF);
    if (failed()) return;
    // Every ring goes on with valid commands.
    p = env.new_program(RING_HOST_WR, 0, env.make_row(20, 1));
    run_one(p);
    // The addresses of a command other than a read or program are not checked (Queue manager,
    // "Tag allocation and decode"): predicted as the same read ID with clean addresses.
    d = env.new_desc(DOP_READ_ID, RING_MAINT, NUM_DIES - 1);
    p_ok = env.model.predict(d);
    d.daddr = 64'h0000_2000_0003;
    d.maddr = 64'h0001_0000_0000_0005;
    env.submit(d);
    p_id = find_pred(d);
    if (p_id == null) begin
      fail("no prediction for the read ID");
      return;
    end
    p_id.status = p_ok.status;
    p_id.chk_info = p_ok.chk_info;
    p_id.info = p_ok.info;
    p_id.info_mask = p_ok.info_mask;
    d = env.new_read(RING_HOST_RD, 0, env.make_row(20, 1), 0, 2);
    env.submit(d);
    d = env.new_read(RING_BG, 0, env.make_row(20, 1), 6, 2);
    env.submit(d);
    d = env.new_desc(DOP_READ_STATUS, RING_MAINT, 0);
    env.submit(d);
    wait_all(1_000_000);
    if (failed()) return;
    if (env.sb.n_cpl != n_first_phase + 5)
      fail($sformatf(
           "%0d completions after the valid commands, expected %0d", env.sb.n_cpl, n_first_phase + 5
           ));
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h0) fail($sformatf("ERR_STATUS %08h after valid commands only", v));
  endtask

endclass
