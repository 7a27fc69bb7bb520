// bnf_qm_fetch: submission-ring descriptor fetch into the prefetch buffer.
//
// Function: four rings (base, size, tail level, fetch pointer, head). Up to PREFETCH descriptors
//   per ring are prefetched through the qf read requester (ID = ring number) in bursts of up to
//   16 beats that never cross 4 KiB and end at the ring wrap; the prefetch space of a burst is
//   reserved when it is issued, so qf_r_ready is always 1. Rings are served by weighted round
//   robin (sq_weight descriptors per round, ring 0 first). Each arriving descriptor's first
//   256 bits go to the prefetch RAM (bnf_ram_2p); of words 8-15, word 8's bits [16:0] (XOR
//   and sweep fields), a flag for a nonzero list address (words 10-11), the list address bits
//   [AXI_AW-1:8] and a flag for a misaligned or too wide one are kept in flops per entry
//   (pf_x_*), the rest is only checked for zero; a flag per entry for a program opcode in
//   word 0 (pf_prog, for the intake's staging window) is kept in flops as well; a SLVERR/DECERR
//   beat marks the descriptor as a fetch error. The head (SQ_HEAD) advances when a descriptor
//   has arrived. The intake reads a ring's oldest descriptor beat by beat through
//   pf_rd_* (data one cycle later) and releases it with pf_pop.
// Pipeline: stage 1 registers per ring the burst limit from the tail, the wrap and the free
//   prefetch space, and the descriptor address base + 64 * fetch pointer; stage 2 applies the
//   4 KiB limit, arbitrates and registers the AR. A ring just issued waits one cycle for its
//   stage-1 values to catch up with the new fetch pointer.
// Handshakes: qf AR valid/ready from a register; R beats are taken every cycle.
`include "bnf_assert.vh"

module bnf_qm_fetch #(
    parameter integer PREFETCH = 8,
    parameter integer AXI_DW   = 128,
    parameter integer AXI_AW   = 48,
    parameter integer AXI_IDW  = 4
) (
    // clock and reset
    input  wire                          clk,
    input  wire                          rst_n,
    // configuration (ring r in [r*W +: W])
    input  wire                          cfg_enable,
    input  wire [              4*64-1:0] cfg_sq_base,
    input  wire [              4*16-1:0] cfg_sq_size,
    input  wire [              4*16-1:0] cfg_sq_tail,
    input  wire [               4*8-1:0] cfg_sq_weight,
    output wire [              4*16-1:0] sts_sq_head,
    // qf read requester
    output reg                           qf_ar_valid,
    input  wire                          qf_ar_ready,
    output reg  [           AXI_IDW-1:0] qf_ar_id,
    output reg  [            AXI_AW-1:0] qf_ar_addr,
    output reg  [                   7:0] qf_ar_len,
    input  wire                          qf_r_valid,
    output wire                          qf_r_ready,
    // Ring IDs are 0-3; SLVERR and DECERR both have resp[1] set; beats are counted per
    // descriptor, and rlast is checked against the count by the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           AXI_IDW-1:0] qf_r_id,
    input  wire [            AXI_DW-1:0] qf_r_data,
    input  wire [                   1:0] qf_r_resp,
    input  wire                          qf_r_last,
    /* verilator lint_on UNUSEDSIGNAL */
    // prefetch buffer to the intake
    output wire [                   3:0] pf_avail,
    output wire [                   3:0] pf_err,
    output wire [                   3:0] pf_rsv,
    output wire [              4*17-1:0] pf_x_w8,
    output wire [                   3:0] pf_x_lnz,
    output wire [      4*(AXI_AW-8)-1:0] pf_x_la,
    output wire [                   3:0] pf_x_lbad,
    output wire [                   3:0] pf_prog,
    output wire [              4*16-1:0] pf_slot,
    input  wire                          pf_rd_en,
    input  wire [                   1:0] pf_rd_ring,
    input  wire [$clog2(256/AXI_DW)-1:0] pf_rd_beat,
    output wire [            AXI_DW-1:0] pf_rd_data,
    input  wire                          pf_pop,
    input  wire [                   1:0] pf_pop_ring
);

  `include "bnf_defs.vh"

  localparam integer NR = 4;
  localparam integer DESC_BEATS = 512 / AXI_DW;
  localparam integer DB_W = $clog2(DESC_BEATS);
  localparam integer USED_BEATS = 256 / AXI_DW;
  localparam integer UB_W = $clog2(USED_BEATS);
  localparam integer MAX_BD = 16 / DESC_BEATS;
  localparam integer PF_W = $clog2(PREFETCH);
  localparam integer PC_W = $clog2(PREFETCH + 1);
  localparam integer RAM_DEPTH = NR * PREFETCH * USED_BEATS;
  localparam integer RAM_AW = $clog2(RAM_DEPTH);
  localparam [2:0] MAX_BD3 = MAX_BD[2:0];
  localparam [15:0] ONE16 = 16'd1;
  localparam [PC_W-1:0] PC_ONE = 1;
  localparam [PF_W-1:0] PF_ONE = 1;
  localparam integer DB_LAST_I = DESC_BEATS - 1;
  localparam [DB_W-1:0] DB_LAST = DB_LAST_I[DB_W-1:0];
  localparam [DB_W-1:0] UB_LIMIT = USED_BEATS[DB_W-1:0];
  // The beat holding word 8 (words 8-11 at 128 bits, 8-9 at 64 bits) and the one holding
  // word 10 at 64 bits.
  localparam [DB_W-1:0] W8_BEAT = UB_LIMIT;
  localparam [DB_W-1:0] LA_BEAT = (AXI_DW == 64) ? UB_LIMIT + 1 : UB_LIMIT;
  localparam [PC_W-1:0] PF_FULL = PREFETCH[PC_W-1:0];
  localparam [6:0] PAGE_DESCS = 7'd64;  // descriptors per 4 KiB

  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_pf, PREFETCH >= 2 && PREFETCH <= 16 && (1 << PF_W) == PREFETCH)
  `BNF_ELAB_CHECK(g_chk_aw, AXI_AW >= 13 && AXI_AW <= 64)

  // Clamp a count to the largest burst in descriptors.
  function automatic [2:0] f_clamp16(input [15:0] v);
    begin
      f_clamp16 = (v > {13'd0, MAX_BD3}) ? MAX_BD3 : v[2:0];
    end
  endfunction

  function automatic [2:0] f_min3(input [2:0] a, input [2:0] b);
    begin
      f_min3 = (a < b) ? a : b;
    end
  endfunction

  // Ring-slot increment modulo the ring size.
  function automatic [15:0] f_inc_mod(input [15:0] v, input [15:0] size);
    begin
      f_inc_mod = (v + ONE16 == size) ? 16'd0 : v + ONE16;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Ring state
  // ---------------------------------------------------------------------------------------------
  reg [                 NR*16-1:0] fe_fp_q;
  reg [                 NR*16-1:0] fe_head_q;
  reg [                 NR*16-1:0] fe_cons_q;
  reg [               NR*PC_W-1:0] fe_res_q;
  reg [               NR*PC_W-1:0] fe_hold_q;
  reg [               NR*PF_W-1:0] fe_aptr_q;
  reg [               NR*PF_W-1:0] fe_rptr_q;
  reg [               NR*DB_W-1:0] fe_abeat_q;
  reg [           NR*PREFETCH-1:0] fe_err_q;
  reg [           NR*PREFETCH-1:0] fe_rsv_q;
  // Word 8 [16:0] and "list address nonzero" per entry (the Cross-die XOR parity page).
  reg [        NR*PREFETCH*17-1:0] fe_xw8_q;
  reg [           NR*PREFETCH-1:0] fe_xlnz_q;
  // Rebuild member-list address [AXI_AW-1:8] and "not 256-byte aligned or wider than AXI_AW".
  reg [NR*PREFETCH*(AXI_AW-8)-1:0] fe_xla_q;
  reg [           NR*PREFETCH-1:0] fe_xlbad_q;
  // Word 0's opcode is a page program.
  reg [           NR*PREFETCH-1:0] fe_prog_q;
  reg [                    NR-1:0] fe_stale_q;

  // Stage 1, per ring
  reg [                    NR-1:0] fe_s1_ok_q;
  reg [                  NR*3-1:0] fe_s1_n_q;
  reg [             NR*AXI_AW-1:0] fe_s1_addr_q;


  always @(posedge clk) begin : p_loop1
    integer r;
    for (r = 0; r < NR; r = r + 1) begin
      fe_s1_addr_q[r*AXI_AW+:AXI_AW] <= {cfg_sq_base[r*64+6+:AXI_AW-6], 6'd0} +
          {{(AXI_AW - 22) {1'b0}}, fe_fp_q[r*16+:16], 6'd0};
    end
  end

  reg [  NR-1:0] fe_s1_ok_nxt;
  reg [NR*3-1:0] fe_s1_n_nxt;
  reg [    15:0] fe_s1_size;
  reg [    15:0] fe_s1_tail;
  reg [    15:0] fe_s1_fp;
  reg [    15:0] fe_s1_availw;
  reg [PC_W-1:0] fe_s1_room;

  always @* begin : p_loop2
    integer r;
    for (r = 0; r < NR; r = r + 1) begin
      fe_s1_size = cfg_sq_size[r*16+:16];
      fe_s1_tail = cfg_sq_tail[r*16+:16];
      fe_s1_fp = fe_fp_q[r*16+:16];
      // Descriptors before the tail or, when the tail has wrapped, before the ring end.
      fe_s1_availw = (fe_s1_tail >= fe_s1_fp) ? fe_s1_tail - fe_s1_fp : fe_s1_size - fe_s1_fp;
      fe_s1_room = PF_FULL - fe_res_q[r*PC_W+:PC_W];
      fe_s1_ok_nxt[r] = cfg_enable && (fe_s1_size >= 16'd2) && (fe_s1_tail < fe_s1_size) &&
          (fe_s1_fp < fe_s1_size);
      fe_s1_n_nxt[r*3+:3] =
          f_min3(f_clamp16(fe_s1_availw), f_clamp16({{(16 - PC_W) {1'b0}}, fe_s1_room}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_s1_ok_q <= {NR{1'b0}};
      fe_s1_n_q  <= {(NR * 3) {1'b0}};
    end else begin
      fe_s1_ok_q <= fe_s1_ok_nxt;
      fe_s1_n_q  <= fe_s1_n_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: weighted round robin, 4 KiB limit, AR register
  // ---------------------------------------------------------------------------------------------
  wire [    NR-1:0] fe_req;
  wire [    NR-1:0] fe_gnt;
  wire [       1:0] fe_gnt_idx;
  wire              fe_issue;
  wire [AXI_AW-1:0] fe_g_addr;
  wire [       2:0] fe_g_n1;
  wire [       6:0] fe_g_page;
  wire [       2:0] fe_g_n;
  wire [       7:0] fe_g_len;

  genvar g;
  generate
    for (g = 0; g < NR; g = g + 1) begin : g_req
      assign fe_req[g] = fe_s1_ok_q[g] && (fe_s1_n_q[g*3+:3] != 3'd0) && !fe_stale_q[g] &&
          !qf_ar_valid;
    end
  endgenerate

  bnf_qm_wrr #(
      .N(NR)
  ) u_wrr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (fe_req),
      .weight (cfg_sq_weight),
      .gnt    (fe_gnt),
      .gnt_idx(fe_gnt_idx),
      .take   (fe_issue),
      .take_n ({5'd0, fe_g_n})
  );

  assign fe_issue  = |fe_gnt;
  assign fe_g_addr = fe_s1_addr_q[fe_gnt_idx*AXI_AW+:AXI_AW];
  assign fe_g_n1   = fe_s1_n_q[fe_gnt_idx*3+:3];
  // Descriptors left before the next 4 KiB boundary: 64 - address[11:6], 1 to 64.
  assign fe_g_page = PAGE_DESCS - {1'b0, fe_g_addr[11:6]};
  assign fe_g_n    = f_min3(fe_g_n1, (fe_g_page > {4'd0, MAX_BD3}) ? MAX_BD3 : fe_g_page[2:0]);
  assign fe_g_len  = ({5'd0, fe_g_n} << DB_W) - 8'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qf_ar_valid <= 1'b0;
    end else if (fe_issue) begin
      qf_ar_valid <= 1'b1;
    end else if (qf_ar_ready) begin
      qf_ar_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fe_issue) begin
      qf_ar_id   <= {{(AXI_IDW - 2) {1'b0}}, fe_gnt_idx};
      qf_ar_addr <= fe_g_addr;
      qf_ar_len  <= fe_g_len;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // R beats: registered, then written to the prefetch RAM
  // ---------------------------------------------------------------------------------------------
  reg               fe_r1_vld_q;
  reg  [       1:0] fe_r1_ring_q;
  reg  [AXI_DW-1:0] fe_r1_data_q;
  reg               fe_r1_err_q;
  wire [  DB_W-1:0] fe_r1_beat;
  wire [  PF_W-1:0] fe_r1_entry;
  wire              fe_r1_used;
  wire              fe_r1_nz;
  wire              fe_r1_done;
  wire              fe_ram_we;
  wire [RAM_AW-1:0] fe_ram_waddr;
  wire [RAM_AW-1:0] fe_ram_raddr;

  assign qf_r_ready = 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_r1_vld_q <= 1'b0;
    end else begin
      fe_r1_vld_q <= qf_r_valid;
    end
  end

  always @(posedge clk) begin
    if (qf_r_valid) begin
      fe_r1_ring_q <= qf_r_id[1:0];
      fe_r1_data_q <= qf_r_data;
      fe_r1_err_q  <= qf_r_resp[1];
    end
  end

  assign fe_r1_beat   = fe_abeat_q[fe_r1_ring_q*DB_W+:DB_W];
  assign fe_r1_entry  = fe_aptr_q[fe_r1_ring_q*PF_W+:PF_W];
  assign fe_r1_used   = (fe_r1_beat < UB_LIMIT);
  assign fe_r1_nz     = |fe_r1_data_q;
  assign fe_r1_done   = fe_r1_vld_q && (fe_r1_beat == DB_LAST);
  assign fe_ram_we    = fe_r1_vld_q && fe_r1_used;
  assign fe_ram_waddr = {fe_r1_ring_q, fe_r1_entry, fe_r1_beat[UB_W-1:0]};
  assign fe_ram_raddr = {pf_rd_ring, fe_rptr_q[pf_rd_ring*PF_W+:PF_W], pf_rd_beat};

  // An entry is read only after all its beats arrived and written only after it was popped
  // and reserved again, so the two ports never meet on one address.
  bnf_ram_2p #(
      .WIDTH(AXI_DW),
      .DEPTH(RAM_DEPTH)
  ) u_pf_ram (
      .clk    (clk),
      .wr_en  (fe_ram_we),
      .wr_addr(fe_ram_waddr),
      .wr_data(fe_r1_data_q),
      .rd_en  (pf_rd_en),
      .rd_addr(fe_ram_raddr),
      .rd_data(pf_rd_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Ring pointers and counters
  // ---------------------------------------------------------------------------------------------
  reg [NR*PC_W-1:0] fe_res_nxt;
  reg [NR*PC_W-1:0] fe_hold_nxt;
  reg [NR*PF_W-1:0] fe_aptr_nxt;
  reg [NR*PF_W-1:0] fe_rptr_nxt;
  reg [NR*DB_W-1:0] fe_abeat_nxt;
  reg [     NR-1:0] fe_arr;
  reg [     NR-1:0] fe_pop;

  always @* begin : p_loop3
    integer r;
    for (r = 0; r < NR; r = r + 1) begin
      fe_arr[r] = fe_r1_done && (fe_r1_ring_q == r[1:0]);
      fe_pop[r] = pf_pop && (pf_pop_ring == r[1:0]);
    end
  end

  // Prefetch entries: reserved (+ burst at issue, - 1 at pop) and arrived (+ 1 at arrival,
  // - 1 at pop); arrival and read pointers (bursts arrive in reservation order per ring, so
  // the arrival pointer follows the reservations); the beat within the arriving descriptor.
  always @* begin : p_loop4
    integer r;
    fe_res_nxt   = fe_res_q;
    fe_hold_nxt  = fe_hold_q;
    fe_aptr_nxt  = fe_aptr_q;
    fe_rptr_nxt  = fe_rptr_q;
    fe_abeat_nxt = fe_abeat_q;
    for (r = 0; r < NR; r = r + 1) begin
      if (fe_gnt[r]) begin
        fe_res_nxt[r*PC_W+:PC_W] = fe_res_nxt[r*PC_W+:PC_W] + {{(PC_W - 3) {1'b0}}, fe_g_n};
      end
      if (fe_pop[r]) begin
        fe_res_nxt[r*PC_W+:PC_W]  = fe_res_nxt[r*PC_W+:PC_W] - PC_ONE;
        fe_hold_nxt[r*PC_W+:PC_W] = fe_hold_nxt[r*PC_W+:PC_W] - PC_ONE;
        fe_rptr_nxt[r*PF_W+:PF_W] = fe_rptr_q[r*PF_W+:PF_W] + PF_ONE;
      end
      if (fe_arr[r]) begin
        fe_hold_nxt[r*PC_W+:PC_W] = fe_hold_nxt[r*PC_W+:PC_W] + PC_ONE;
        fe_aptr_nxt[r*PF_W+:PF_W] = fe_aptr_q[r*PF_W+:PF_W] + PF_ONE;
      end
      if (fe_r1_vld_q && fe_r1_ring_q == r[1:0]) begin
        fe_abeat_nxt[r*DB_W+:DB_W] = fe_r1_beat + {{(DB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Ring slots: fetch pointer, head and consumer slot; a disabled ring (size 0) restarts at 0.
  reg [NR*16-1:0] fe_fp_nxt;
  reg [NR*16-1:0] fe_head_nxt;
  reg [NR*16-1:0] fe_cons_nxt;
  reg [     15:0] fe_size_r;
  reg [     15:0] fe_fp_sum;

  always @* begin : p_loop5
    integer r;
    fe_fp_nxt   = fe_fp_q;
    fe_head_nxt = fe_head_q;
    fe_cons_nxt = fe_cons_q;
    for (r = 0; r < NR; r = r + 1) begin
      fe_size_r = cfg_sq_size[r*16+:16];
      fe_fp_sum = fe_fp_q[r*16+:16] + {13'd0, fe_g_n};
      if (fe_size_r == 16'd0) begin
        fe_fp_nxt[r*16+:16]   = 16'd0;
        fe_head_nxt[r*16+:16] = 16'd0;
        fe_cons_nxt[r*16+:16] = 16'd0;
      end else begin
        // A burst never passes the ring end, so the sum is at most the size.
        if (fe_gnt[r]) begin
          fe_fp_nxt[r*16+:16] = (fe_fp_sum == fe_size_r) ? 16'd0 : fe_fp_sum;
        end
        if (fe_arr[r]) begin
          fe_head_nxt[r*16+:16] = f_inc_mod(fe_head_q[r*16+:16], fe_size_r);
        end
        if (fe_pop[r]) begin
          fe_cons_nxt[r*16+:16] = f_inc_mod(fe_cons_q[r*16+:16], fe_size_r);
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_fp_q    <= {(NR * 16) {1'b0}};
      fe_head_q  <= {(NR * 16) {1'b0}};
      fe_cons_q  <= {(NR * 16) {1'b0}};
      fe_res_q   <= {(NR * PC_W) {1'b0}};
      fe_hold_q  <= {(NR * PC_W) {1'b0}};
      fe_aptr_q  <= {(NR * PF_W) {1'b0}};
      fe_rptr_q  <= {(NR * PF_W) {1'b0}};
      fe_abeat_q <= {(NR * DB_W) {1'b0}};
      fe_stale_q <= {NR{1'b0}};
    end else begin
      fe_fp_q    <= fe_fp_nxt;
      fe_head_q  <= fe_head_nxt;
      fe_cons_q  <= fe_cons_nxt;
      fe_res_q   <= fe_res_nxt;
      fe_hold_q  <= fe_hold_nxt;
      fe_aptr_q  <= fe_aptr_nxt;
      fe_rptr_q  <= fe_rptr_nxt;
      fe_abeat_q <= fe_abeat_nxt;
      // A ring just issued sits out one cycle while its stage-1 values catch up.
      fe_stale_q <= fe_gnt;
    end
  end

  // Words 8-15 of a beat: the reserved bits (word 8 [31:17], word 9, words 12-15), word 8's
  // fields and the list address (words 10-11).
  wire [127:0] fe_r1_d128;
  wire         fe_r1_rsv_nz;
  wire         fe_r1_la_nz;
  assign fe_r1_d128 = {{(128 - AXI_DW) {1'b0}}, fe_r1_data_q};
  assign fe_r1_rsv_nz = (fe_r1_beat == W8_BEAT) ? ((fe_r1_d128[31:17] != 15'd0) ||
      (fe_r1_d128[63:32] != 32'd0)) : ((fe_r1_beat == LA_BEAT) ? 1'b0 : fe_r1_nz);
  assign fe_r1_la_nz = (AXI_DW == 64) ? (fe_r1_d128[63:0] != 64'd0) : (fe_r1_d128[127:64] != 64'd0);
  wire [63:0] fe_r1_la;
  assign fe_r1_la = (AXI_DW == 64) ? fe_r1_d128[63:0] : fe_r1_d128[127:64];

  always @(posedge clk) begin
    if (fe_r1_vld_q && (fe_r1_beat == LA_BEAT)) begin
      fe_xla_q[{fe_r1_ring_q, fe_r1_entry}*(AXI_AW-8)+:(AXI_AW-8)] <= fe_r1_la[AXI_AW-1:8];
      fe_xlbad_q[{
        fe_r1_ring_q, fe_r1_entry
      }] <= (fe_r1_la[7:0] != 8'd0) || ((fe_r1_la >> AXI_AW) != 64'd0);
    end
  end

  always @(posedge clk) begin
    if (fe_r1_vld_q && (fe_r1_beat == W8_BEAT)) begin
      fe_xw8_q[{fe_r1_ring_q, fe_r1_entry}*17+:17] <= fe_r1_d128[16:0];
    end
  end

  // Per-entry flags: fetch error (any beat with SLVERR or DECERR), nonzero reserved words, a
  // nonzero list address and a program opcode.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_err_q  <= {(NR * PREFETCH) {1'b0}};
      fe_rsv_q  <= {(NR * PREFETCH) {1'b0}};
      fe_xlnz_q <= {(NR * PREFETCH) {1'b0}};
      fe_prog_q <= {(NR * PREFETCH) {1'b0}};
    end else if (fe_r1_vld_q) begin
      if (fe_r1_beat == LA_BEAT) begin
        fe_xlnz_q[{fe_r1_ring_q, fe_r1_entry}] <= fe_r1_la_nz;
      end
      if (fe_r1_beat == {DB_W{1'b0}}) begin
        fe_err_q[{fe_r1_ring_q, fe_r1_entry}]  <= fe_r1_err_q;
        fe_rsv_q[{fe_r1_ring_q, fe_r1_entry}]  <= 1'b0;
        fe_prog_q[{fe_r1_ring_q, fe_r1_entry}] <= (fe_r1_data_q[DESC_OPC_LSB+:8] == DOP_PROGRAM);
      end else begin
        fe_err_q[{
          fe_r1_ring_q, fe_r1_entry
        }] <= fe_err_q[{fe_r1_ring_q, fe_r1_entry}] || fe_r1_err_q;
        fe_rsv_q[{
          fe_r1_ring_q, fe_r1_entry
        }] <= fe_rsv_q[{fe_r1_ring_q, fe_r1_entry}] || (!fe_r1_used && fe_r1_rsv_nz);
      end
    end
  end

  generate
    for (g = 0; g < NR; g = g + 1) begin : g_out
      assign pf_avail[g] = (fe_hold_q[g*PC_W+:PC_W] != {PC_W{1'b0}});
      assign pf_err[g] = fe_err_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}];
      assign pf_rsv[g] = fe_rsv_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}];
      assign pf_x_w8[g*17+:17] = fe_xw8_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}*17+:17];
      assign pf_x_lnz[g] = fe_xlnz_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}];
      assign pf_x_la[g*(AXI_AW-8)+:(AXI_AW-8)] =
          fe_xla_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}*(AXI_AW-8)+:(AXI_AW-8)];
      assign pf_x_lbad[g] = fe_xlbad_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}];
      assign pf_prog[g] = fe_prog_q[{g[1:0], fe_rptr_q[g*PF_W+:PF_W]}];
    end
  endgenerate

  assign pf_slot     = fe_cons_q;
  assign sts_sq_head = fe_head_q;

endmodule
