// bnf_rcv_free: the recovery controller's slot free path.
//
// Function: two FIFOs of slots to free (FA: an arriving slot of an aborted context, the old slot
//   of a moved context, the first extra slot of a soft job; FB: the second extra slot), each of
//   BUF_SLOTS entries (a slot is in at most one of them, so they never overflow), and one
//   register in front of rc_free so that its payload is stable. The report unit's slots go
//   first, then FA, then FB.
// Handshakes: fa/fb pushes have no ready (fa_wr_ready and fb_wr_ready are for the checker);
//   rp and rc_free are valid/ready.
// Latency: a slot at a FIFO head or on rp reaches rc_free the next cycle.
module bnf_rcv_free #(
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input wire clk,
    input wire rst_n,
    // slots to free from the event pipeline
    input wire fa_push,
    input wire [$clog2(BUF_SLOTS)-1:0] fa_slot,
    output wire fa_wr_ready,
    input wire fb_push,
    input wire [$clog2(BUF_SLOTS)-1:0] fb_slot,
    output wire fb_wr_ready,
    // slots to free from the report unit
    input wire rp_valid,
    output wire rp_ready,
    input wire [$clog2(BUF_SLOTS)-1:0] rp_slot,
    // slot free to the buffer
    output wire rc_free_valid,
    input wire rc_free_ready,
    output wire [$clog2(BUF_SLOTS)-1:0] rc_free_slot
);
  localparam integer CTX_W = $clog2(BUF_SLOTS);

  wire             fr_a_valid;
  wire             fr_a_pop;
  wire [CTX_W-1:0] fr_a_head;
  wire [  CTX_W:0] fr_a_count;
  wire             fr_b_valid;
  wire             fr_b_pop;
  wire [CTX_W-1:0] fr_b_head;
  wire [  CTX_W:0] fr_b_count;
  reg              fr_o_valid_q;
  reg  [CTX_W-1:0] fr_o_slot_q;
  wire             fr_o_load;
  wire             fr_o_pick_rp;
  wire             fr_o_pick_fa;
  wire             fr_o_pick_fb;

  bnf_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(BUF_SLOTS)
  ) u_free_a (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fa_push),
      .wr_ready(fa_wr_ready),
      .wr_data (fa_slot),
      .rd_valid(fr_a_valid),
      .rd_ready(fr_a_pop),
      .rd_data (fr_a_head),
      .count   (fr_a_count)
  );

  bnf_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(BUF_SLOTS)
  ) u_free_b (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fb_push),
      .wr_ready(fb_wr_ready),
      .wr_data (fb_slot),
      .rd_valid(fr_b_valid),
      .rd_ready(fr_b_pop),
      .rd_data (fr_b_head),
      .count   (fr_b_count)
  );

  // One register in front of rc_free so its payload is stable; the report unit first, then FA,
  // then FB.
  assign fr_o_load    = !fr_o_valid_q || rc_free_ready;
  assign fr_o_pick_rp = fr_o_load && rp_valid;
  assign fr_o_pick_fa = fr_o_load && !rp_valid && fr_a_valid;
  assign fr_o_pick_fb = fr_o_load && !rp_valid && !fr_a_valid && fr_b_valid;
  assign rp_ready     = fr_o_pick_rp;
  assign fr_a_pop     = fr_o_pick_fa;
  assign fr_b_pop     = fr_o_pick_fb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_o_valid_q <= 1'b0;
    end else if (fr_o_load) begin
      fr_o_valid_q <= rp_valid || fr_a_valid || fr_b_valid;
    end
  end

  always @(posedge clk) begin
    if (fr_o_pick_rp) begin
      fr_o_slot_q <= rp_slot;
    end else if (fr_o_pick_fa) begin
      fr_o_slot_q <= fr_a_head;
    end else if (fr_o_pick_fb) begin
      fr_o_slot_q <= fr_b_head;
    end
  end

  assign rc_free_valid = fr_o_valid_q;
  assign rc_free_slot  = fr_o_slot_q;

  // The FIFO counts are not needed (the FIFOs never fill).
  wire fr_unused;
  assign fr_unused = ^{fr_a_count, fr_b_count};

endmodule
