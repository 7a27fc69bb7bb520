// bnf_sched_age: the die scheduler's intake order of the entries of each die and the aged
// candidates (the Die scheduler page, rule 5).
//
// Function: keeps, per entry e, one bit per entry j: j is an entry of e's die that was taken in
//   (written by the insertion's update stage) before e. Registers the set of aged candidates
//   that the candidate stage computed (ac_d, at most four entries per die) and gives, per entry,
//   e_first: no entry of that registered set is older than e of its die.
// Latency: an insertion's order bits are written at the end of its update stage (the die's
//   valid entries are compared in its compare stage); ac_q follows ac_d by one cycle, so e_first
//   describes the candidates of the cycle before.
// Handshakes: none.
`include "bnf_assert.vh"

module bnf_sched_age #(
    parameter integer NDIE = 32,
    parameter integer NE   = 80
) (
    // clock and reset
    input  wire                       clk,
    input  wire                       rst_n,
    // the insertion's compare stage (ins_v_q) and update stage (ins_upd_q)
    input  wire                       ins_v_q,
    input  wire                       ins_upd_q,
    input  wire [   $clog2(NDIE)-1:0] ins_die_q,
    input  wire [     $clog2(NE)-1:0] ins_e_q,
    // entry state
    input  wire [             NE-1:0] e_valid,
    input  wire [NE*$clog2(NDIE)-1:0] e_die,
    // the aged candidates of every die (candidate stage, unregistered)
    input  wire [             NE-1:0] ac_d,
    // the registered aged candidates; per entry, none of them is older
    output reg  [             NE-1:0] ac_q,
    output wire [             NE-1:0] e_first
);

  localparam integer EW = $clog2(NE);
  localparam integer DW = $clog2(NDIE);

  `BNF_ELAB_CHECK(g_chk_ne, NE >= 2)

  integer i;

  // The entries of the new entry's die present at its compare stage. Insertions are one at a
  // time, so no entry is taken in between; one that leaves in between keeps a stale bit, which
  // its own next insertion clears (below) before it can be a candidate again.
  reg [NE-1:0] dm_d;
  reg [NE-1:0] dm_q;
  always @(*) begin
    for (i = 0; i < NE; i = i + 1) begin
      dm_d[i] = e_valid[i] && (e_die[i*DW+:DW] == ins_die_q);
    end
  end

  always @(posedge clk) begin
    if (ins_v_q) dm_q <= dm_d;
  end

  // Order bits (datapath): the column of an entry is written whole at its insertion, and its
  // bit in every other column is cleared then (it is younger than all of them), so no bit is
  // read that its entry's insertion has not written. One register per entry, not an array:
  // every column is read in every cycle (flops; no RAM is to be inferred).
  wire [NE-1:0] ins_oh = {{(NE - 1) {1'b0}}, 1'b1} << ins_e_q;

  genvar ge;
  generate
    for (ge = 0; ge < NE; ge = ge + 1) begin : g_ord
      reg [NE-1:0] ob_q;
      always @(posedge clk) begin
        if (ins_upd_q) begin
          if (ins_e_q == ge[EW-1:0]) ob_q <= dm_q & ~ins_oh;
          else ob_q <= ob_q & ~ins_oh;
        end
      end
      assign e_first[ge] = ~|(ob_q & ac_q);
    end
  endgenerate

  // The registered candidate set is control state: it decides which dies wait a cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ac_q <= {NE{1'b0}};
    else ac_q <= ac_d;
  end

endmodule
