// bnf_ldpc_bf_syn: syndrome of one bit-flip codeword buffer, BR_MAX block rows of Z_MAX bits.
//
// Function: flops S[r] for every block row r. clear sets S to zero (the start of an ingest).
//   The commit port XORs up to CIRC_MAX rotated vectors into their block rows in one cycle
//   (lanes of one column name distinct rows; lanes naming the same row would XOR together).
//   LANES read lanes return S[rd_row] combinationally (the row-select multiplexer; the user
//   registers it). syn is the whole syndrome for the weight and zero detect.
// Latency: a commit is visible in the cycle after it; a read sees the value before any commit
//   of the same cycle.
// Handshakes: none. Rows at and above the code's M_b and bits at and above Z stay zero because
//   no commit names them (rotator outputs are zero above Z).
`include "bnf_assert.vh"

module bnf_ldpc_bf_syn #(
    parameter integer Z_MAX  = 128,
    parameter integer BR_MAX = 14,
    parameter integer LANES  = 4
) (
    // clock
    input  wire                            clk,
    // clear at the start of an ingest
    input  wire                            clear,
    // commit port: CIRC_MAX lanes of {valid, block row, vector}
    input  wire [                     3:0] cm_valid,
    input  wire [    4*$clog2(BR_MAX)-1:0] cm_row,
    input  wire [             4*Z_MAX-1:0] cm_vec,
    // read lanes (combinational)
    input  wire [LANES*$clog2(BR_MAX)-1:0] rd_row,
    output wire [         LANES*Z_MAX-1:0] rd_vec,
    // whole syndrome, block row r in bits r*Z_MAX +: Z_MAX
    output wire [        BR_MAX*Z_MAX-1:0] syn
);

  localparam integer ROW_W = $clog2(BR_MAX);
  localparam integer CIRC_MAX = 4;

  `BNF_ELAB_CHECK(g_chk_lanes, LANES == 1 || LANES == 4)
  `BNF_ELAB_CHECK(g_chk_br_max, BR_MAX >= 2)

  reg [Z_MAX-1:0] bs_syn_q[0:BR_MAX-1];

  genvar r;
  generate
    for (r = 0; r < BR_MAX; r = r + 1) begin : g_row
      reg     [Z_MAX-1:0] bs_upd;
      reg                 bs_hit;
      integer             t;
      always @* begin
        bs_upd = {Z_MAX{1'b0}};
        bs_hit = 1'b0;
        for (t = 0; t < CIRC_MAX; t = t + 1) begin
          if (cm_valid[t] && (cm_row[t*ROW_W+:ROW_W] == r)) begin
            bs_upd = bs_upd ^ cm_vec[t*Z_MAX+:Z_MAX];
            bs_hit = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (clear) begin
          bs_syn_q[r] <= {Z_MAX{1'b0}};
        end else if (bs_hit) begin
          bs_syn_q[r] <= bs_syn_q[r] ^ bs_upd;
        end
      end

      assign syn[r*Z_MAX+:Z_MAX] = bs_syn_q[r];
    end
  endgenerate

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_rd
      assign rd_vec[l*Z_MAX+:Z_MAX] = bs_syn_q[rd_row[l*ROW_W+:ROW_W]];
    end
  endgenerate

endmodule
