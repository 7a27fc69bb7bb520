// bnf_chseq_done: done port of the channel sequencer.
//
// Function: serves the engines' done requests and the immediate done (a suspend or resume that
//   completes without an engine) round robin into the cs_done output register (specification:
//   "Channel sequencer", "Arbitration and interleaving", done reporting). The engine of a done
//   gives the done's die (engine 2d + b is die d).
// Handshakes: e_dn_req and the e_dn_* fields, and im_vld with im_*, are held until their
//   acknowledge (e_dn_ack one-hot, im_ack); cs_done is a register held until cs_done_ready.
// Latency: a request is loaded into cs_done in the cycle it is granted, one done per cycle.
// Timing: one round-robin arbiter over NENG + 1 requests and an (NENG + 1):1 field select into
//   the output register.
`include "bnf_assert.vh"

module bnf_chseq_done #(
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64
) (
    // clock and reset
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // engine done requests (engine 2d + b belongs to die d)
    input  wire [                                2*DIES_PER_CH-1:0] e_dn_req,
    input  wire [                              4*2*DIES_PER_CH-1:0] e_dn_kind,
    input  wire [               $clog2(NUM_TAGS)*2*DIES_PER_CH-1:0] e_dn_tag,
    input  wire [               $clog2(NUM_TAGS)*2*DIES_PER_CH-1:0] e_dn_tag2,
    input  wire [                                2*DIES_PER_CH-1:0] e_dn_mp,
    input  wire [                              8*2*DIES_PER_CH-1:0] e_dn_status,
    input  wire [                             32*2*DIES_PER_CH-1:0] e_dn_data,
    input  wire [                                2*DIES_PER_CH-1:0] e_dn_offline,
    input  wire [                                2*DIES_PER_CH-1:0] e_dn_susp_done,
    output wire [                                2*DIES_PER_CH-1:0] e_dn_ack,
    // immediate done
    input  wire                                                     im_vld,
    input  wire [                                              3:0] im_kind,
    input  wire [                             $clog2(NUM_TAGS)-1:0] im_tag,
    input  wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] im_ce,
    output wire                                                     im_ack,
    // done to the scheduler
    output wire                                                     cs_done_valid,
    input  wire                                                     cs_done_ready,
    output wire [((DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1)-1:0] cs_done_ce,
    output wire [                                              3:0] cs_done_kind,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_done_tag,
    output wire [                             $clog2(NUM_TAGS)-1:0] cs_done_tag2,
    output wire                                                     cs_done_mp,
    output wire [                                              7:0] cs_done_status,
    output wire [                                             31:0] cs_done_data,
    output wire                                                     cs_done_offline,
    output wire                                                     cs_done_susp_done
);

  // Shared encodings: each module uses a subset of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CE_W = (DIES_PER_CH > 1) ? $clog2(DIES_PER_CH) : 1;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer NENG = 2 * DIES_PER_CH;
  localparam integer EW = $clog2(NENG);
  localparam integer NDN = NENG + 1;  // done requesters: the engines and the immediate done
  localparam integer DNW = $clog2(NDN);

  `BNF_ELAB_CHECK(g_chk_dies, DIES_PER_CH >= 2 && (1 << CE_W) == DIES_PER_CH)

  wire [  NDN-1:0] dn_req_all;
  wire [  NDN-1:0] dn_gnt;
  wire [  DNW-1:0] dn_gnt_idx;
  wire [   EW-1:0] dn_eng;
  wire             dn_load;
  reg              dn_vld_q;
  reg  [ CE_W-1:0] dn_ce_q;
  reg  [      3:0] dn_kind_q;
  reg  [TAG_W-1:0] dn_tag_q;
  reg  [TAG_W-1:0] dn_tag2_q;
  reg              dn_mp_q;
  reg  [      7:0] dn_status_q;
  reg  [     31:0] dn_data_q;
  reg              dn_offline_q;
  reg              dn_susp_done_q;

  // The top bit of the grant index is not needed (dn_gnt[NENG] tells the immediate done).
  wire             unused_ok = &{1'b0, dn_gnt_idx};

  assign dn_req_all = {im_vld, e_dn_req};
  assign dn_load    = (!dn_vld_q || cs_done_ready) && (|dn_req_all);
  assign dn_eng     = dn_gnt_idx[EW-1:0];

  bnf_arb_rr #(
      .N(NDN)
  ) u_arb_done (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (dn_req_all),
      .gnt    (dn_gnt),
      .gnt_idx(dn_gnt_idx),
      .adv    (dn_load)
  );

  assign e_dn_ack = dn_load ? dn_gnt[NENG-1:0] : {NENG{1'b0}};
  assign im_ack   = dn_load && dn_gnt[NENG];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_vld_q <= 1'b0;
    end else if (dn_load) begin
      dn_vld_q <= 1'b1;
    end else if (cs_done_ready) begin
      dn_vld_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dn_load) begin
      if (dn_gnt[NENG]) begin
        dn_ce_q        <= im_ce;
        dn_kind_q      <= im_kind;
        dn_tag_q       <= im_tag;
        dn_tag2_q      <= im_tag;
        dn_mp_q        <= 1'b0;
        dn_status_q    <= ST_OK;
        dn_data_q      <= 32'h0;
        dn_offline_q   <= 1'b0;
        dn_susp_done_q <= (im_kind == OPK_SUSPEND);
      end else begin
        dn_ce_q        <= dn_eng[EW-1:1];
        dn_kind_q      <= e_dn_kind[4*dn_eng+:4];
        dn_tag_q       <= e_dn_tag[TAG_W*dn_eng+:TAG_W];
        dn_tag2_q      <= e_dn_tag2[TAG_W*dn_eng+:TAG_W];
        dn_mp_q        <= e_dn_mp[dn_eng];
        dn_status_q    <= e_dn_status[8*dn_eng+:8];
        dn_data_q      <= e_dn_data[32*dn_eng+:32];
        dn_offline_q   <= e_dn_offline[dn_eng];
        dn_susp_done_q <= e_dn_susp_done[dn_eng];
      end
    end
  end

  assign cs_done_valid     = dn_vld_q;
  assign cs_done_ce        = dn_ce_q;
  assign cs_done_kind      = dn_kind_q;
  assign cs_done_tag       = dn_tag_q;
  assign cs_done_tag2      = dn_tag2_q;
  assign cs_done_mp        = dn_mp_q;
  assign cs_done_status    = dn_status_q;
  assign cs_done_data      = dn_data_q;
  assign cs_done_offline   = dn_offline_q;
  assign cs_done_susp_done = dn_susp_done_q;

endmodule
