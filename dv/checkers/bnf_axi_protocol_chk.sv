// bnf_axi_protocol_chk: AXI4 protocol checker bound to bnf_top's master port.
//
// Master side (the DUT): AW, W and AR held stable while valid and not ready; every burst INCR,
// full width (size = log2(AXI_DW / 8)), aligned, at most 16 beats, not crossing 4 KiB, cache
// 0011 and prot 000, IDs from the requesters' ranges (reads 0-3 and 5-10, writes 4 and 11-15);
// W beats per burst equal awlen + 1 with wlast on the last beat, bursts in AW order (W may lead
// AW); no unknown values on valids, or on payloads while valid. Slave side (the memory model):
// R and B held stable until taken, every R beat and B response for an outstanding burst of its
// ID, R beats of an ID in AR order with rlast exactly on the last beat, B only after the burst's
// last W beat.
module bnf_axi_protocol_chk #(
    parameter int AXI_DW  = 128,
    parameter int AXI_IDW = 4,
    parameter int AXI_AW  = 48
) (
    input logic                clk,
    input logic                rst_n,
    // write address
    input logic [ AXI_IDW-1:0] awid,
    input logic [  AXI_AW-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [         3:0] awcache,
    input logic [         2:0] awprot,
    input logic                awvalid,
    input logic                awready,
    // write data
    input logic [  AXI_DW-1:0] wdata,
    input logic [AXI_DW/8-1:0] wstrb,
    input logic                wlast,
    input logic                wvalid,
    input logic                wready,
    // write response
    input logic [ AXI_IDW-1:0] bid,
    input logic [         1:0] bresp,
    input logic                bvalid,
    input logic                bready,
    // read address
    input logic [ AXI_IDW-1:0] arid,
    input logic [  AXI_AW-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic [         3:0] arcache,
    input logic [         2:0] arprot,
    input logic                arvalid,
    input logic                arready,
    // read data
    input logic [ AXI_IDW-1:0] rid,
    input logic [  AXI_DW-1:0] rdata,
    input logic [         1:0] rresp,
    input logic                rlast,
    input logic                rvalid,
    input logic                rready
);

  import bnf_chk_pkg::chk_fail;

  localparam int SB = AXI_DW / 8;
  localparam logic [2:0] SIZE = 3'($clog2(SB));

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  // ------------------------------------------------------------------------------------------
  // Handshake stability
  // ------------------------------------------------------------------------------------------
  a_aw_stable :
  assert property (@(posedge clk) disable iff (chk_off) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else chk_fail($sformatf("%m: AW dropped or changed before awready"));

  a_w_stable :
  assert property (@(posedge clk) disable iff (chk_off) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else chk_fail($sformatf("%m: W dropped or changed before wready"));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (chk_off) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else chk_fail($sformatf("%m: AR dropped or changed before arready"));

  a_b_stable :
  assert property (@(posedge clk) disable iff (chk_off) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else chk_fail($sformatf("%m: B dropped or changed before bready (memory model)"));

  a_r_stable :
  assert property (@(posedge clk) disable iff (chk_off) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else chk_fail($sformatf("%m: R dropped or changed before rready (memory model)"));

  a_no_x_valid :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown(
      {awvalid, wvalid, bready, arvalid, rready}
  ))
  else chk_fail($sformatf("%m: unknown value on a master valid or ready"));

  a_no_x_aw :
  assert property (@(posedge clk) disable iff (chk_off) awvalid |-> !$isunknown(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else chk_fail($sformatf("%m: unknown AW payload while awvalid"));

  a_no_x_w :
  assert property (@(posedge clk) disable iff (chk_off) wvalid |-> !$isunknown({wstrb, wlast}))
  else chk_fail($sformatf("%m: unknown wstrb or wlast while wvalid"));

  a_no_x_ar :
  assert property (@(posedge clk) disable iff (chk_off) arvalid |-> !$isunknown(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ))
  else chk_fail($sformatf("%m: unknown AR payload while arvalid"));

  // ------------------------------------------------------------------------------------------
  // Burst legality
  // ------------------------------------------------------------------------------------------
  function automatic string burst_error(logic [AXI_AW-1:0] addr, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] burst, logic [3:0] cache, logic [2:0] prot);
    int unsigned end_off;
    if (burst != 2'b01) return $sformatf("burst type %0d, INCR expected", burst);
    if (size != SIZE) return $sformatf("size %0d, %0d (full width) expected", size, SIZE);
    if (len > 8'd15) return $sformatf("%0d beats, at most 16 allowed", len + 1);
    if ((addr & AXI_AW'(SB - 1)) != 0)
      return $sformatf("address %h not aligned to %0d bytes", addr, SB);
    end_off = int'(addr[11:0]) + (int'(len) + 1) * SB;
    if (end_off > 4096) return $sformatf("address %h, %0d beats crosses 4 KiB", addr, len + 1);
    if (cache != 4'b0011) return $sformatf("cache %b, 0011 expected", cache);
    if (prot != 3'b000) return $sformatf("prot %b, 000 expected", prot);
    return "";
  endfunction

  always @(posedge clk) begin
    if (!chk_off && awvalid === 1'b1 && awready === 1'b1) begin
      string e;
      e = burst_error(awaddr, awlen, awsize, awburst, awcache, awprot);
      if (e != "") chk_fail($sformatf("%m: AW id %0d: %s", awid, e));
      // 4 completions, 10 read-level sweep result areas, 11-15 read data (the AXI master page)
      if (!(int'(awid) == 4 || int'(awid) >= 10))
        chk_fail($sformatf("%m: AW id %0d outside the write requesters' IDs", awid));
    end
    if (!chk_off && arvalid === 1'b1 && arready === 1'b1) begin
      string e;
      e = burst_error(araddr, arlen, arsize, arburst, arcache, arprot);
      if (e != "") chk_fail($sformatf("%m: AR id %0d: %s", arid, e));
      if (!(int'(arid) <= 3 || (int'(arid) >= 5 && int'(arid) <= 10)))
        chk_fail($sformatf("%m: AR id %0d outside the read requesters' IDs", arid));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write bursts: W beats against AW lengths (in order), B against completed bursts per ID
  // ------------------------------------------------------------------------------------------
  int aw_len_q[$];  // awlen + 1 of AWs whose W burst is not complete yet
  logic [3:0] aw_id_q[$];
  int w_len_q[$];  // beats of complete W bursts without their AW yet
  int w_beats;
  int unsigned b_owed[16];  // per ID: bursts complete (AW and W) without B
  int ar_len_q[16][$];  // per ID: beats of outstanding AR bursts, in order
  int r_beat[16];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      aw_id_q.delete();
      w_len_q.delete();
      w_beats = 0;
      for (int i = 0; i < 16; i++) begin
        b_owed[i] = 0;
        ar_len_q[i].delete();
        r_beat[i] = 0;
      end
    end else if (seen_reset) begin
      int wb;
      int cur_w;
      wb = w_beats;
      if (awvalid === 1'b1 && awready === 1'b1) begin
        aw_len_q.push_back(int'(awlen) + 1);
        aw_id_q.push_back(awid[3:0]);
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        wb++;
        if (wlast === 1'b1) begin
          w_len_q.push_back(wb);
          wb = 0;
        end
      end
      // A W burst whose AW is known must not run past its length.
      if (aw_len_q.size() > w_len_q.size()) begin
        cur_w = aw_len_q[w_len_q.size()];
        if (wb > cur_w || (wb == cur_w && wb != 0))
          chk_fail($sformatf("%m: W burst runs past awlen + 1 = %0d beats without wlast", cur_w));
      end
      while (aw_len_q.size() != 0 && w_len_q.size() != 0) begin
        int exp;
        int got;
        logic [3:0] id;
        exp = aw_len_q.pop_front();
        id  = aw_id_q.pop_front();
        got = w_len_q.pop_front();
        if (exp != got)
          chk_fail($sformatf("%m: id %0d: %0d W beats for awlen + 1 = %0d", id, got, exp));
        b_owed[id] = b_owed[id] + 1;
      end
      w_beats = wb;
      if (bvalid === 1'b1 && bready === 1'b1) begin
        if (b_owed[bid] == 0)
          chk_fail($sformatf("%m: B for id %0d without a completed write burst", bid));
        else b_owed[bid] = b_owed[bid] - 1;
      end
      if (arvalid === 1'b1 && arready === 1'b1) ar_len_q[arid].push_back(int'(arlen) + 1);
      if (rvalid === 1'b1 && rready === 1'b1) begin
        if (ar_len_q[rid].size() == 0) begin
          chk_fail($sformatf("%m: R beat for id %0d without an outstanding read burst", rid));
        end else begin
          bit last_exp;
          last_exp = (r_beat[rid] + 1 == ar_len_q[rid][0]);
          if (rlast !== last_exp)
            chk_fail($sformatf(
                     "%m: id %0d beat %0d of %0d: rlast %b",
                     rid,
                     r_beat[rid] + 1,
                     ar_len_q[rid][0],
                     rlast
                     ));
          if (last_exp) begin
            void'(ar_len_q[rid].pop_front());
            r_beat[rid] = 0;
          end else begin
            r_beat[rid] = r_beat[rid] + 1;
          end
        end
      end
    end
  end

endmodule

bind bnf_top bnf_axi_protocol_chk #(
    .AXI_DW (AXI_DW),
    .AXI_IDW(AXI_IDW),
    .AXI_AW (AXI_AW)
) u_bnf_axi_protocol_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
