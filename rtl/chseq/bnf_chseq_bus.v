// bnf_chseq_bus: bus arbiter of the channel sequencer.
//
// Function: grants the micro-op generator to one engine's segment request (specification:
//   "Channel sequencer", "Arbitration and interleaving"): the high class (read command phases,
//   suspend, resume) before the low class, round robin within each class (two bnf_arb_rr), and
//   at most one data segment (SEG_RDDATA, SEG_PROG) outstanding: a data request is held back
//   from the grant of a data segment until that segment's closing SYNC has come back, while an
//   engine reads the per-plane status of a multi-plane program or erase (st_hold), and while
//   an engine is ready to act on a suspend (susp_hold). ba_data_busy tells the engines that a
//   data segment is outstanding (an engine decides a suspend only while none is).
// Handshakes: an engine holds e_req until its e_gnt pulse; a grant is given only when the
//   generator is free (!sg_busy) and no grant is in flight. e_seg_end pulses for the owner when
//   the generator ends its segment.
// Latency: request to the registered grant (ba_gnt_vld) one cycle; the generator copies the
//   owner's fields in the cycle of ba_gnt_vld. ba_data_busy is high from the cycle of a data
//   segment's ba_gnt_vld to the cycle of its data_sync_ret.
// Timing: two round-robin arbiters over NENG requests and a 2:1 class select into registers;
//   st_hold and susp_hold are ORs of engine registers; ba_data_busy is a register ORed with an
//   NENG:1 select by the registered grant index.
`include "bnf_assert.vh"

module bnf_chseq_bus #(
    parameter integer NENG = 8
) (
    // clock and reset
    input  wire                    clk,
    input  wire                    rst_n,
    // engine requests
    input  wire [        NENG-1:0] e_req,
    input  wire [        NENG-1:0] e_req_hi,
    input  wire [        NENG-1:0] e_req_data,
    output wire [        NENG-1:0] e_gnt,
    output wire [        NENG-1:0] e_seg_end,
    // registered grant to the generator
    output wire                    ba_gnt_vld,
    output wire [$clog2(NENG)-1:0] ba_gnt_idx,
    // generator state
    input  wire                    sg_busy,
    input  wire                    sg_end,
    input  wire [$clog2(NENG)-1:0] sg_end_eng,
    // closing SYNC of a data segment returned
    input  wire                    data_sync_ret,
    // an engine is between or in its per-plane status reads (78h per plane)
    input  wire                    st_hold,
    // an engine is ready to act on a suspend (its hold register: set since the cycle before)
    input  wire                    susp_hold,
    // a data segment is granted and its closing SYNC has not come back (a level)
    output wire                    ba_data_busy
);

  localparam integer EW = $clog2(NENG);

  `BNF_ELAB_CHECK(g_chk_neng, NENG >= 4 && (1 << EW) == NENG)

  wire [NENG-1:0] ba_req_hi;
  wire [NENG-1:0] ba_req_lo;
  wire [NENG-1:0] ba_gnt_hi;
  wire [NENG-1:0] ba_gnt_lo;
  wire [  EW-1:0] ba_idx_hi;
  wire [  EW-1:0] ba_idx_lo;
  wire            ba_any_hi;
  wire            ba_any;
  wire            ba_free;
  reg             ba_gnt_vld_q;
  reg  [  EW-1:0] ba_gnt_idx_q;
  reg             ba_data_busy_q;  // a data segment is granted and its SYNC is outstanding

  // The one-hot grants are not needed (the indices are used).
  wire            unused_ok = &{1'b0, ba_gnt_hi, ba_gnt_lo};

  // One data segment (codeword data-in or data-out) at a time: the next is granted only after
  // the previous one's closing SYNC has come back, so a read command phase that becomes ready
  // meanwhile is never queued behind more than the data transfer already on the bus (the
  // micro-op FIFOs would otherwise hold several transfers and delay it by each of them).
  assign ba_req_hi = e_req & e_req_hi;
  // The two 78h reads of a multi-plane operation's status are two segments: without the hold, a
  // data segment granted after the first one's would delay the second by a whole page transfer
  // (the status, and so the die's next program, would wait for it). An engine ready to act on a
  // suspend holds them too: a data segment granted between its check of the read-waiting flag
  // and its suspend request would put a codeword transfer between the two. Its hold is in force
  // from the cycle after it became ready, and it acts only then, so no data grant is loaded
  // in the cycle of its check or the next, and its high-class request goes first after that.
  assign ba_req_lo = e_req & ~e_req_hi &
                     ~((ba_data_busy_q || st_hold || susp_hold) ? e_req_data : {NENG{1'b0}});
  assign ba_any_hi = |ba_req_hi;
  assign ba_any = ba_any_hi || (|ba_req_lo);
  assign ba_free = !sg_busy && !ba_gnt_vld_q;

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_hi (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ba_req_hi),
      .gnt    (ba_gnt_hi),
      .gnt_idx(ba_idx_hi),
      .adv    (ba_free && ba_any_hi)
  );

  bnf_arb_rr #(
      .N(NENG)
  ) u_arb_lo (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ba_req_lo),
      .gnt    (ba_gnt_lo),
      .gnt_idx(ba_idx_lo),
      .adv    (ba_free && !ba_any_hi)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ba_gnt_vld_q <= 1'b0;
      ba_gnt_idx_q <= {EW{1'b0}};
    end else if (ba_free && ba_any) begin
      ba_gnt_vld_q <= 1'b1;
      ba_gnt_idx_q <= ba_any_hi ? ba_idx_hi : ba_idx_lo;
    end else begin
      ba_gnt_vld_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ba_data_busy_q <= 1'b0;
    end else if (ba_gnt_vld_q && e_req_data[ba_gnt_idx_q]) begin
      ba_data_busy_q <= 1'b1;
    end else if (data_sync_ret) begin
      ba_data_busy_q <= 1'b0;
    end
  end

  genvar ge;
  generate
    for (ge = 0; ge < NENG; ge = ge + 1) begin : g_eng_bus
      assign e_gnt[ge]     = ba_gnt_vld_q && (ba_gnt_idx_q == ge);
      assign e_seg_end[ge] = sg_end && (sg_end_eng == ge);
    end
  endgenerate

  assign ba_gnt_vld   = ba_gnt_vld_q;
  assign ba_gnt_idx   = ba_gnt_idx_q;
  // The register rises in the cycle after the grant; the grant register covers that cycle, so a
  // suspend is never decided while a codeword transfer is granted ahead of it.
  assign ba_data_busy = ba_data_busy_q || (ba_gnt_vld_q && e_req_data[ba_gnt_idx_q]);

endmodule
