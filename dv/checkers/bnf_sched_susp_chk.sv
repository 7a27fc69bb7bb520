// bnf_sched_susp_chk: bound checker of the die scheduler's suspend and resume (bnf_sched).
//
// Follows every die from the sd_op handshakes and the dones as the done arbiter takes them from
// the done input stage (dbuf, one cycle after the cs_done port at the earliest: the scheduler's
// view of a done), independently of the suspend controller's state, and checks: a suspend is
// decided only for a die with a program or erase accepted by its sequencer and not done, at most
// once per operation, a suspend that the sequencer withdrew (done status ABORTED) not counted;
// no program or erase (and no other operation than a read) is sent to a die while its operation
// is suspended, no operation at all while a suspend's done is outstanding, and no second program
// or erase while one is outstanding; a resume is decided only for a die whose suspend came back
// with susp_done = 0 and status OK and that has not been resumed; after a withdrawn suspend's
// done the die holds its operation again (busy, its entry the operation's, nothing held) and
// the die's next program or erase done goes to that entry; every program or erase gets exactly
// one done; every suspend and resume done answers one sent; the suspend event pulse follows
// each accepted suspend done other than a withdrawn one.
module bnf_sched_susp_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int CEW         = 2,
    parameter int CHW         = 3,
    parameter int EW          = 7
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // operations to the sequencers
    input logic [                    NUM_CH-1:0] sd_op_valid,
    input logic [                    NUM_CH-1:0] sd_op_ready,
    input logic [                  NUM_CH*4-1:0] sd_op_kind,
    input logic [                NUM_CH*CEW-1:0] sd_op_ce,
    // dones from the done input stage
    input logic [                    NUM_CH-1:0] dbuf_valid,
    input logic [                    NUM_CH-1:0] dbuf_ready,
    input logic [                NUM_CH*CEW-1:0] dbuf_ce,
    input logic [                  NUM_CH*4-1:0] dbuf_kind,
    input logic [                  NUM_CH*8-1:0] dbuf_status,
    input logic [                    NUM_CH-1:0] dbuf_susp_done,
    // the accepted done's entry (the done arbiter; dn_sub: a multi-plane done's second half)
    input logic                                  dn_acc,
    input logic                                  dn_sub,
    input logic [                           3:0] dn_kind,
    input logic [$clog2(NUM_CH*DIES_PER_CH)-1:0] dn_die,
    input logic [                        EW-1:0] dn_entry,
    // die state
    input logic [        NUM_CH*DIES_PER_CH-1:0] d_busy,
    input logic [     NUM_CH*DIES_PER_CH*EW-1:0] d_entry,
    input logic [        NUM_CH*DIES_PER_CH-1:0] s_held,
    // suspend and resume decisions
    input logic                                  sp_go,
    input logic                                  ex_aux_res,
    input logic [                       CHW-1:0] ex_ch,
    input logic [                       CEW-1:0] ex_ce,
    // suspend events
    input logic                                  sd_perf_susp_valid,
    input logic [$clog2(NUM_CH*DIES_PER_CH)-1:0] sd_perf_susp_die,
    input logic                                  sd_perf_susp_cross
);

  import bnf_chk_pkg::chk_fail;

  localparam int NDIE = NUM_CH * DIES_PER_CH;
  // Operation kinds and done status codes (the Interfaces page, OPK_*, ST_*)
  localparam logic [3:0] K_READ = 4'd0;
  localparam logic [3:0] K_PROGRAM = 4'd1;
  localparam logic [3:0] K_ERASE = 4'd2;
  localparam logic [3:0] K_SUSPEND = 4'd8;
  localparam logic [3:0] K_RESUME = 4'd9;
  localparam logic [7:0] S_OK = 8'h00;
  localparam logic [7:0] S_ABORTED = 8'h0A;

  logic [NDIE-1:0] pe_out;  // a program or erase accepted by the sequencer, its done not yet
  logic [NDIE-1:0] susp_dec;  // a suspend was decided for the outstanding operation
  logic [NDIE-1:0] held;  // suspended (susp_done = 0, status OK) and not resumed
  logic [NDIE-1:0] wdr;  // a suspend was withdrawn, the operation's done has not come
  logic [NDIE-1:0] wdr_new;  // a withdrawn suspend's done was taken in the last cycle
  logic [EW-1:0] sp_ent[NDIE];  // the die's entry when its suspend was decided
  int unsigned sw_out[NDIE];  // suspends sent, their dones not yet
  int unsigned rw_out[NDIE];  // resumes sent, their dones not yet
  logic ev_exp;  // a suspend event is due in this cycle
  logic [$clog2(NDIE)-1:0] ev_die;
  logic ev_cross;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_out   <= '0;
      susp_dec <= '0;
      held     <= '0;
      wdr      <= '0;
      wdr_new  <= '0;
      ev_exp   <= 1'b0;
      for (int d = 0; d < NDIE; d++) begin
        sw_out[d] <= 0;
        rw_out[d] <= 0;
        sp_ent[d] <= '0;
      end
    end else begin
      int d;
      logic [3:0] k;
      logic [7:0] st;
      ev_exp  <= 1'b0;
      wdr_new <= '0;
      // the die state that a withdrawn suspend's done restored (written in the cycle of the take)
      for (int i = 0; i < NDIE; i++) begin
        if (wdr_new[i] && !(d_busy[i] && !s_held[i] && d_entry[i*EW+:EW] == sp_ent[i]))
          chk_fail($sformatf(
                   "%m: die %0d does not hold its operation again after a withdrawn suspend", i));
      end
      // decisions
      if (sp_go) begin
        d = int'({ex_ch, ex_ce});
        if (!ex_aux_res) begin
          if (!pe_out[d])
            chk_fail($sformatf("%m: suspend for die %0d without a program or erase", d));
          if (susp_dec[d]) chk_fail($sformatf("%m: second suspend of one operation on die %0d", d));
          susp_dec[d] <= 1'b1;
          sp_ent[d]   <= d_entry[d*EW+:EW];
        end else begin
          if (!held[d])
            chk_fail($sformatf("%m: resume for die %0d with no suspended operation", d));
          held[d] <= 1'b0;
        end
      end
      // operations accepted by the sequencers
      for (int c = 0; c < NUM_CH; c++) begin
        if (sd_op_valid[c] && sd_op_ready[c]) begin
          d = c * DIES_PER_CH + int'(sd_op_ce[c*CEW+:CEW]);
          k = sd_op_kind[c*4+:4];
          if (k == K_PROGRAM || k == K_ERASE) begin
            if (pe_out[d])
              chk_fail($sformatf("%m: program or erase to die %0d with one outstanding", d));
            pe_out[d]   <= 1'b1;
            susp_dec[d] <= 1'b0;
          end
          if (held[d] && k != K_READ && k != K_RESUME)
            chk_fail($sformatf("%m: operation kind %0d to die %0d while suspended", k, d));
          if (sw_out[d] != 0)
            chk_fail($sformatf("%m: operation kind %0d to die %0d before its suspend done", k, d));
          if (k == K_SUSPEND) sw_out[d] <= sw_out[d] + 1;
          if (k == K_RESUME) rw_out[d] <= rw_out[d] + 1;
        end
      end
      // dones taken from the done input stage
      for (int c = 0; c < NUM_CH; c++) begin
        if (dbuf_valid[c] && dbuf_ready[c]) begin
          d  = c * DIES_PER_CH + int'(dbuf_ce[c*CEW+:CEW]);
          k  = dbuf_kind[c*4+:4];
          st = dbuf_status[c*8+:8];
          if (k == K_PROGRAM || k == K_ERASE) begin
            if (!pe_out[d]) chk_fail($sformatf("%m: program or erase done of die %0d not sent", d));
            if (held[d]) chk_fail($sformatf("%m: done of die %0d while suspended", d));
            pe_out[d] <= 1'b0;
            wdr[d]    <= 1'b0;
          end
          if (k == K_SUSPEND) begin
            if (sw_out[d] == 0) chk_fail($sformatf("%m: suspend done of die %0d not sent", d));
            sw_out[d] <= sw_out[d] - 1;
            if (st == S_ABORTED) begin
              // withdrawn: not the operation's one suspend, no event
              susp_dec[d] <= 1'b0;
              wdr[d]      <= 1'b1;
              wdr_new[d]  <= 1'b1;
            end else begin
              if (!dbuf_susp_done[c] && st == S_OK) held[d] <= 1'b1;
              ev_exp   <= 1'b1;
              ev_die   <= d[$clog2(NDIE)-1:0];
              ev_cross <= dbuf_susp_done[c];
            end
          end
          if (k == K_RESUME) begin
            if (rw_out[d] == 0) chk_fail($sformatf("%m: resume done of die %0d not sent", d));
            rw_out[d] <= rw_out[d] - 1;
          end
        end
      end
      // the done of an operation whose suspend was withdrawn goes to that operation's entry
      if (dn_acc && !dn_sub && (dn_kind == K_PROGRAM || dn_kind == K_ERASE) && wdr[dn_die] &&
          dn_entry != sp_ent[dn_die])
        chk_fail($sformatf(
                 "%m: die %0d: done after a withdrawn suspend for entry %0d, not %0d",
                 dn_die,
                 dn_entry,
                 sp_ent[dn_die]
                 ));
    end
  end

  a_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      sd_perf_susp_valid == ev_exp && (!ev_exp || (sd_perf_susp_die == ev_die &&
                                                   sd_perf_susp_cross == ev_cross)))
  else
    chk_fail($sformatf(
             "%m: suspend event %0b die %0d, expected %0b die %0d",
             sd_perf_susp_valid,
             sd_perf_susp_die,
             ev_exp,
             ev_die
             ));

endmodule

bind bnf_sched bnf_sched_susp_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .CEW        (CEW),
    .CHW        (CHW),
    .EW         (EW)
) u_bnf_sched_susp_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .sd_op_valid       (sd_op_valid),
    .sd_op_ready       (sd_op_ready),
    .sd_op_kind        (sd_op_kind),
    .sd_op_ce          (sd_op_ce),
    .dbuf_valid        (dbuf_valid),
    .dbuf_ready        (dbuf_ready),
    .dbuf_ce           (dbuf_ce),
    .dbuf_kind         (dbuf_kind),
    .dbuf_status       (dbuf_status),
    .dbuf_susp_done    (dbuf_susp_done),
    .dn_acc            (dn_acc),
    .dn_sub            (dn_sub),
    .dn_kind           (dn_kind),
    .dn_die            (dn_die),
    .dn_entry          (dn_entry),
    .d_busy            (d_busy),
    .d_entry           (d_entry),
    .s_held            (s_held),
    .sp_go             (sp_go),
    .ex_aux_res        (ex_aux_res),
    .ex_ch             (ex_ch),
    .ex_ce             (ex_ce),
    .sd_perf_susp_valid(sd_perf_susp_valid),
    .sd_perf_susp_die  (sd_perf_susp_die),
    .sd_perf_susp_cross(sd_perf_susp_cross)
);
