// bnf_axi_slice: two-entry register slice (skid buffer) for one AXI channel.
//
// Function: passes WIDTH-bit payloads from the input handshake to the output handshake in
//   order. out_valid and out_data come straight from the main register; in_ready comes straight
//   from the skid register's valid bit, so neither side sees a combinational path through the
//   slice and the slice runs at full rate (one transfer per cycle) in steady state.
// Latency: a payload accepted in cycle t is offered at the output in cycle t+1.
// Handshakes: valid/ready on both sides; out_valid never depends on out_ready; a payload that
//   arrives while the main register is held goes to the skid register, and in_ready falls until
//   the skid register drains into the main register.
`include "bnf_assert.vh"

module bnf_axi_slice #(
    parameter integer WIDTH = 8
) (
    // clock and reset
    input  wire             clk,
    input  wire             rst_n,
    // input handshake
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    // output handshake
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)

  reg              sl_main_vld_q;
  reg              sl_skid_vld_q;
  reg  [WIDTH-1:0] sl_main_q;
  reg  [WIDTH-1:0] sl_skid_q;

  wire             sl_in_fire;
  wire             sl_out_fire;
  wire             sl_load_main;
  wire             sl_load_skid;
  wire             sl_skid_to_main;
  reg              sl_main_vld_nxt;
  reg              sl_skid_vld_nxt;

  assign sl_in_fire      = in_valid && !sl_skid_vld_q;
  assign sl_out_fire     = sl_main_vld_q && out_ready;
  // The skid register only fills while the main register is held, and it drains first.
  assign sl_skid_to_main = sl_skid_vld_q && sl_out_fire;
  assign sl_load_main    = sl_in_fire && (!sl_main_vld_q || sl_out_fire);
  assign sl_load_skid    = sl_in_fire && sl_main_vld_q && !sl_out_fire;

  always @* begin
    sl_main_vld_nxt = sl_main_vld_q;
    if (sl_skid_to_main || sl_load_main) begin
      sl_main_vld_nxt = 1'b1;
    end else if (sl_out_fire) begin
      sl_main_vld_nxt = 1'b0;
    end
  end

  always @* begin
    sl_skid_vld_nxt = sl_skid_vld_q;
    if (sl_load_skid) begin
      sl_skid_vld_nxt = 1'b1;
    end else if (sl_skid_to_main) begin
      sl_skid_vld_nxt = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_main_vld_q <= 1'b0;
      sl_skid_vld_q <= 1'b0;
    end else begin
      sl_main_vld_q <= sl_main_vld_nxt;
      sl_skid_vld_q <= sl_skid_vld_nxt;
    end
  end

  // Payload registers: datapath, loaded with an enable, not reset.
  always @(posedge clk) begin
    if (sl_skid_to_main) begin
      sl_main_q <= sl_skid_q;
    end else if (sl_load_main) begin
      sl_main_q <= in_data;
    end
  end

  always @(posedge clk) begin
    if (sl_load_skid) begin
      sl_skid_q <= in_data;
    end
  end

  assign in_ready  = !sl_skid_vld_q;
  assign out_valid = sl_main_vld_q;
  assign out_data  = sl_main_q;

endmodule
