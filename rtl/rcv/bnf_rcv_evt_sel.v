// bnf_rcv_evt_sel: stage A of the recovery controller's event pipeline.
//
// Function: selects one event per cycle, fixed priority: dispatcher drops, ds_done, ms_res,
//   bc_res, bf_res (round robin over decoders), sd_rd_drop, ph_cw (round robin over channels), and
//   presents its payload (AND-OR multiplexers over the one-hot grants). A source whose context
//   (or, for an arrival, whose slot) is the event's in stage B (b_*) is held one cycle: stage C
//   writes that context the next cycle. A ph_cw is also held until the cycle after its payload
//   appeared, for the registered check that its slot's context is not live (ph_cw_slot_live).
// Handshakes: each source's ready is its selection (it depends on its valid).
// Latency: combinational from the sources to a_*; the caller registers the event (stage B).
`include "bnf_assert.vh"
module bnf_rcv_evt_sel #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer NUM_BF      = 2,
    parameter integer BUF_SLOTS   = 128
) (
    // clock and reset
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    // codeword arrivals from the PHY adapters
    input  wire [                                              NUM_CH-1:0] ph_cw_valid,
    output wire [                                              NUM_CH-1:0] ph_cw_ready,
    input  wire [                             NUM_CH*$clog2(NUM_TAGS)-1:0] ph_cw_tag,
    input  wire [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_slot,
    input  wire [                                            NUM_CH*3-1:0] ph_cw_cw,
    input  wire [                                            NUM_CH*2-1:0] ph_cw_code,
    input  wire [                            NUM_CH*$clog2(BUF_SLOTS)-1:0] ph_cw_rctx,
    input  wire [                                              NUM_CH-1:0] ph_cw_rctx_vld,
    input  wire [                                           NUM_CH*20-1:0] ph_cw_row,
    input  wire [NUM_CH*((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] ph_cw_ce,
    input  wire [                                              NUM_CH-1:0] ph_cw_slot_live,
    // bit-flip results
    input  wire [                                              NUM_BF-1:0] bf_res_valid,
    output wire [                                              NUM_BF-1:0] bf_res_ready,
    input  wire [                            NUM_BF*$clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input  wire [                                              NUM_BF-1:0] bf_res_ok,
    input  wire [                                              NUM_BF-1:0] bf_res_abort,
    input  wire [                                            NUM_BF*6-1:0] bf_res_iter,
    input  wire [                                           NUM_BF*16-1:0] bf_res_flips,
    input  wire [                                              NUM_BF-1:0] bf_res_bch,
    // min-sum result
    input  wire                                                            ms_res_valid,
    output wire                                                            ms_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    input  wire                                                            ms_res_ok,
    input  wire                                                            ms_res_abort,
    input  wire [                                                     5:0] ms_res_iter,
    input  wire                                                            ms_res_bch,
    // BCH correction engine result (ms: the job came from the min-sum decoder)
    input  wire                                                            bc_res_valid,
    output wire                                                            bc_res_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] bc_res_ctx,
    input  wire                                                            bc_res_ok,
    input  wire                                                            bc_res_ms,
    // DMA sector written
    input  wire                                                            ds_done_valid,
    output wire                                                            ds_done_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] ds_done_ctx,
    input  wire [                                                     7:0] ds_done_status,
    // re-read removed by the scheduler
    input  wire                                                            sd_rd_drop_valid,
    output wire                                                            sd_rd_drop_ready,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] sd_rd_drop_ctx,
    input  wire [                                                     7:0] sd_rd_drop_status,
    // aborted contexts popped by the dispatchers
    input  wire [                                                     3:0] dd_valid,
    output wire [                                                     3:0] dd_ready,
    input  wire [                                 4*$clog2(BUF_SLOTS)-1:0] dd_ctx,
    // event in stage B (hazard)
    input  wire                                                            b_valid,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] b_i0,
    input  wire [                                   $clog2(BUF_SLOTS)-1:0] b_i1,
    // selected event: group requests and grant, fire, payload
    output wire [                                                     6:0] a_g_req,
    output wire [                                                     6:0] a_g_sel,
    output wire                                                            a_fire,
    output reg  [                                                     2:0] a_type,
    output reg  [                                   $clog2(BUF_SLOTS)-1:0] a_i0,
    output reg  [                                   $clog2(BUF_SLOTS)-1:0] a_i1,
    output reg  [                                    $clog2(NUM_TAGS)-1:0] a_tag,
    output reg  [                                   $clog2(BUF_SLOTS)-1:0] a_slot,
    output reg  [                                                     2:0] a_cw,
    output reg  [                                                     1:0] a_code,
    output reg  [                          $clog2(NUM_CH*DIES_PER_CH)-1:0] a_die,
    output reg  [                                                    19:0] a_row,
    output reg                                                             a_rvld,
    output reg                                                             a_ok,
    output reg                                                             a_rab,
    output reg  [                                                     5:0] a_iter,
    output reg  [                                                    15:0] a_flips,
    output reg  [                                                     7:0] a_status,
    output reg                                                             a_bch,
    output reg                                                             a_bcms
);
  `include "bnf_rcv_defs.vh"
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer DIE_W = $clog2(NUM_CH * DIES_PER_CH);
  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer NG = 7;
  `BNF_ELAB_CHECK(g_chk_ch, NUM_CH >= 2)
  `BNF_ELAB_CHECK(g_chk_bf, NUM_BF >= 1)

  // Stage A
  reg  [        NUM_CH-1:0] a_ar_ok_q;
  reg  [        NUM_CH-1:0] a_ar_req;
  reg  [ SLOT_W*NUM_CH-1:0] a_ar_i0;
  wire [        NUM_CH-1:0] a_ar_gnt;
  wire [$clog2(NUM_CH)-1:0] a_ar_idx;
  reg  [        NUM_BF-1:0] a_bf_req;
  wire [        NUM_BF-1:0] a_bf_gnt;
  reg  [               3:0] a_dd_req;
  wire [               3:0] a_dd_gnt;
  wire [               1:0] a_dd_idx;
  wire                      a_ms_req;
  wire                      a_bc_req;
  wire                      a_ds_req;
  wire                      a_drop_req;
  wire [    $clog2(NG)-1:0] a_g_idx;

  // Hazard against the event in stage B: any shared context or slot index.
  function automatic f_hazard(input [SLOT_W-1:0] x0, input [SLOT_W-1:0] x1);
    begin
      f_hazard = b_valid && ((x0 == b_i0) || (x0 == b_i1) || (x1 == b_i0) || (x1 == b_i1));
    end
  endfunction

  // ---------------------------------------------------------------- stage A: requests
  integer ch;
  always @* begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      a_ar_i0[ch*SLOT_W+:SLOT_W] = ph_cw_rctx_vld[ch] ? ph_cw_rctx[ch*SLOT_W+:SLOT_W]
          : ph_cw_slot[ch*SLOT_W+:SLOT_W];
      a_ar_req[ch] = ph_cw_valid[ch] && a_ar_ok_q[ch] &&
          !f_hazard(a_ar_i0[ch*SLOT_W+:SLOT_W], ph_cw_slot[ch*SLOT_W+:SLOT_W]);
    end
  end

  // The live check of an arrival's slot, registered; only valid for a payload that was already
  // present (and not taken) in the previous cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_ar_ok_q <= {NUM_CH{1'b0}};
    end else begin
      a_ar_ok_q <= ph_cw_valid & ~ph_cw_ready & ~ph_cw_slot_live;
    end
  end

  integer bi;
  always @* begin
    for (bi = 0; bi < NUM_BF; bi = bi + 1) begin
      a_bf_req[bi] = bf_res_valid[bi] &&
          !f_hazard(bf_res_ctx[bi*SLOT_W+:SLOT_W], bf_res_ctx[bi*SLOT_W+:SLOT_W]);
    end
  end

  integer di;
  always @* begin
    for (di = 0; di < 4; di = di + 1) begin
      a_dd_req[di] = dd_valid[di] &&
          !f_hazard(dd_ctx[di*SLOT_W+:SLOT_W], dd_ctx[di*SLOT_W+:SLOT_W]);
    end
  end

  assign a_ms_req = ms_res_valid && !f_hazard(ms_res_ctx, ms_res_ctx);
  assign a_bc_req = bc_res_valid && !f_hazard(bc_res_ctx, bc_res_ctx);
  assign a_ds_req = ds_done_valid && !f_hazard(ds_done_ctx, ds_done_ctx);
  assign a_drop_req = sd_rd_drop_valid && !f_hazard(sd_rd_drop_ctx, sd_rd_drop_ctx);

  // ---------------------------------------------------------------- stage A: selection
  assign a_g_req = {|a_ar_req, a_drop_req, |a_bf_req, a_bc_req, a_ms_req, a_ds_req, |a_dd_req};

  bnf_arb_prio #(
      .N(NG)
  ) u_arb_group (
      .req    (a_g_req),
      .gnt    (a_g_sel),
      .gnt_idx(a_g_idx)
  );

  bnf_arb_prio #(
      .N(4)
  ) u_arb_dd (
      .req    (a_dd_req),
      .gnt    (a_dd_gnt),
      .gnt_idx(a_dd_idx)
  );

  bnf_arb_rr #(
      .N(NUM_CH)
  ) u_arb_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (a_ar_req),
      .gnt    (a_ar_gnt),
      .gnt_idx(a_ar_idx),
      .adv    (a_g_sel[6])
  );

  generate
    if (NUM_BF >= 2) begin : g_bf_rr
      wire [$clog2(NUM_BF)-1:0] a_bf_idx;
      bnf_arb_rr #(
          .N(NUM_BF)
      ) u_arb_bf (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (a_bf_req),
          .gnt    (a_bf_gnt),
          .gnt_idx(a_bf_idx),
          .adv    (a_g_sel[4])
      );
      wire a_bf_unused;
      assign a_bf_unused = ^a_bf_idx;
    end else begin : g_bf_one
      assign a_bf_gnt = a_bf_req;
    end
  endgenerate

  assign a_fire           = |a_g_req;
  assign dd_ready         = a_dd_gnt & {4{a_g_sel[0]}};
  assign ds_done_ready    = a_g_sel[1];
  assign ms_res_ready     = a_g_sel[2];
  assign bc_res_ready     = a_g_sel[3];
  assign bf_res_ready     = a_bf_gnt & {NUM_BF{a_g_sel[4]}};
  assign sd_rd_drop_ready = a_g_sel[5];
  assign ph_cw_ready      = a_ar_gnt & {NUM_CH{a_g_sel[6]}};

  // Payload of the selected event: AND-OR multiplexers over the one-hot grants.
  integer m;
  always @* begin
    a_type   = EV_ARR;
    a_i0     = {SLOT_W{1'b0}};
    a_i1     = {SLOT_W{1'b0}};
    a_tag    = {TAG_W{1'b0}};
    a_slot   = {SLOT_W{1'b0}};
    a_cw     = 3'd0;
    a_code   = 2'd0;
    a_die    = {DIE_W{1'b0}};
    a_row    = 20'd0;
    a_rvld   = 1'b0;
    a_ok     = 1'b0;
    a_rab    = 1'b0;
    a_iter   = 6'd0;
    a_flips  = 16'd0;
    a_status = 8'd0;
    a_bch    = 1'b0;
    a_bcms   = 1'b0;
    for (m = 0; m < NUM_CH; m = m + 1) begin
      if (a_ar_gnt[m]) begin
        a_i0 = a_i0 | a_ar_i0[m*SLOT_W+:SLOT_W];
        a_i1 = a_i1 | ph_cw_slot[m*SLOT_W+:SLOT_W];
        a_tag = a_tag | ph_cw_tag[m*TAG_W+:TAG_W];
        a_slot = a_slot | ph_cw_slot[m*SLOT_W+:SLOT_W];
        a_cw = a_cw | ph_cw_cw[m*3+:3];
        a_code = a_code | ph_cw_code[m*2+:2];
        a_die  = a_die | (m[DIE_W-1:0] * DIES_PER_CH[DIE_W-1:0]
            + {{(DIE_W - CE_W) {1'b0}}, ph_cw_ce[m*CE_W+:CE_W]});
        a_row = a_row | ph_cw_row[m*20+:20];
        a_rvld = a_rvld | ph_cw_rctx_vld[m];
      end
    end
    if (!a_g_sel[6]) begin
      a_i0   = {SLOT_W{1'b0}};
      a_i1   = {SLOT_W{1'b0}};
      a_tag  = {TAG_W{1'b0}};
      a_slot = {SLOT_W{1'b0}};
      a_cw   = 3'd0;
      a_code = 2'd0;
      a_die  = {DIE_W{1'b0}};
      a_row  = 20'd0;
      a_rvld = 1'b0;
    end
    if (a_g_sel[4]) begin
      a_type = EV_BF;
      for (m = 0; m < NUM_BF; m = m + 1) begin
        if (a_bf_gnt[m]) begin
          a_i0    = a_i0 | bf_res_ctx[m*SLOT_W+:SLOT_W];
          a_ok    = a_ok | bf_res_ok[m];
          a_rab   = a_rab | bf_res_abort[m];
          a_iter  = a_iter | bf_res_iter[m*6+:6];
          a_flips = a_flips | bf_res_flips[m*16+:16];
          a_bch   = a_bch | bf_res_bch[m];
        end
      end
    end
    if (a_g_sel[2]) begin
      a_type = EV_MS;
      a_i0   = ms_res_ctx;
      a_ok   = ms_res_ok;
      a_rab  = ms_res_abort;
      a_iter = ms_res_iter;
      a_bch  = ms_res_bch;
    end
    if (a_g_sel[3]) begin
      a_type = EV_BC;
      a_i0   = bc_res_ctx;
      a_ok   = bc_res_ok;
      a_bcms = bc_res_ms;
    end
    if (a_g_sel[1]) begin
      a_type   = EV_DS;
      a_i0     = ds_done_ctx;
      a_status = ds_done_status;
    end
    if (a_g_sel[5]) begin
      a_type   = EV_DROP;
      a_i0     = sd_rd_drop_ctx;
      a_status = sd_rd_drop_status;
    end
    if (a_g_sel[0]) begin
      a_type = EV_ABQ;
      for (m = 0; m < 4; m = m + 1) begin
        if (a_dd_gnt[m]) begin
          a_i0 = a_i0 | dd_ctx[m*SLOT_W+:SLOT_W];
        end
      end
    end
    if (!a_g_sel[6]) begin
      a_i1 = a_i0;
    end
  end

  // The selection indices are not needed (the grants are one-hot).
  wire sl_unused;
  assign sl_unused = ^{a_ar_idx, a_dd_idx, a_g_idx};

endmodule
