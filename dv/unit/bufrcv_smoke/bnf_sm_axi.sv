// bnf_sm_axi: AXI memory model for the DMA's requesters: dh reads (AR/R) and ds writes
// (AW/W/B) on host memory in the store, with random latency and backpressure, SLVERR for
// addresses in error ranges, and checks of the burst rules and IDs.
class bnf_sm_axi extends bnf_sm_agent;
  typedef struct {
    longint unsigned addr;
    int len;
    int id;
    longint unsigned t;
  } burst_t;
  typedef struct {
    int id;
    bit err;
    longint unsigned t;
  } resp_t;
  burst_t arq[$];
  burst_t awq[$];
  resp_t bq[$];
  int r_beat;
  int w_beat;
  bit w_err;
  int lat_min;
  int lat_max;
  int bp_pct;
  longint unsigned rd_err_lo[$];
  longint unsigned rd_err_hi[$];
  longint unsigned wr_err_lo[$];
  longint unsigned wr_err_hi[$];
  int ar_bursts;
  int aw_bursts;
  localparam longint unsigned NB = longint'(W) / 8;

  function new(bnf_sm_store st, int unsigned seed);
    super.new(st, seed);
    lat_min = 3;
    lat_max = 30;
    bp_pct = 20;
    r_beat = 0;
    w_beat = 0;
    w_err = 0;
    ar_bursts = 0;
    aw_bursts = 0;
  endfunction

  virtual function void reset_state();
    arq.delete();
    awq.delete();
    bq.delete();
    r_beat = 0;
    w_beat = 0;
    w_err  = 1'b0;
  endfunction

  function longint unsigned latency();
    int l;
    l = st.perf ? lat_min : lat_min + int'(rnd(lat_max - lat_min + 1));
    return longint'(l);
  endfunction

  function bit in_range(longint unsigned a, const ref longint unsigned lo[$],
                        const ref longint unsigned hi[$]);
    foreach (lo[i]) if (a >= lo[i] && a < hi[i]) return 1;
    return 0;
  endfunction

  function void check_burst(string ch, longint unsigned addr, int len, int id, int id_lo,
                            int id_hi);
    if (len > 15) st.fail($sformatf("%s burst of %0d beats", ch, len + 1));
    if ((addr % NB) != 0) st.fail($sformatf("%s address %h not aligned", ch, addr));
    if ((addr % 4096) + (longint'(len) + 1) * NB > 4096)
      st.fail($sformatf("%s burst at %h of %0d beats crosses 4 KiB", ch, addr, len + 1));
    if (id < id_lo || id > id_hi)
      st.fail($sformatf("%s ID %0d outside %0d..%0d", ch, id, id_lo, id_hi));
  endfunction

  virtual function void drive();
    logic [W-1:0] d;
    // read address and data
    st.vif.dh_ar_ready = chance(100 - bp_pct);
    if (arq.size() != 0 && st.cycle >= arq[0].t) begin
      longint unsigned a;
      a = arq[0].addr + longint'(r_beat) * NB;
      for (int b = 0; b < W / 8; b++) d[8*b+:8] = st.rd_byte(a + longint'(b));
      st.vif.dh_r_valid = 1'b1;
      st.vif.dh_r_id    = 4'(arq[0].id);
      st.vif.dh_r_data  = d;
      st.vif.dh_r_resp  = in_range(a, rd_err_lo, rd_err_hi) ? 2'b10 : 2'b00;
      st.vif.dh_r_last  = (r_beat == arq[0].len);
    end else begin
      st.vif.dh_r_valid = 1'b0;
      st.vif.dh_r_last  = 1'b0;
    end
    // write address, data, response
    st.vif.ds_aw_ready = chance(100 - bp_pct);
    st.vif.ds_w_ready  = (awq.size() != 0) && chance(100 - bp_pct);
    if (bq.size() != 0 && st.cycle >= bq[0].t) begin
      st.vif.ds_b_valid = 1'b1;
      st.vif.ds_b_id    = 4'(bq[0].id);
      st.vif.ds_b_resp  = bq[0].err ? 2'b10 : 2'b00;
    end else begin
      st.vif.ds_b_valid = 1'b0;
    end
  endfunction

  virtual function void sample ();
    if (st.vif.dh_ar_valid && st.vif.dh_ar_ready) begin
      burst_t b;
      b.addr = longint'(st.vif.dh_ar_addr);
      b.len  = int'(st.vif.dh_ar_len);
      b.id   = int'(st.vif.dh_ar_id);
      b.t    = st.cycle + latency();
      if (arq.size() != 0 && b.t < arq[$].t) b.t = arq[$].t;
      check_burst("AR", b.addr, b.len, b.id, 5, 10);
      arq.push_back(b);
      ar_bursts++;
    end
    if (st.vif.dh_r_valid && st.vif.dh_r_ready) begin
      if (r_beat == arq[0].len) begin
        void'(arq.pop_front());
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
    if (st.vif.ds_aw_valid && st.vif.ds_aw_ready) begin
      burst_t b;
      b.addr = longint'(st.vif.ds_aw_addr);
      b.len  = int'(st.vif.ds_aw_len);
      b.id   = int'(st.vif.ds_aw_id);
      b.t    = 0;
      check_burst("AW", b.addr, b.len, b.id, 11, 15);
      awq.push_back(b);
      aw_bursts++;
    end
    if (st.vif.ds_w_valid && st.vif.ds_w_ready) begin
      longint unsigned a;
      a = awq[0].addr + longint'(w_beat) * NB;
      if (st.vif.ds_w_strb != '1) st.fail("W strobes not all set");
      if (st.perf && st.m_w_beats < INFO_WORDS) begin
        if (st.m_w_beats == 0) st.m_w_first = st.cycle;
        st.m_w_last = st.cycle;
        st.m_w_beats++;
      end
      if (st.vif.ds_w_last != (w_beat == awq[0].len))
        st.fail(
            $sformatf(
            "wlast %0b at beat %0d of a %0d-beat burst", st.vif.ds_w_last, w_beat, awq[0].len + 1));
      if (in_range(a, wr_err_lo, wr_err_hi)) begin
        w_err = 1'b1;
      end else begin
        for (int b = 0; b < W / 8; b++) st.mem[a+longint'(b)] = st.vif.ds_w_data[8*b+:8];
      end
      if (w_beat == awq[0].len) begin
        resp_t r;
        r.id  = awq[0].id;
        r.err = w_err;
        r.t   = st.cycle + latency();
        if (bq.size() != 0 && r.t < bq[$].t) r.t = bq[$].t;
        bq.push_back(r);
        void'(awq.pop_front());
        w_beat = 0;
        w_err  = 1'b0;
      end else begin
        w_beat++;
      end
    end
    if (st.vif.ds_b_valid && st.vif.ds_b_ready) void'(bq.pop_front());
  endfunction
endclass
