// bnf_sched_dep_chk: bound checker of the die scheduler's reads behind a program or erase of
// their block (the Die scheduler page, "Reads behind a program or erase of their block").
//
// Checks, at every pop of a queue (an issue or a leave): an entry that leaves from behind its
// queue's head (ex_mid) is not the head, takes no partner and meets no insertion into its
// queue; any other popped entry is its queue's head. At every issue of a write- or erase-class
// entry to a die that was in dependency mode when the candidate was computed (three cycles
// before the decision takes effect): the entry was a dependency entry then, or it is a write
// head issued while a dependency program of the die waited for its staging, or it is a die
// reset issued to a die that was offline then (an offline die takes only a die reset, rule 9,
// and is in no dependency mode of the arbitration). And a die's designated entry is one of its
// dependency entries.
module bnf_sched_dep_chk #(
    parameter int NDIE = 32,
    parameter int NE   = 80,
    parameter int DW   = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    // decision
    input logic                         ex_pop,
    input logic                         ex_issue,
    input logic                         ex_mid_q,
    input logic                         ex_pair,
    input logic [               DW-1:0] ex_die,
    input logic [                  1:0] ex_cls,
    input logic [       $clog2(NE)-1:0] ex_entry,
    // insertion update
    input logic                         ins_upd_q,
    input logic [               DW-1:0] ins_die_q,
    input logic [                  1:0] ins_cls_upd,
    // queues
    input logic [           NDIE*4-1:0] q_ne,
    input logic [NDIE*4*$clog2(NE)-1:0] q_head,
    // dependency state
    input logic [               NE-1:0] dp_dep,
    input logic [             NDIE-1:0] dp_mode,
    input logic [             NDIE-1:0] dp_stg,
    input logic [             NDIE-1:0] dp_v,
    input logic [  NDIE*$clog2(NE)-1:0] dp_e,
    input logic [            NE*DW-1:0] e_die,
    // offline dies; die resets
    input logic [             NDIE-1:0] d_offline,
    input logic [               NE-1:0] f_reset
);

  import bnf_chk_pkg::chk_fail;

  localparam int EW = $clog2(NE);
  // candidate stage, channel stage, channel choice: the decision uses state this old
  localparam int LAT = 3;

  logic [DW+1:0] qi;
  logic [EW-1:0] head;
  assign qi   = {ex_die, ex_cls};
  assign head = q_head[qi*EW+:EW];

  a_mid_not_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_pop && ex_mid_q |-> q_ne[qi] && head != ex_entry && !ex_pair &&
      !(ins_upd_q && {ins_die_q, ins_cls_upd} == qi))
  else chk_fail($sformatf("%m: entry %0d left from behind its head wrongly", ex_entry));

  a_pop_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      ex_pop && !ex_mid_q |-> q_ne[qi] && head == ex_entry)
  else chk_fail($sformatf("%m: entry %0d popped but not its queue's head %0d", ex_entry, head));

  // The dependency state of LAT cycles before (the candidate stage's inputs).
  logic [  NE-1:0] dep_h [LAT];
  logic [NDIE-1:0] mode_h[LAT];
  logic [NDIE-1:0] stg_h [LAT];
  logic [NDIE-1:0] off_h [LAT];
  always_ff @(posedge clk) begin
    dep_h[0]  <= dp_dep;
    mode_h[0] <= dp_mode;
    stg_h[0]  <= dp_stg;
    off_h[0]  <= d_offline;
    for (int i = 1; i < LAT; i++) begin
      dep_h[i]  <= dep_h[i-1];
      mode_h[i] <= mode_h[i-1];
      stg_h[i]  <= stg_h[i-1];
      off_h[i]  <= off_h[i-1];
    end
  end
  logic past_ok;
  logic [LAT:0] vld_h;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) vld_h <= '0;
    else vld_h <= {vld_h[LAT-1:0], 1'b1};
  end
  assign past_ok = vld_h[LAT-1];

  a_dep_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      past_ok && ex_issue && ex_cls[1] && mode_h[LAT-1][ex_die] |->
      dep_h[LAT-1][ex_entry] || (stg_h[LAT-1][ex_die] && ex_cls == 2'd2 && !ex_mid_q) ||
      (off_h[LAT-1][ex_die] && f_reset[ex_entry]))
  else
    chk_fail($sformatf(
             "%m: entry %0d (class %0d) issued to die %0d in dependency mode, not a dependency",
             ex_entry,
             ex_cls,
             ex_die
             ));

  genvar gd;
  generate
    for (gd = 0; gd < NDIE; gd++) begin : g_die
      logic [EW-1:0] de;
      assign de = dp_e[gd*EW+:EW];
      a_desig :
      assert property (@(posedge clk) disable iff (!rst_n)
          past_ok && dp_v[gd] |-> dp_mode[gd] && e_die[de*DW+:DW] == gd[DW-1:0])
      else chk_fail($sformatf("%m: die %0d designates entry %0d of another die", gd, de));
    end
  endgenerate

endmodule

bind bnf_sched bnf_sched_dep_chk #(
    .NDIE(NDIE),
    .NE  (NE),
    .DW  (DIE_W)
) u_bnf_sched_dep_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ex_pop     (ex_pop),
    .ex_issue   (ex_issue),
    .ex_mid_q   (ex_mid_q),
    .ex_pair    (ex_pair),
    .ex_die     (ex_die),
    .ex_cls     (ex_cls),
    .ex_entry   (ex_entry),
    .ins_upd_q  (ins_upd_q),
    .ins_die_q  (ins_die_q),
    .ins_cls_upd(ins_cls_upd),
    .q_ne       (q_ne),
    .q_head     (q_head),
    .dp_dep     (dp_dep),
    .dp_mode    (dp_mode),
    .dp_stg     (dp_stg),
    .dp_v       (dp_v),
    .dp_e       (dp_e),
    .e_die      (e_die),
    .d_offline  (d_offline),
    .f_reset    (f_reset)
);
