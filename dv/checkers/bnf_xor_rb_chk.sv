// bnf_xor_rb_chk: bound checker of bnf_xor_rb (the Cross-die XOR parity page, "Units and
// interfaces", bnf_xor_rb).
//
// At most RB_PAR member reads are in flight, and the member-tag vector holds exactly the tags of
// the member records; a member completion names a member tag; every member tag is returned
// before the rebuild ends; one completion entry per rebuild (rc_taken only while waiting for
// it, once between two starts); a job arrives only while the job register is free; a member
// request is taken only while offered; the reports to the piece tracker and the rebuilt-sector
// releases are held with their payload until taken; control outputs are never unknown.
module bnf_xor_rb_chk #(
    parameter int NUM_TAGS = 64,
    parameter int RB_PAR   = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 2:0] rb_st_q,
    input logic [          RB_PAR-1:0] mb_v_q,
    input logic [        NUM_TAGS-1:0] xr_member_vec,
    input logic                        rb_start,
    input logic                        rj_valid,
    input logic                        rj_full,
    input logic                        mr_valid,
    input logic                        mr_take,
    input logic                        mc_valid,
    input logic [$clog2(NUM_TAGS)-1:0] mc_tag,
    input logic                        rc_taken,
    input logic                        xd_valid,
    input logic                        xd_ready,
    input logic [                 7:0] xd_status,
    input logic                        xc_valid,
    input logic                        xc_ready,
    input logic [                 2:0] xc_cw,
    input logic [                 7:0] xc_status,
    input logic                        xo_valid,
    input logic                        xo_ready,
    input logic [                 2:0] xo_cw,
    input logic                        xa_valid
);

  import bnf_chk_pkg::chk_fail;

  localparam logic [2:0] RB_IDLE = 3'd0;
  localparam logic [2:0] RB_CPL = 3'd7;

  a_par :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      mb_v_q
  ) <= RB_PAR && $countones(
      xr_member_vec
  ) == $countones(
      mb_v_q
  ))
  else
    chk_fail(
        $sformatf(
        "%m: %0d member records, %0d member tags", $countones(mb_v_q), $countones(xr_member_vec)));

  a_mc_member :
  assert property (@(posedge clk) disable iff (!rst_n) mc_valid |-> xr_member_vec[mc_tag])
  else chk_fail($sformatf("%m: member completion of tag %0d, not a member tag", mc_tag));

  a_tags_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rb_st_q == RB_IDLE) |-> (xr_member_vec == '0) && (mb_v_q == '0))
  else chk_fail($sformatf("%m: member tags held with no rebuild in the engine"));

  a_cpl_state :
  assert property (@(posedge clk) disable iff (!rst_n) rc_taken |-> (rb_st_q == RB_CPL))
  else chk_fail($sformatf("%m: completion entry of the rebuild outside its wait"));

  // One completion entry per rebuild.
  int n_cpl;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_cpl <= 0;
    end else begin
      if (rb_start) begin
        if (n_cpl != 0) chk_fail($sformatf("%m: rebuild started before the last one completed"));
        n_cpl <= -1;
      end else if (rc_taken) begin
        if (n_cpl != -1) chk_fail($sformatf("%m: second completion entry of one rebuild"));
        n_cpl <= 0;
      end
    end
  end

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) rj_valid |-> !rj_full)
  else chk_fail($sformatf("%m: rebuild job while the job register is full"));

  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) mr_take |-> mr_valid)
  else chk_fail($sformatf("%m: member request taken while not offered"));

  a_xd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xd_valid && !xd_ready |=> xd_valid && $stable(
      xd_status
  ))
  else chk_fail($sformatf("%m: array result dropped or changed before ready"));

  a_xc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_valid && !xc_ready |=> xc_valid && $stable(
      {xc_cw, xc_status}
  ))
  else chk_fail($sformatf("%m: codeword report dropped or changed before ready"));

  a_xo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xo_valid && !xo_ready |=> xo_valid && $stable(
      xo_cw
  ))
  else chk_fail($sformatf("%m: rebuilt-sector release dropped or changed before ready"));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rb_st_q, mb_v_q, xr_member_vec, rj_full, mr_valid, xd_valid, xc_valid, xo_valid, xa_valid}
  ))
  else chk_fail($sformatf("%m: unknown control output"));

endmodule

bind bnf_xor_rb bnf_xor_rb_chk #(
    .NUM_TAGS(NUM_TAGS),
    .RB_PAR  (RB_PAR)
) u_bnf_xor_rb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rb_st_q      (rb_st_q),
    .mb_v_q       (mb_v_q),
    .xr_member_vec(xr_member_vec),
    .rb_start     (rb_start),
    .rj_valid     (rj_valid),
    .rj_full      (rj_full),
    .mr_valid     (mr_valid),
    .mr_take      (mr_take),
    .mc_valid     (mc_valid),
    .mc_tag       (mc_tag),
    .rc_taken     (rc_taken),
    .xd_valid     (xd_valid),
    .xd_ready     (xd_ready),
    .xd_status    (xd_status),
    .xc_valid     (xc_valid),
    .xc_ready     (xc_ready),
    .xc_cw        (xc_cw),
    .xc_status    (xc_status),
    .xo_valid     (xo_valid),
    .xo_ready     (xo_ready),
    .xo_cw        (xo_cw),
    .xa_valid     (xa_valid)
);
