// bnf_axi_mem: AXI4 slave memory model (the host's system memory).
//
// A sparse byte memory answers the DUT's bursts. Every cycle it decides the ready of AR, AW and
// W at random (ready_pct), holds each read burst and each write response for a random latency,
// and then serves the ready ones: among IDs in random order (out of order across IDs), in
// order within an ID, with random gaps in RVALID and BVALID. With rd_interleave the R beats of
// different IDs interleave beat by beat. W beats may arrive before their AW. Address ranges
// answer SLVERR or DECERR (reads: the beats inside the range; writes: the whole burst, which is
// then not written). One address range may hold its reads for a latency of its own (host data
// that arrives late). The AXI rules themselves are checked by bnf_axi_protocol_chk.
class bnf_axi_mem;

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int              len;
    longint unsigned due;
    int              beat;
  } rd_burst_t;

  typedef struct {
    logic [3:0]      id;
    longint unsigned addr;
    int              len;
  } aw_t;

  typedef struct {
    logic [AXI_DW-1:0] data[$];
    logic [AXI_SB-1:0] strb[$];
  } w_burst_t;

  typedef struct {
    logic [3:0]      id;
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned addr;
  } b_t;

  // A write response handed to the master (record_b): its burst's address, the response and
  // the time of the BVALID/BREADY edge.
  typedef struct {
    longint unsigned addr;
    logic [3:0]      id;
    logic [1:0]      resp;
    realtime         time_ns;
  } b_rec_t;

  typedef struct {
    longint unsigned lo;        // first byte
    longint unsigned hi;        // one past the last byte
    logic [1:0]      resp;
    bit              on_read;
    bit              on_write;
  } err_range_t;

  typedef struct {
    longint unsigned addr;
    int              nbytes;
    longint unsigned cycle;
    realtime         time_ns;
    logic [3:0]      id;
  } wr_rec_t;

  virtual bnf_axi_if vif;
  bnf_rand           rng;
  bnf_cov            cov;

  byte unsigned      mem[longint unsigned];
  err_range_t        err_ranges                                                    [ $];

  // Knobs
  int                ready_pct;  // AR, AW, W ready probability
  int                r_gap_pct;  // probability of an RVALID gap cycle
  int                b_gap_pct;  // probability of a BVALID gap cycle
  int                rd_lat_min;  // AR accepted to first R beat allowed, cycles
  int                rd_lat_max;
  int                wr_lat_min;  // last W beat (with its AW) to B allowed, cycles
  int                wr_lat_max;
  bit                rd_interleave;
  // Reads of [rd_slow_lo, rd_slow_hi) are held rd_slow_lat cycles instead (0: off); bursts of
  // other addresses behind them on the same ID still wait for them (in order within an ID).
  longint unsigned   rd_slow_lo;
  longint unsigned   rd_slow_hi;
  int                rd_slow_lat;
  bit                record_writes;
  bit                record_b;  // log every write response handshake in b_log

  // State
  longint unsigned   cycle;
  rd_burst_t         rq                                                            [16] [$];
  aw_t               aw_q                                                          [ $];
  w_burst_t          w_done_q                                                      [ $];
  w_burst_t          w_cur;
  b_t                bq                                                            [16] [$];
  bit                ar_rdy_q;
  bit                aw_rdy_q;
  bit                w_rdy_q;
  bit                r_vld_q;
  int                r_id_q;
  bit                b_vld_q;
  int                b_id_q;
  bit                in_reset;

  // Statistics
  int unsigned       n_ar;
  int unsigned       n_aw;
  int unsigned       n_r_beats;
  int unsigned       n_w_beats;
  int unsigned       n_rd_err_beats;
  int unsigned       n_wr_err_bursts;
  wr_rec_t           wr_log                                                        [ $];
  b_rec_t            b_log                                                         [ $];

  function new(virtual bnf_axi_if vif, longint unsigned seed);
    this.vif      = vif;
    rng           = new(seed);
    ready_pct     = 100;
    r_gap_pct     = 0;
    b_gap_pct     = 0;
    rd_lat_min    = 2;
    rd_lat_max    = 2;
    wr_lat_min    = 2;
    wr_lat_max    = 2;
    rd_interleave = 1'b0;
    rd_slow_lo    = 0;
    rd_slow_hi    = 0;
    rd_slow_lat   = 0;
    record_writes = 1'b0;
    record_b      = 1'b0;
    cycle         = 0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Backdoor access (the host CPU's view of its memory)
  // ------------------------------------------------------------------------------------------
  // Fixed timing for latency measurements: always ready, no R or B gap cycles, read and write
  // latency from lat_min to lat_max cycles.
  function void set_fixed_timing(int lat_min, int lat_max);
    ready_pct  = 100;
    r_gap_pct  = 0;
    b_gap_pct  = 0;
    rd_lat_min = lat_min;
    rd_lat_max = lat_max;
    wr_lat_min = lat_min;
    wr_lat_max = lat_max;
  endfunction

  function byte unsigned rd8(longint unsigned a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  function void wr8(longint unsigned a, byte unsigned v);
    mem[a] = v;
  endfunction

  function logic [31:0] rd32(longint unsigned a);
    return {rd8(a + 3), rd8(a + 2), rd8(a + 1), rd8(a)};
  endfunction

  function void wr32(longint unsigned a, logic [31:0] v);
    for (int i = 0; i < 4; i++) mem[a+i] = v[8*i+:8];
  endfunction

  function void write_bytes(longint unsigned a, const ref byte unsigned b[]);
    foreach (b[i]) mem[a+i] = b[i];
  endfunction

  function void read_bytes(longint unsigned a, int n, ref byte unsigned b[]);
    b = new[n];
    foreach (b[i]) b[i] = rd8(a + i);
  endfunction

  function void fill(longint unsigned a, int n, byte unsigned v);
    for (int i = 0; i < n; i++) mem[a+i] = v;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Error injection
  // ------------------------------------------------------------------------------------------
  function void add_err_range(longint unsigned lo, longint unsigned hi, logic [1:0] resp,
                              bit on_read, bit on_write);
    err_range_t r;
    r.lo       = lo;
    r.hi       = hi;
    r.resp     = resp;
    r.on_read  = on_read;
    r.on_write = on_write;
    err_ranges.push_back(r);
  endfunction

  function void clear_err_ranges();
    err_ranges.delete();
  endfunction

  // Response for an access of n bytes at a (OKAY when no range covers any of its bytes).
  function logic [1:0] resp_for(longint unsigned a, int n, bit is_write);
    foreach (err_ranges[i]) begin
      if ((is_write ? err_ranges[i].on_write : err_ranges[i].on_read) &&
          a < err_ranges[i].hi && a + n > err_ranges[i].lo)
        return err_ranges[i].resp;
    end
    return 2'b00;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bus model
  // ------------------------------------------------------------------------------------------
  // Idle values, set directly (at time zero, before any clock edge) and through the clocking
  // block, whose drives only take effect on a change of its own copy of each signal.
  function void drive_idle();
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.arready = 1'b0;
    vif.bvalid  = 1'b0;
    vif.bid     = '0;
    vif.bresp   = '0;
    vif.rvalid  = 1'b0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 1'b0;
    vif.cb.awready <= 1'b0;
    vif.cb.wready  <= 1'b0;
    vif.cb.arready <= 1'b0;
    vif.cb.bvalid  <= 1'b0;
    vif.cb.bid     <= '0;
    vif.cb.bresp   <= '0;
    vif.cb.rvalid  <= 1'b0;
    vif.cb.rid     <= '0;
    vif.cb.rdata   <= '0;
    vif.cb.rresp   <= '0;
    vif.cb.rlast   <= 1'b0;
  endfunction

  // Drops every transaction in flight (the DUT was reset); memory contents stay.
  function void flush();
    foreach (rq[i]) rq[i].delete();
    foreach (bq[i]) bq[i].delete();
    aw_q.delete();
    w_done_q.delete();
    w_cur.data.delete();
    w_cur.strb.delete();
    r_vld_q = 1'b0;
    b_vld_q = 1'b0;
  endfunction

  function int lat(int lo, int hi);
    return rng.range(lo, hi);
  endfunction

  function void commit_write(aw_t aw, w_burst_t wb);
    logic [1:0] resp;
    b_t b;
    int nbytes;
    nbytes = (aw.len + 1) * AXI_SB;
    resp   = resp_for(aw.addr, nbytes, 1'b1);
    if (wb.data.size() != aw.len + 1)
      bnf_report::error("axi_mem", $sformatf(
                        "write burst id %0d addr %h: %0d W beats for awlen %0d",
                        aw.id,
                        aw.addr,
                        wb.data.size(),
                        aw.len
                        ));
    if (resp == 2'b00) begin
      foreach (wb.data[i]) begin
        longint unsigned ba;
        ba = (aw.addr & ~longint'(AXI_SB - 1)) + longint'(i) * AXI_SB;
        for (int b2 = 0; b2 < AXI_SB; b2++) begin
          if (wb.strb[i][b2]) mem[ba+b2] = wb.data[i][8*b2+:8];
        end
      end
    end else begin
      n_wr_err_bursts++;
    end
    if (cov != null) cov.cg_axi.sample(1, int'(resp));
    if (record_writes) begin
      wr_rec_t r;
      r.addr    = aw.addr;
      r.nbytes  = nbytes;
      r.cycle   = cycle;
      r.time_ns = $realtime;
      r.id      = aw.id;
      wr_log.push_back(r);
    end
    b.id   = aw.id;
    b.resp = resp;
    b.addr = aw.addr;
    b.due  = cycle + lat(wr_lat_min, wr_lat_max);
    bq[aw.id].push_back(b);
  endfunction

  function void r_beat(int id, output logic [AXI_DW-1:0] data, output logic [1:0] resp,
                       output bit last);
    rd_burst_t rb;
    longint unsigned ba;
    rb = rq[id][0];
    ba = (rb.addr & ~longint'(AXI_SB - 1)) + longint'(rb.beat) * AXI_SB;
    for (int b2 = 0; b2 < AXI_SB; b2++) data[8*b2+:8] = rd8(ba + b2);
    resp = resp_for(ba, AXI_SB, 1'b0);
    last = (rb.beat == rb.len);
  endfunction

  // IDs whose oldest read burst may send now.
  function void ready_rd_ids(ref int ids[$]);
    ids.delete();
    for (int i = 0; i < 16; i++) if (rq[i].size() != 0 && rq[i][0].due <= cycle) ids.push_back(i);
  endfunction

  function void ready_b_ids(ref int ids[$]);
    ids.delete();
    for (int i = 0; i < 16; i++) if (bq[i].size() != 0 && bq[i][0].due <= cycle) ids.push_back(i);
  endfunction

  // The values last driven through the clocking block on the readies and valids: a drive is
  // made only on a change, since an unchanged drive would not change the signal but would
  // still cost the simulator a time step at the output skew every cycle. -1 before the first
  // drive, so that the first drive is always made.
  int ar_rdy_drv = -1;
  int aw_rdy_drv = -1;
  int w_rdy_drv  = -1;
  int r_vld_drv  = -1;
  int b_vld_drv  = -1;

  task run();
    int ids[$];
    forever begin
      @(vif.cb);
      cycle++;
      // While the DUT is in reset every transaction is dropped and every valid is low.
      if (in_reset) begin
        flush();
        ar_rdy_q = 1'b0;
        aw_rdy_q = 1'b0;
        w_rdy_q  = 1'b0;
        vif.cb.arready <= 1'b0;
        vif.cb.awready <= 1'b0;
        vif.cb.wready  <= 1'b0;
        vif.cb.rvalid  <= 1'b0;
        vif.cb.bvalid  <= 1'b0;
        ar_rdy_drv = 0;
        aw_rdy_drv = 0;
        w_rdy_drv  = 0;
        r_vld_drv  = 0;
        b_vld_drv  = 0;
        continue;
      end
      // Handshakes of the edge just passed
      if (ar_rdy_q && vif.cb.arvalid === 1'b1) begin
        rd_burst_t rb;
        rb.id   = vif.cb.arid;
        rb.addr = longint'(vif.cb.araddr);
        rb.len  = int'(vif.cb.arlen);
        rb.due  = cycle + lat(rd_lat_min, rd_lat_max);
        if (rd_slow_lat > 0 && rb.addr >= rd_slow_lo && rb.addr < rd_slow_hi)
          rb.due = cycle + rd_slow_lat;
        rb.beat = 0;
        rq[rb.id].push_back(rb);
        n_ar++;
      end
      if (r_vld_q && vif.cb.rready === 1'b1) begin
        n_r_beats++;
        if (rq[r_id_q][0].beat == rq[r_id_q][0].len) void'(rq[r_id_q].pop_front());
        else rq[r_id_q][0].beat++;
        r_vld_q = 1'b0;
      end
      if (aw_rdy_q && vif.cb.awvalid === 1'b1) begin
        aw_t aw;
        aw.id   = vif.cb.awid;
        aw.addr = longint'(vif.cb.awaddr);
        aw.len  = int'(vif.cb.awlen);
        aw_q.push_back(aw);
        n_aw++;
      end
      if (w_rdy_q && vif.cb.wvalid === 1'b1) begin
        w_cur.data.push_back(vif.cb.wdata);
        w_cur.strb.push_back(vif.cb.wstrb);
        n_w_beats++;
        if (vif.cb.wlast === 1'b1) begin
          w_done_q.push_back(w_cur);
          w_cur.data.delete();
          w_cur.strb.delete();
        end
      end
      while (aw_q.size() != 0 && w_done_q.size() != 0) begin
        commit_write(aw_q.pop_front(), w_done_q.pop_front());
      end
      if (b_vld_q && vif.cb.bready === 1'b1) begin
        if (record_b) begin
          b_rec_t br;
          br.addr    = bq[b_id_q][0].addr;
          br.id      = bq[b_id_q][0].id;
          br.resp    = bq[b_id_q][0].resp;
          br.time_ns = $realtime;
          b_log.push_back(br);
        end
        void'(bq[b_id_q].pop_front());
        b_vld_q = 1'b0;
      end
      // Drives for the next edge
      ar_rdy_q = rng.chance(ready_pct);
      aw_rdy_q = rng.chance(ready_pct);
      w_rdy_q  = rng.chance(ready_pct);
      if (int'(ar_rdy_q) != ar_rdy_drv) vif.cb.arready <= ar_rdy_q;
      if (int'(aw_rdy_q) != aw_rdy_drv) vif.cb.awready <= aw_rdy_q;
      if (int'(w_rdy_q) != w_rdy_drv) vif.cb.wready <= w_rdy_q;
      ar_rdy_drv = int'(ar_rdy_q);
      aw_rdy_drv = int'(aw_rdy_q);
      w_rdy_drv  = int'(w_rdy_q);
      // R: a presented beat is held until taken; otherwise pick the next one.
      if (!r_vld_q) begin
        ready_rd_ids(ids);
        if (ids.size() != 0 && !rng.chance(r_gap_pct)) begin
          int pick;
          logic [AXI_DW-1:0] d;
          logic [1:0] rs;
          bit last;
          pick = ids[rng.range(0, ids.size()-1)];
          // Without interleaving, a burst that has started keeps the bus until its last beat.
          if (!rd_interleave) begin
            for (int i = 0; i < 16; i++) begin
              if (rq[i].size() != 0 && rq[i][0].beat != 0) pick = i;
            end
          end
          r_beat(pick, d, rs, last);
          r_vld_q = 1'b1;
          r_id_q  = pick;
          if (rs != 2'b00) n_rd_err_beats++;
          if (cov != null && last) cov.cg_axi.sample(0, int'(rs));
          vif.cb.rvalid <= 1'b1;
          r_vld_drv = 1;
          vif.cb.rid   <= pick[3:0];
          vif.cb.rdata <= d;
          vif.cb.rresp <= rs;
          vif.cb.rlast <= last;
        end else begin
          if (r_vld_drv != 0) vif.cb.rvalid <= 1'b0;
          r_vld_drv = 0;
        end
      end
      if (!b_vld_q) begin
        ready_b_ids(ids);
        if (ids.size() != 0 && !rng.chance(b_gap_pct)) begin
          int pick;
          pick    = ids[rng.range(0, ids.size() - 1)];
          b_vld_q = 1'b1;
          b_id_q  = pick;
          vif.cb.bvalid <= 1'b1;
          b_vld_drv = 1;
          vif.cb.bid   <= pick[3:0];
          vif.cb.bresp <= bq[pick][0].resp;
        end else begin
          if (b_vld_drv != 0) vif.cb.bvalid <= 1'b0;
          b_vld_drv = 0;
        end
      end
    end
  endtask

  // Time of the last recorded write (record_writes) that touches bytes [lo, hi), or -1.
  function realtime last_write_ns(longint unsigned lo, longint unsigned hi);
    realtime t;
    t = -1.0;
    foreach (wr_log[i]) begin
      if (wr_log[i].addr < hi && wr_log[i].addr + wr_log[i].nbytes > lo) t = wr_log[i].time_ns;
    end
    return t;
  endfunction

  // Time of the first recorded write response (record_b) of a burst at address a given at or
  // after time t0, or -1; resp returns its response.
  function realtime b_time_at(longint unsigned a, realtime t0, output logic [1:0] resp);
    resp = 2'b00;
    foreach (b_log[i]) begin
      if (b_log[i].addr == a && b_log[i].time_ns >= t0) begin
        resp = b_log[i].resp;
        return b_log[i].time_ns;
      end
    end
    return -1.0;
  endfunction

  // Bursts or responses still owed to the master.
  function int pending();
    int n;
    n = aw_q.size() + w_done_q.size();
    foreach (rq[i]) n += rq[i].size();
    foreach (bq[i]) n += bq[i].size();
    return n;
  endfunction

endclass
