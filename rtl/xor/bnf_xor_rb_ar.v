// bnf_xor_rb_ar: the rebuild engine's member-list fetch on the DMA's host-read requester.
//
// Function: the list fetch (xl, ID AXID_XOR_LIST) and the DMA's host reads (dh) share the AXI
//   master's dh read port. The list fetch takes the port only while the DMA presents no AR, and
//   holds it until its AR is accepted (xl_own), so neither AR changes while valid. R beats with
//   ID AXID_XOR_LIST go to the list fetch (always accepted), all others to the DMA.
// Latency: none added (the master's slices register the port); ownership starts one cycle
//   after a request finds the port free.
// Handshakes: valid/ready on both AR and R; xl_r_valid is a pulse per beat.
`include "bnf_assert.vh"

module bnf_xor_rb_ar #(
    parameter integer AXI_DW = 128,
    parameter integer AXI_AW = 48
) (
    // clock and reset
    input  wire              clk,
    input  wire              rst_n,
    // list fetch
    input  wire              xl_ar_valid,
    output wire              xl_ar_ready,
    input  wire [AXI_AW-1:0] xl_ar_addr,
    input  wire [       7:0] xl_ar_len,
    output wire              xl_r_valid,
    output wire [AXI_DW-1:0] xl_r_data,
    output wire [       1:0] xl_r_resp,
    // DMA host-read requester
    input  wire              dh_ar_valid,
    output wire              dh_ar_ready,
    input  wire [       3:0] dh_ar_id,
    input  wire [AXI_AW-1:0] dh_ar_addr,
    input  wire [       7:0] dh_ar_len,
    output wire              dh_r_valid,
    input  wire              dh_r_ready,
    output wire [       3:0] dh_r_id,
    output wire [AXI_DW-1:0] dh_r_data,
    output wire [       1:0] dh_r_resp,
    output wire              dh_r_last,
    // AXI master's dh read port
    output wire              m_ar_valid,
    input  wire              m_ar_ready,
    output wire [       3:0] m_ar_id,
    output wire [AXI_AW-1:0] m_ar_addr,
    output wire [       7:0] m_ar_len,
    input  wire              m_r_valid,
    output wire              m_r_ready,
    input  wire [       3:0] m_r_id,
    input  wire [AXI_DW-1:0] m_r_data,
    input  wire [       1:0] m_r_resp,
    input  wire              m_r_last
);

  `include "bnf_defs.vh"

  reg  xl_own_q;
  wire r_to_xl;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xl_own_q <= 1'b0;
    end else if (xl_own_q && m_ar_ready) begin
      xl_own_q <= 1'b0;
    end else if (!xl_own_q && xl_ar_valid && !dh_ar_valid) begin
      xl_own_q <= 1'b1;
    end
  end

  assign xl_ar_ready = xl_own_q && m_ar_ready;
  assign dh_ar_ready = !xl_own_q && m_ar_ready;
  assign m_ar_valid  = xl_own_q || dh_ar_valid;
  assign m_ar_id     = xl_own_q ? AXID_XOR_LIST : dh_ar_id;
  assign m_ar_addr   = xl_own_q ? xl_ar_addr : dh_ar_addr;
  assign m_ar_len    = xl_own_q ? xl_ar_len : dh_ar_len;

  assign r_to_xl     = (m_r_id == AXID_XOR_LIST);
  assign xl_r_valid  = m_r_valid && r_to_xl;
  assign xl_r_data   = m_r_data;
  assign xl_r_resp   = m_r_resp;
  assign dh_r_valid  = m_r_valid && !r_to_xl;
  assign dh_r_id     = m_r_id;
  assign dh_r_data   = m_r_data;
  assign dh_r_resp   = m_r_resp;
  assign dh_r_last   = m_r_last;
  assign m_r_ready   = r_to_xl || dh_r_ready;

endmodule
