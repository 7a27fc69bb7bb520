// bnf_chseq_ret: return routing of the channel sequencer.
//
// Function: the generator pushes a route entry for every micro-op that returns something
//   (specification: "Channel sequencer", "Return routing"): a SYNC or a data-out to the
//   sequencer into the read-return route FIFO ({sync, data segment, engine, count - 1}), every
//   data-in codeword into the CRC route FIFO ({engine}). The PHY adapter's returns come back in
//   micro-op order, so each SYNC, status byte and CRC verdict belongs to the head entry; it is
//   turned into a per-engine event pulse and pops (or counts down) the entry.
// Handshakes: rt_push / rc_push are writes that the generator makes only with rt_ready /
//   rc_ready high; the returns are pulses that the checker proves always find their entry.
// Latency: a return to its engine's event pulse: combinational (FIFO head compare).
// Timing: an EW-bit compare of the registered FIFO head per engine.
`include "bnf_assert.vh"

module bnf_chseq_ret #(
    parameter integer NENG = 8
) (
    // clock and reset
    input  wire                    clk,
    input  wire                    rst_n,
    // route entries from the generator
    input  wire                    rt_push,
    input  wire                    rt_sync,
    input  wire                    rt_data,
    input  wire [             1:0] rt_cnt_m1,
    input  wire [$clog2(NENG)-1:0] rt_eng,
    output wire                    rt_ready,
    input  wire                    rc_push,
    output wire                    rc_ready,
    // PHY adapter returns
    input  wire                    ph_st_valid,
    input  wire                    ph_sync_valid,
    input  wire [$clog2(NENG)-2:0] ph_sync_ce,
    input  wire                    ph_crc_valid,
    // per-engine events
    output wire [        NENG-1:0] e_ev_sync,
    output wire [        NENG-1:0] e_ev_st,
    output wire [        NENG-1:0] e_ev_st_last,
    output wire [        NENG-1:0] e_ev_crc,
    // the closing SYNC of a data segment returned (frees the bus for the next data segment)
    output wire                    data_sync_ret
);

  localparam integer EW = $clog2(NENG);
  localparam integer CE_W = EW - 1;  // two engines per die
  localparam integer RT_W = 2 + EW + 2;  // read-return route entry: sync, data, engine, count - 1
  localparam integer RT_DEPTH = 8;
  localparam integer RC_DEPTH = 8;

  `BNF_ELAB_CHECK(g_chk_neng, NENG >= 4 && (1 << EW) == NENG && CE_W >= 1)

  wire rt_rd_valid;
  wire [RT_W-1:0] rt_rd_data;
  wire rt_pop;
  wire [$clog2(RT_DEPTH):0] rt_count;
  wire rt_head_sync;
  wire rt_head_data;
  wire [EW-1:0] rt_head_eng;
  wire [1:0] rt_head_cnt;
  reg [1:0] rt_st_cnt_q;
  wire rt_st_last;
  wire rc_rd_valid;
  wire [EW-1:0] rc_rd_data;
  wire [$clog2(RC_DEPTH):0] rc_count;

  // FIFO counts and valids are not needed: the route FIFOs are never read empty, which the
  // checker asserts; the head's sync flag and ph_sync_ce (the die of a SYNC) are checked there.
  wire unused_ok = &{1'b0, rt_rd_valid, rt_count, rt_head_sync, ph_sync_ce, rc_count, rc_rd_valid};

  bnf_fifo_sync #(
      .WIDTH(RT_W),
      .DEPTH(RT_DEPTH)
  ) u_rt_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rt_push),
      .wr_ready(rt_ready),
      .wr_data ({rt_sync, rt_data, rt_eng, rt_cnt_m1}),
      .rd_valid(rt_rd_valid),
      .rd_ready(rt_pop),
      .rd_data (rt_rd_data),
      .count   (rt_count)
  );

  assign {rt_head_sync, rt_head_data, rt_head_eng, rt_head_cnt} = rt_rd_data;
  assign rt_st_last = (rt_st_cnt_q == rt_head_cnt);
  assign rt_pop = ph_sync_valid || (ph_st_valid && rt_st_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rt_st_cnt_q <= 2'd0;
    end else if (ph_st_valid) begin
      rt_st_cnt_q <= rt_st_last ? 2'd0 : rt_st_cnt_q + 2'd1;
    end
  end

  bnf_fifo_sync #(
      .WIDTH(EW),
      .DEPTH(RC_DEPTH)
  ) u_rc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(rc_push),
      .wr_ready(rc_ready),
      .wr_data (rt_eng),
      .rd_valid(rc_rd_valid),
      .rd_ready(ph_crc_valid),
      .rd_data (rc_rd_data),
      .count   (rc_count)
  );

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_ret
      assign e_ev_sync[ge]    = ph_sync_valid && (rt_head_eng == ge);
      assign e_ev_st[ge]      = ph_st_valid && (rt_head_eng == ge);
      assign e_ev_st_last[ge] = rt_st_last;
      assign e_ev_crc[ge]     = ph_crc_valid && (rc_rd_data == ge);
    end
  endgenerate

  assign data_sync_ret = ph_sync_valid && rt_head_data;

endmodule
