// bnf_buf_chk: bound checker of bnf_buf.
//
// End-to-end data check of the buffer and its ordering guarantee: a shadow of every slot word
// is updated when a write is accepted; each accepted read request takes the expected words from
// the shadow, and each returned word must equal them, unless a write to that word was accepted
// after the request (a race the agents never create; such a word is not compared). Also checks
// that at most one bank returns to a requester in a cycle, and the one-hot allocation grants.
module bnf_buf_chk #(
    parameter int NUM_CH    = 8,
    parameter int NUM_BF    = 2,
    parameter int AXI_DW    = 128,
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int BUF_SLOTS = 128,
    parameter int BUF_BANKS = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic [                              NUM_CH+NUM_BF+6-1:0] bu_rq_valid,
    input logic [                              NUM_CH+NUM_BF+6-1:0] bu_rq_ready,
    input logic [          (NUM_CH+NUM_BF+6)*$clog2(BUF_SLOTS)-1:0] bu_rq_slot,
    input logic [(NUM_CH+NUM_BF+6)*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bu_rq_word,
    input logic [(NUM_CH+NUM_BF+6)*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bu_rq_len,
    input logic [                              NUM_CH+NUM_BF+6-1:0] bu_rd_valid,
    input logic [                              NUM_CH+NUM_BF+6-1:0] bu_rd_ready,
    input logic [                     (NUM_CH+NUM_BF+6)*AXI_DW-1:0] bu_rd_data,
    input logic [                              NUM_CH+NUM_BF+4-1:0] bu_wq_valid,
    input logic [                              NUM_CH+NUM_BF+4-1:0] bu_wq_ready,
    input logic [          (NUM_CH+NUM_BF+4)*$clog2(BUF_SLOTS)-1:0] bu_wq_slot,
    input logic [(NUM_CH+NUM_BF+4)*$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bu_wq_word,
    input logic [                     (NUM_CH+NUM_BF+4)*AXI_DW-1:0] bu_wq_data,
    input logic [                                    BUF_BANKS-1:0] bu_bk_ret_valid,
    input logic [                      $clog2(NUM_CH+NUM_BF+6)-1:0] bu_bk_ret_owner[BUF_BANKS],
    // the grants of the sequencers' two lanes: first reads in [NUM_CH-1:0], progress requests
    // above them
    input logic [                                     2*NUM_CH-1:0] cs_agnt_valid,
    input logic                                                     dh_agnt_valid
);

  import bnf_chk_pkg::chk_fail;

  localparam int W = AXI_DW;
  localparam int SW = $clog2(BUF_SLOTS);
  localparam int WPS = BC_MAX * Z_MAX / AXI_DW;
  localparam int WW = $clog2(WPS);
  localparam int NRD = NUM_CH + NUM_BF + 6;
  localparam int NWR = NUM_CH + NUM_BF + 4;

  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  typedef struct {
    int key;
    bit known;
    logic [W-1:0] data;
    int seq;
  } exp_t;
  logic [W-1:0] shadow[int];
  int wseq[int];
  exp_t exp_q[NRD][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      // A reset drops the writes still queued: the shadow no longer tells the RAM content.
      for (int r = 0; r < NRD; r++) exp_q[r].delete();
      shadow.delete();
      wseq.delete();
    end else if (seen_reset) begin
      // returned words against the expectation taken at their request
      for (int r = 0; r < NRD; r++) begin
        if (bu_rd_valid[r] && bu_rd_ready[r]) begin
          if (exp_q[r].size() == 0) begin
            chk_fail($sformatf("%m: read requester %0d returned a word it did not request", r));
          end else begin
            exp_t e;
            e = exp_q[r].pop_front();
            if (e.known && wseq[e.key] == e.seq && bu_rd_data[r*W+:W] !== e.data) begin
              chk_fail($sformatf(
                       "%m: requester %0d read %h from slot %0d word %0d, written %h",
                       r,
                       bu_rd_data[r*W+:W],
                       e.key / WPS,
                       e.key % WPS,
                       e.data
                       ));
            end
          end
        end
      end
      // requests take their words from the shadow as of now (every earlier write included)
      for (int r = 0; r < NRD; r++) begin
        if (bu_rq_valid[r] && bu_rq_ready[r]) begin
          for (int k = 0; k <= int'(bu_rq_len[r*WW+:WW]); k++) begin
            exp_t e;
            e.key   = int'(bu_rq_slot[r*SW+:SW]) * WPS + int'(bu_rq_word[r*WW+:WW]) + k;
            e.known = shadow.exists(e.key);
            e.data  = e.known ? shadow[e.key] : '0;
            e.seq   = wseq.exists(e.key) ? wseq[e.key] : 0;
            exp_q[r].push_back(e);
          end
        end
      end
      // accepted writes
      for (int q = 0; q < NWR; q++) begin
        if (bu_wq_valid[q] && bu_wq_ready[q]) begin
          int key;
          key = int'(bu_wq_slot[q*SW+:SW]) * WPS + int'(bu_wq_word[q*WW+:WW]);
          shadow[key] = bu_wq_data[q*W+:W];
          wseq[key] = wseq.exists(key) ? wseq[key] + 1 : 1;
        end
      end
    end
  end

  // At most one bank returns to a requester per cycle.
  always @(posedge clk) begin
    if (!chk_off) begin
      for (int r = 0; r < NRD; r++) begin
        int n;
        n = 0;
        for (int b = 0; b < BUF_BANKS; b++) begin
          if (bu_bk_ret_valid[b] && int'(bu_bk_ret_owner[b]) == r) n++;
        end
        if (n > 1) chk_fail($sformatf("%m: %0d banks return to requester %0d at once", n, r));
      end
    end
  end

  a_agnt_onehot :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0({dh_agnt_valid, cs_agnt_valid}))
  else chk_fail($sformatf("%m: slot granted to several allocators"));

endmodule

bind bnf_buf bnf_buf_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_BF   (NUM_BF),
    .AXI_DW   (AXI_DW),
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .BUF_SLOTS(BUF_SLOTS),
    .BUF_BANKS(BUF_BANKS)
) u_bnf_buf_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bu_rq_valid    (bu_rq_valid),
    .bu_rq_ready    (bu_rq_ready),
    .bu_rq_slot     (bu_rq_slot),
    .bu_rq_word     (bu_rq_word),
    .bu_rq_len      (bu_rq_len),
    .bu_rd_valid    (bu_rd_valid),
    .bu_rd_ready    (bu_rd_ready),
    .bu_rd_data     (bu_rd_data),
    .bu_wq_valid    (bu_wq_valid),
    .bu_wq_ready    (bu_wq_ready),
    .bu_wq_slot     (bu_wq_slot),
    .bu_wq_word     (bu_wq_word),
    .bu_wq_data     (bu_wq_data),
    .bu_bk_ret_valid(bu_bk_ret_valid),
    .bu_bk_ret_owner(bu_bk_ret_owner),
    .cs_agnt_valid  ({cs_rc_agnt_valid, cs_agnt_valid}),
    .dh_agnt_valid  (dh_agnt_valid)
);
