// bnf_sched_dep: the die scheduler's reads behind a program or erase of their block (the Die
// scheduler page, "Reads behind a program or erase of their block").
//
// Function: marks the dependency entries: a read placed in a write or erase queue (rule 1),
//   and a queued program, erase or placed read whose same-block successor is a dependency
//   entry (one link per cycle). Per die it registers whether the die holds dependency entries
//   (its dependency mode) and the dependency entry it designates: the lowest eligible placed
//   read, else the lowest eligible dependency entry (or one that must leave without an
//   operation), with its queue class; and it gives whether one of them is a program waiting
//   for its staging, from the marks and the current entry state.
// Latency: a placed read is marked one cycle after its insertion update; its predecessor one
//   cycle later per link; the per-die registers follow one cycle after the marks.
// Handshakes: none; the pick stage re-checks the designated entry against the entry state.
`include "bnf_assert.vh"

module bnf_sched_dep #(
    parameter integer NDIE  = 32,
    parameter integer NE    = 80,
    parameter integer NTAGS = 64   // entries NTAGS .. NE - 1 are re-reads
) (
    // clock and reset
    input  wire                       clk,
    input  wire                       rst_n,
    // entry state (bnf_sched_ent), entry e in [e*W +: W]
    input  wire [             NE-1:0] e_queued,
    input  wire [           NE*4-1:0] e_kind,
    input  wire [           NE*2-1:0] e_cls,
    input  wire [  NE*$clog2(NE)-1:0] e_succ,
    input  wire [             NE-1:0] e_succ_v,
    input  wire [NE*$clog2(NDIE)-1:0] e_die,
    input  wire [             NE-1:0] f_elig,
    input  wire [             NE-1:0] f_free,
    input  wire [             NE-1:0] f_drain,
    input  wire [             NE-1:0] f_stg_wait,
    // dependency entries; per die: mode, a dependency program staging, the designated entry
    output wire [             NE-1:0] dp_dep,
    output reg  [           NDIE-1:0] dp_mode_q,
    output wire [           NDIE-1:0] dp_stg,
    output reg  [           NDIE-1:0] dp_v_q,
    output reg  [NDIE*$clog2(NE)-1:0] dp_e_q,
    output reg  [         NDIE*2-1:0] dp_cls_q
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer EW = $clog2(NE);
  localparam integer DW = $clog2(NDIE);

  `BNF_ELAB_CHECK(g_chk_ntags, NTAGS >= 1 && NTAGS < NE)
  `BNF_ELAB_CHECK(g_chk_dies, NDIE >= 2 && (NDIE & (NDIE - 1)) == 0)

  integer e;

  // ============================================================================================
  // Dependency marks. Re-reads are never placed (they sit in read queues). The mark of an
  // entry follows its successor's mark of the cycle before, so a chain of n links is marked
  // in n cycles; a mark clears once the entry is issued or leaves (not queued).
  // ============================================================================================
  reg [NE-1:0] dep_q;
  reg [NE-1:0] dep_d;
  reg [NE-1:0] placed;  // a read in a write or erase queue
  reg [EW-1:0] sc;

  always @(*) begin
    for (e = 0; e < NE; e = e + 1) begin
      sc = e_succ[e*EW+:EW];
      placed[e] = (e < NTAGS) && e_queued[e] && e_cls[e*2+1] && (e_kind[e*4+:4] == OPK_READ);
      dep_d[e] = placed[e] ||
          ((e < NTAGS) && e_queued[e] && e_cls[e*2+1] && e_succ_v[e] && dep_q[sc]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dep_q <= {NE{1'b0}};
    else dep_q <= dep_d;
  end

  assign dp_dep = dep_q;

  // ============================================================================================
  // Per die: mode, staging, the designated entry (lowest index first). The staging bit is not
  // registered: a dependency program's last staging report makes it eligible in the cycle in
  // which its die may also become free, and a bit one cycle old would then still let a write
  // head that is not a dependency entry go (D5) before the program is designated.
  // ============================================================================================
  reg [NDIE-1:0] mode_d;
  reg [NDIE-1:0] stg_d;
  wire [NDIE-1:0] v_d;
  wire [NDIE*EW-1:0] e_d;
  wire [NDIE*2-1:0] cls_d;
  reg [NE-1:0] ready;  // eligible, or free to leave without an operation
  reg [DW-1:0] de;

  always @(*) begin
    mode_d = {NDIE{1'b0}};
    stg_d  = {NDIE{1'b0}};
    for (e = 0; e < NE; e = e + 1) ready[e] = f_elig[e] || (f_free[e] && f_drain[e]);
    for (e = NE - 1; e >= 0; e = e - 1) begin
      de = e_die[e*DW+:DW];
      if (dep_q[e]) begin
        mode_d[de] = 1'b1;
        if (f_stg_wait[e]) stg_d[de] = 1'b1;
      end
    end
  end

  // The designated entry of each die: two passes from the highest index down, so the lowest
  // one found is kept: any ready dependency entry, then placed reads over it (one select per
  // die, each its own block).
  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd = gd + 1) begin : g_des
      localparam [DW-1:0] DIE_ID = gd;
      reg              des_v;
      reg     [EW-1:0] des_e;
      reg     [   1:0] des_cls;
      integer          k;
      always @(*) begin
        des_v   = 1'b0;
        des_e   = {EW{1'b0}};
        des_cls = 2'd0;
        for (k = NE - 1; k >= 0; k = k - 1) begin
          if (dep_q[k] && ready[k] && e_die[k*DW+:DW] == DIE_ID) begin
            des_v   = 1'b1;
            des_e   = k[EW-1:0];
            des_cls = e_cls[k*2+:2];
          end
        end
        for (k = NE - 1; k >= 0; k = k - 1) begin
          if (dep_q[k] && ready[k] && placed[k] && e_die[k*DW+:DW] == DIE_ID) begin
            des_e   = k[EW-1:0];
            des_cls = e_cls[k*2+:2];
          end
        end
      end
      assign v_d[gd]        = des_v;
      assign e_d[gd*EW+:EW] = des_e;
      assign cls_d[gd*2+:2] = des_cls;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_mode_q <= {NDIE{1'b0}};
      dp_v_q    <= {NDIE{1'b0}};
    end else begin
      dp_mode_q <= mode_d;
      dp_v_q    <= v_d;
    end
  end

  assign dp_stg = stg_d;

  always @(posedge clk) begin
    dp_e_q   <= e_d;
    dp_cls_q <= cls_d;
  end

endmodule
