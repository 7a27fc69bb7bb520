// bnf_axi_mst_chk: bound checker of bnf_axi_mst.
//
// On the AXI port: address and data handshakes held stable until ready; every burst INCR,
// full width, at most 16 beats and inside one 4 KiB page; constant cache and protection
// attributes; W beats per burst equal to awlen + 1 in AW order (W may run ahead of AW on the
// port by up to two bursts), wlast on the last one; rlast
// on the last beat of each read burst (per ID, in order); no response for an ID without an
// outstanding burst. On the requester side: IDs from each requester's range, requester source
// rules (valid held until ready), R and B routed to the owner of the ID, at most OUTST
// outstanding bursts per requester, and one-hot arbiter grants.
module bnf_axi_mst_chk #(
    parameter int AXI_DW  = 128,
    parameter int AXI_IDW = 4,
    parameter int AXI_AW  = 48,
    parameter int OUTST   = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                qf_ar_valid,
    input logic                qf_ar_ready,
    input logic [ AXI_IDW-1:0] qf_ar_id,
    input logic [  AXI_AW-1:0] qf_ar_addr,
    input logic [         7:0] qf_ar_len,
    input logic                qf_r_valid,
    input logic [ AXI_IDW-1:0] qf_r_id,
    input logic                dh_ar_valid,
    input logic                dh_ar_ready,
    input logic [ AXI_IDW-1:0] dh_ar_id,
    input logic [  AXI_AW-1:0] dh_ar_addr,
    input logic [         7:0] dh_ar_len,
    input logic                dh_r_valid,
    input logic [ AXI_IDW-1:0] dh_r_id,
    input logic                qc_aw_valid,
    input logic                qc_aw_ready,
    input logic [ AXI_IDW-1:0] qc_aw_id,
    input logic [  AXI_AW-1:0] qc_aw_addr,
    input logic [         7:0] qc_aw_len,
    input logic                qc_b_valid,
    input logic [ AXI_IDW-1:0] qc_b_id,
    input logic                ds_aw_valid,
    input logic                ds_aw_ready,
    input logic [ AXI_IDW-1:0] ds_aw_id,
    input logic [  AXI_AW-1:0] ds_aw_addr,
    input logic [         7:0] ds_aw_len,
    input logic                ds_b_valid,
    input logic [ AXI_IDW-1:0] ds_b_id,
    input logic [ AXI_IDW-1:0] m_axi_awid,
    input logic [  AXI_AW-1:0] m_axi_awaddr,
    input logic [         7:0] m_axi_awlen,
    input logic [         2:0] m_axi_awsize,
    input logic [         1:0] m_axi_awburst,
    input logic [         3:0] m_axi_awcache,
    input logic [         2:0] m_axi_awprot,
    input logic                m_axi_awvalid,
    input logic                m_axi_awready,
    input logic [  AXI_DW-1:0] m_axi_wdata,
    input logic [AXI_DW/8-1:0] m_axi_wstrb,
    input logic                m_axi_wlast,
    input logic                m_axi_wvalid,
    input logic                m_axi_wready,
    input logic [ AXI_IDW-1:0] m_axi_bid,
    input logic                m_axi_bvalid,
    input logic                m_axi_bready,
    input logic [ AXI_IDW-1:0] m_axi_arid,
    input logic [  AXI_AW-1:0] m_axi_araddr,
    input logic [         7:0] m_axi_arlen,
    input logic [         2:0] m_axi_arsize,
    input logic [         1:0] m_axi_arburst,
    input logic [         3:0] m_axi_arcache,
    input logic [         2:0] m_axi_arprot,
    input logic                m_axi_arvalid,
    input logic                m_axi_arready,
    input logic [ AXI_IDW-1:0] m_axi_rid,
    input logic                m_axi_rlast,
    input logic                m_axi_rvalid,
    input logic                m_axi_rready,
    input logic [         1:0] ax_ar_gnt,
    input logic [         1:0] ax_aw_gnt
);

  import bnf_chk_pkg::chk_fail;

  localparam int SIZE = $clog2(AXI_DW / 8);

  // Granted AWs wait in the two-entry AW slice, and W follows only granted AWs: at most two W
  // bursts can complete ahead of their AW on the port.
  localparam int W_AHEAD_MAX = 2;

  int unsigned w_len_q  [ $];
  int unsigned w_ahead_q[ $];
  int unsigned w_beat;
  int unsigned r_len_q  [16] [$];
  int unsigned r_beat   [16];
  int unsigned b_pend   [16];
  int          out_qf;
  int          out_dh;
  int          out_qc;
  int          out_ds;

  // A burst of len + 1 beats of 2**SIZE bytes stays within one 4 KiB page.
  function automatic bit f_in_page(logic [AXI_AW-1:0] a, logic [7:0] len);
    longint last;
    last = longint'(a) + ((longint'(len) + 1) << SIZE) - 1;
    return (last >> 12) == (longint'(a) >> 12);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_len_q.delete();
      w_ahead_q.delete();
      w_beat = 0;
      for (int i = 0; i < 16; i++) begin
        r_len_q[i].delete();
        r_beat[i] = 0;
        b_pend[i] = 0;
      end
      out_qf = 0;
      out_dh = 0;
      out_qc = 0;
      out_ds = 0;
    end else begin
      // AXI4 lets write data reach the port before its address (the AW and W slices are
      // separate, and a stalled awready holds only AW): bursts of W that complete before their
      // AW is accepted wait in w_ahead_q and are compared with the next AW lengths, in order.
      if (m_axi_awvalid && m_axi_awready) begin
        b_pend[m_axi_awid]++;
        if (w_ahead_q.size() != 0) begin
          if (w_ahead_q[0] != int'(m_axi_awlen) + 1) begin
            chk_fail($sformatf(
                     "%m: W burst of %0d beats ahead of an AW of %0d",
                     w_ahead_q[0],
                     int'(m_axi_awlen) + 1
                     ));
          end
          void'(w_ahead_q.pop_front());
        end else begin
          if (w_len_q.size() == 0 && w_beat >= int'(m_axi_awlen) + 1) begin
            chk_fail(
                $sformatf(
                "%m: %0d W beats without wlast ahead of an AW of %0d", w_beat, int'(m_axi_awlen) + 1
                ));
          end
          w_len_q.push_back(int'(m_axi_awlen) + 1);
        end
      end
      if (m_axi_wvalid && m_axi_wready) begin
        w_beat++;
        if (w_len_q.size() == 0) begin
          if (m_axi_wlast) begin
            w_ahead_q.push_back(w_beat);
            w_beat = 0;
            if (w_ahead_q.size() > W_AHEAD_MAX) begin
              chk_fail($sformatf("%m: %0d W bursts ahead of their AW", w_ahead_q.size()));
            end
          end
        end else begin
          if (m_axi_wlast !== (w_beat == w_len_q[0])) begin
            chk_fail($sformatf("%m: wlast %0b on beat %0d of %0d", m_axi_wlast, w_beat, w_len_q[0]
                     ));
          end
          if (w_beat == w_len_q[0]) begin
            void'(w_len_q.pop_front());
            w_beat = 0;
          end
        end
      end
      if (m_axi_arvalid && m_axi_arready) begin
        r_len_q[m_axi_arid].push_back(int'(m_axi_arlen) + 1);
      end
      if (m_axi_rvalid && m_axi_rready) begin
        if (r_len_q[m_axi_rid].size() == 0) begin
          chk_fail($sformatf("%m: R beat for ID %0d without a burst", m_axi_rid));
        end else begin
          r_beat[m_axi_rid]++;
          if (m_axi_rlast !== (r_beat[m_axi_rid] == r_len_q[m_axi_rid][0])) begin
            chk_fail(
                $sformatf(
                "%m: rlast %0b on beat %0d of ID %0d", m_axi_rlast, r_beat[m_axi_rid], m_axi_rid));
          end
          if (r_beat[m_axi_rid] == r_len_q[m_axi_rid][0]) begin
            void'(r_len_q[m_axi_rid].pop_front());
            r_beat[m_axi_rid] = 0;
          end
        end
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (b_pend[m_axi_bid] == 0)
          chk_fail($sformatf("%m: B for ID %0d without a burst", m_axi_bid));
        else b_pend[m_axi_bid]--;
      end
      // Outstanding bursts per requester: from the requester's address handshake to the
      // last response beat.
      out_qf += (qf_ar_valid && qf_ar_ready) ? 1 : 0;
      out_dh += (dh_ar_valid && dh_ar_ready) ? 1 : 0;
      out_qc += (qc_aw_valid && qc_aw_ready) ? 1 : 0;
      out_ds += (ds_aw_valid && ds_aw_ready) ? 1 : 0;
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        if (m_axi_rid < 4) out_qf--;
        else out_dh--;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        if (m_axi_bid == 4) out_qc--;
        else out_ds--;
      end
      if (out_qf > OUTST || out_dh > OUTST || out_qc > OUTST || out_ds > OUTST) begin
        chk_fail($sformatf(
                 "%m: more than %0d outstanding bursts (%0d %0d %0d %0d)",
                 OUTST,
                 out_qf,
                 out_dh,
                 out_qc,
                 out_ds
                 ));
      end
    end
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
      $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen}
  ))
  else chk_fail($sformatf("%m: AW changed before awready"));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid &&
      $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else chk_fail($sformatf("%m: W changed before wready"));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
      $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen}
  ))
  else chk_fail($sformatf("%m: AR changed before arready"));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awlen <= 8'd15 && f_in_page(
      m_axi_awaddr, m_axi_awlen
  ) && m_axi_awaddr[SIZE-1:0] == '0)
  else chk_fail($sformatf("%m: illegal write burst %h len %0d", m_axi_awaddr, m_axi_awlen));

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen <= 8'd15 && f_in_page(
      m_axi_araddr, m_axi_arlen
  ) && m_axi_araddr[SIZE-1:0] == '0)
  else chk_fail($sformatf("%m: illegal read burst %h len %0d", m_axi_araddr, m_axi_arlen));

  a_attr :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awsize == 3'(SIZE) && m_axi_arsize == 3'(SIZE) && m_axi_awburst == 2'b01 &&
      m_axi_arburst == 2'b01 && m_axi_awcache == 4'b0011 && m_axi_arcache == 4'b0011 &&
      m_axi_awprot == 3'b000 && m_axi_arprot == 3'b000)
  else chk_fail($sformatf("%m: burst attribute not constant"));

  a_ids :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!qf_ar_valid || qf_ar_id < 4) && (!dh_ar_valid || (dh_ar_id >= 5 && dh_ar_id <= 10)) &&
      (!qc_aw_valid || qc_aw_id == 4) && (!ds_aw_valid || ds_aw_id >= 10))
  else chk_fail($sformatf("%m: requester ID outside its range"));

  a_qf_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qf_ar_valid && !qf_ar_ready |=> qf_ar_valid && $stable(
      {qf_ar_id, qf_ar_addr, qf_ar_len}
  ))
  else chk_fail($sformatf("%m: qf changed its AR before ready"));

  a_dh_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dh_ar_valid && !dh_ar_ready |=> dh_ar_valid && $stable(
      {dh_ar_id, dh_ar_addr, dh_ar_len}
  ))
  else chk_fail($sformatf("%m: dh changed its AR before ready"));

  a_qc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      qc_aw_valid && !qc_aw_ready |=> qc_aw_valid && $stable(
      {qc_aw_id, qc_aw_addr, qc_aw_len}
  ))
  else chk_fail($sformatf("%m: qc changed its AW before ready"));

  a_ds_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ds_aw_valid && !ds_aw_ready |=> ds_aw_valid && $stable(
      {ds_aw_id, ds_aw_addr, ds_aw_len}
  ))
  else chk_fail($sformatf("%m: ds changed its AW before ready"));

  a_route :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!qf_r_valid || qf_r_id < 4) && (!dh_r_valid || dh_r_id >= 4) &&
      (!qc_b_valid || qc_b_id == 4) && (!ds_b_valid || ds_b_id != 4))
  else chk_fail($sformatf("%m: response routed to the wrong requester"));

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ax_ar_gnt) && $onehot0(ax_aw_gnt))
  else chk_fail($sformatf("%m: arbiter grant not one-hot"));

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        m_axi_awvalid,
        m_axi_wvalid,
        m_axi_arvalid,
        m_axi_bready,
        m_axi_rready,
        qf_ar_ready,
        dh_ar_ready,
        qc_aw_ready,
        ds_aw_ready
      }
  ))
  else chk_fail($sformatf("%m: unknown AXI control"));

endmodule

bind bnf_axi_mst bnf_axi_mst_chk #(
    .AXI_DW (AXI_DW),
    .AXI_IDW(AXI_IDW),
    .AXI_AW (AXI_AW),
    .OUTST  (OUTST)
) u_bnf_axi_mst_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .qf_ar_valid  (qf_ar_valid),
    .qf_ar_ready  (qf_ar_ready),
    .qf_ar_id     (qf_ar_id),
    .qf_ar_addr   (qf_ar_addr),
    .qf_ar_len    (qf_ar_len),
    .qf_r_valid   (qf_r_valid),
    .qf_r_id      (qf_r_id),
    .dh_ar_valid  (dh_ar_valid),
    .dh_ar_ready  (dh_ar_ready),
    .dh_ar_id     (dh_ar_id),
    .dh_ar_addr   (dh_ar_addr),
    .dh_ar_len    (dh_ar_len),
    .dh_r_valid   (dh_r_valid),
    .dh_r_id      (dh_r_id),
    .qc_aw_valid  (qc_aw_valid),
    .qc_aw_ready  (qc_aw_ready),
    .qc_aw_id     (qc_aw_id),
    .qc_aw_addr   (qc_aw_addr),
    .qc_aw_len    (qc_aw_len),
    .qc_b_valid   (qc_b_valid),
    .qc_b_id      (qc_b_id),
    .ds_aw_valid  (ds_aw_valid),
    .ds_aw_ready  (ds_aw_ready),
    .ds_aw_id     (ds_aw_id),
    .ds_aw_addr   (ds_aw_addr),
    .ds_aw_len    (ds_aw_len),
    .ds_b_valid   (ds_b_valid),
    .ds_b_id      (ds_b_id),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .ax_ar_gnt    (ax_ar_gnt),
    .ax_aw_gnt    (ax_aw_gnt)
);
