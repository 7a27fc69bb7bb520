// bnf_xor_cpl_chk: the cross-die XOR parity fields of every completion entry, checked at
// bnf_top's AXI master port (Cross-die XOR parity, "Descriptor and completion fields" and
// "Rebuild read"; Interfaces, "Completion entry" and "Status codes").
//
// The rebuild engine's own ports are not fixed by its page, so this checker watches what the
// block shows outside: descriptor words 0 and 8 as they are fetched (R beats of IDs 0-3, the
// descriptor fetch, matched to their AR addresses per ID), and completion entries as they are
// written (W beats of AW ID 4, the completion writer, matched to their AW addresses in AW
// order; at 64 bits an entry's words 2-3 beat is kept until its words 0-1 beat). For each
// complete entry: no status outside the Interfaces page's codes (0Ch is internal); word 3
// [31:24] zero; REBUILT only with member index FFh, an empty failed mask and, when its
// descriptor was seen, for a read with XOR mode 3; STRIPE_INCOMPLETE only with index 00h and,
// when seen, for a parity program; an index other than 00h and FFh only with UNCORR or
// INVALID; FFh only with REBUILT, UNCORR, HOST_RD_ERR, HOST_WR_ERR, ABORTED or INVALID. When
// the entry's descriptor was seen (by command id; fetch errors, with id FFFFh, are not): a
// command other than a rebuild read has index 00h, a rebuild read FFh or an index below its
// list length (at most 00h for a length of 0), and an aborted rebuild read FFh. An entry whose
// descriptor was not seen gets the checks that need none; one whose words 2-3 were not seen
// (64 bits) gets none; both are counted in n_unchecked.
module bnf_xor_cpl_chk #(
    parameter int AXI_DW  = 128,
    parameter int AXI_IDW = 4,
    parameter int AXI_AW  = 48
) (
    input logic               clk,
    input logic               rst_n,
    // write address and data (completion entries)
    input logic [AXI_IDW-1:0] awid,
    input logic [ AXI_AW-1:0] awaddr,
    input logic [        7:0] awlen,
    input logic               awvalid,
    input logic               awready,
    input logic [ AXI_DW-1:0] wdata,
    input logic               wlast,
    input logic               wvalid,
    input logic               wready,
    // read address and data (descriptor fetch)
    input logic [AXI_IDW-1:0] arid,
    input logic [ AXI_AW-1:0] araddr,
    input logic [        7:0] arlen,
    input logic               arvalid,
    input logic               arready,
    input logic [AXI_IDW-1:0] rid,
    input logic [ AXI_DW-1:0] rdata,
    input logic [        1:0] rresp,
    input logic               rvalid,
    input logic               rready
);

  import bnf_chk_pkg::chk_fail;

  localparam int SB = AXI_DW / 8;
  localparam int ID_CPL = 4;  // the completion writer's write ID (AXI master page)
  localparam int ID_FETCH_MAX = 3;  // descriptor fetch: IDs 0-3, one per ring
  localparam logic [7:0] OPC_READ = 8'h01;
  localparam logic [7:0] OPC_PROGRAM = 8'h02;
  localparam logic [1:0] XM_PARITY = 2'd2;
  localparam logic [1:0] XM_REBUILD = 2'd3;
  localparam logic [7:0] S_INVALID = 8'h01;
  localparam logic [7:0] S_HOST_RD_ERR = 8'h03;
  localparam logic [7:0] S_HOST_WR_ERR = 8'h04;
  localparam logic [7:0] S_UNCORR = 8'h08;
  localparam logic [7:0] S_ABORTED = 8'h0A;
  localparam logic [7:0] S_STRIPE_INC = 8'h0D;
  localparam logic [7:0] S_REBUILT = 8'h0E;
  localparam logic [15:0] CID_NONE = 16'hFFFF;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;
  initial seen_reset = 1'b0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen_reset <= 1'b1;
  end

  // Descriptors seen, by command id: opcode and word 8's mode and count
  typedef struct {
    logic [7:0] opc;
    logic [1:0] xmode;
    logic [4:0] xcnt;
  } desc_t;
  desc_t desc_of[int];

  // Descriptor fetch: per ID the outstanding AR bursts (address, beats) and the beat position
  longint unsigned ar_addr_q[16][$];
  int ar_len_q[16][$];
  int r_beat[16];
  logic [15:0] cur_cid[16];  // word 0 of the descriptor being fetched on the ID
  logic [7:0] cur_opc[16];
  bit cur_ok[16];  // word 0 seen with an OKAY response

  // Completion writes: AW bursts of ID 4 in AW order (others as placeholders), W beats waiting
  typedef struct {
    int id;
    longint unsigned addr;
  } aw_t;
  aw_t aw_q[$];
  logic [AXI_DW-1:0] w_data_q[$];
  bit w_last_q[$];
  int w_beat;
  logic [63:0] upper_of[longint];  // 64-bit bus: words 2-3 of an entry, by entry address / 16

  int unsigned n_checked;
  int unsigned n_unchecked;

  // The checks of one whole entry (words w0 .. w3).
  function automatic void check_entry(logic [31:0] w0, logic [31:0] w1, logic [31:0] w2,
                                      logic [31:0] w3);
    logic  [15:0] cid;
    logic  [ 7:0] st;
    logic  [ 7:0] idx;
    logic  [ 7:0] mask;
    bit           known;
    desc_t        d;
    bit           is_rb;
    cid   = w0[15:0];
    st    = w0[23:16];
    idx   = w3[23:16];
    mask  = w2[31:24];
    known = cid != CID_NONE && desc_of.exists(int'(cid));
    if (known) d = desc_of[int'(cid)];
    is_rb = known && d.opc == OPC_READ && d.xmode == XM_REBUILD;
    n_checked++;
    if (!known) n_unchecked++;
    if (st == 8'h0C || st > S_REBUILT)
      chk_fail($sformatf("%m: cid %04h: status %02h is not a completion status", cid, st));
    if (w3[31:24] != 8'h00)
      chk_fail($sformatf("%m: cid %04h: completion word 3 [31:24] %02h, reserved", cid, w3[31:24]));
    if (st == S_REBUILT) begin
      if (idx != 8'hFF || mask != 8'h00)
        chk_fail($sformatf(
                 "%m: cid %04h: REBUILT with member index %02h and failed mask %02h", cid, idx, mask
                 ));
      if (known && !is_rb)
        chk_fail($sformatf("%m: cid %04h: REBUILT for opcode %02h XOR mode %0d", cid, d.opc, d.xmode
                 ));
    end
    if (st == S_STRIPE_INC) begin
      if (idx != 8'h00)
        chk_fail($sformatf("%m: cid %04h: STRIPE_INCOMPLETE with member index %02h", cid, idx));
      if (known && !(d.opc == OPC_PROGRAM && d.xmode == XM_PARITY))
        chk_fail($sformatf(
                 "%m: cid %04h: STRIPE_INCOMPLETE for opcode %02h XOR mode %0d", cid, d.opc, d.xmode
                 ));
    end
    if (idx != 8'h00 && idx != 8'hFF && !(st inside {S_UNCORR, S_INVALID}))
      chk_fail($sformatf("%m: cid %04h: member index %02h with status %02h", cid, idx, st));
    if (idx == 8'hFF &&
        !(st inside {S_REBUILT, S_UNCORR, S_HOST_RD_ERR, S_HOST_WR_ERR, S_ABORTED, S_INVALID}))
      chk_fail($sformatf("%m: cid %04h: member index FFh with status %02h", cid, st));
    if (known && !is_rb && idx != 8'h00)
      chk_fail($sformatf(
               "%m: cid %04h: member index %02h for opcode %02h XOR mode %0d (not a rebuild)",
               cid,
               idx,
               d.opc,
               d.xmode
               ));
    if (is_rb && idx != 8'hFF && int'(idx) >= ((d.xcnt == 0) ? 1 : int'(d.xcnt)))
      chk_fail(
          $sformatf(
          "%m: cid %04h: rebuild read member index %02h, its list has %0d entries", cid, idx, d.xcnt
          ));
    if (is_rb && st == S_ABORTED && idx != 8'hFF)
      chk_fail($sformatf("%m: cid %04h: aborted rebuild read with member index %02h", cid, idx));
  endfunction

  // One W beat of a completion burst at byte address a.
  function automatic void cpl_beat(longint unsigned a, logic [AXI_DW-1:0] data);
    logic [127:0] e;
    e = 128'(data);
    if (SB == 16) begin
      check_entry(e[31:0], e[63:32], e[95:64], e[127:96]);
    end else if ((a & 64'hF) == 64'h8) begin
      upper_of[longint'(a>>4)] = data[63:0];
    end else if (upper_of.exists(longint'(a >> 4))) begin
      logic [63:0] u;
      u = upper_of[longint'(a>>4)];
      upper_of.delete(longint'(a >> 4));
      check_entry(e[31:0], e[63:32], u[31:0], u[63:32]);
    end else begin
      n_unchecked++;
    end
  endfunction

  // One R beat of a descriptor fetch at byte address a (words 0 and 8 of a 64-byte descriptor).
  function automatic void fetch_beat(int id, longint unsigned a, logic [AXI_DW-1:0] data,
                                     logic [1:0] resp);
    int off;
    off = int'(a & 64'h3F);
    if (off == 0) begin
      cur_cid[id] = data[31:16];
      cur_opc[id] = data[7:0];
      cur_ok[id]  = resp == 2'b00;
      if (resp != 2'b00) return;
    end
    if (off == 32) begin
      desc_t d;
      if (!cur_ok[id] || resp != 2'b00) begin
        cur_ok[id] = 1'b0;
        return;
      end
      d.opc = cur_opc[id];
      d.xmode = data[1:0];
      d.xcnt = data[12:8];
      desc_of[int'(cur_cid[id])] = d;
      cur_ok[id] = 1'b0;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_q.delete();
      w_data_q.delete();
      w_last_q.delete();
      w_beat = 0;
      upper_of.delete();
      for (int i = 0; i < 16; i++) begin
        ar_addr_q[i].delete();
        ar_len_q[i].delete();
        r_beat[i] = 0;
        cur_ok[i] = 1'b0;
      end
    end else if (seen_reset) begin
      if (awvalid === 1'b1 && awready === 1'b1) begin
        aw_t e;
        e.id   = int'(awid);
        e.addr = longint'(awaddr);
        aw_q.push_back(e);
      end
      if (wvalid === 1'b1 && wready === 1'b1) begin
        w_data_q.push_back(wdata);
        w_last_q.push_back(wlast === 1'b1);
      end
      // W beats belong to the AW bursts in AW order (W may lead its AW)
      while (aw_q.size() != 0 && w_data_q.size() != 0) begin
        logic [AXI_DW-1:0] wd;
        bit wl;
        wd = w_data_q.pop_front();
        wl = w_last_q.pop_front();
        if (aw_q[0].id == ID_CPL) cpl_beat(aw_q[0].addr + longint'(SB * w_beat), wd);
        if (wl) begin
          void'(aw_q.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end
      if (arvalid === 1'b1 && arready === 1'b1 && int'(arid) <= ID_FETCH_MAX) begin
        ar_addr_q[arid].push_back(longint'(araddr));
        ar_len_q[arid].push_back(int'(arlen) + 1);
      end
      if (rvalid === 1'b1 && rready === 1'b1 && int'(rid) <= ID_FETCH_MAX &&
          ar_len_q[rid].size() != 0) begin
        fetch_beat(int'(rid), ar_addr_q[rid][0] + longint'(SB * r_beat[rid]), rdata, rresp);
        if (r_beat[rid] + 1 == ar_len_q[rid][0]) begin
          void'(ar_addr_q[rid].pop_front());
          void'(ar_len_q[rid].pop_front());
          r_beat[rid] = 0;
        end else begin
          r_beat[rid] = r_beat[rid] + 1;
        end
      end
    end
  end

  // What was checked, so that a run shows the checker saw the completion entries.
  final
    $display(
        "bnf_xor_cpl_chk: %0d completion entries checked, %0d %s",
        n_checked,
        n_unchecked,
        "of them or halves without their descriptor or words 2-3 seen"
    );

endmodule

bind bnf_top bnf_xor_cpl_chk #(
    .AXI_DW (AXI_DW),
    .AXI_IDW(AXI_IDW),
    .AXI_AW (AXI_AW)
) u_bnf_xor_cpl_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .wdata  (m_axi_wdata),
    .wlast  (m_axi_wlast),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready)
);
