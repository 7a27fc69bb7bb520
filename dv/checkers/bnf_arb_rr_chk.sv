// bnf_arb_rr_chk: bound checker of bnf_arb_rr.
//
// Checks that gnt is one-hot or zero, grants only a requester, grants someone whenever there is
// a request, agrees with gnt_idx, and is the first requester at or after the pointer (from the
// internal pointer mask, which must be a thermometer code); and the fairness bound: a requester
// that keeps requesting sees fewer than N grants to others before its own. The same properties
// are proved in dv/formal.
module bnf_arb_rr_chk #(
    parameter int N = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [        N-1:0] req,
    input logic [        N-1:0] gnt,
    input logic [$clog2(N)-1:0] gnt_idx,
    input logic                 adv,
    input logic [        N-1:0] ar_mask_q
);

  import bnf_chk_pkg::chk_fail;

  // Checking starts at the first reset: before it the state is random.
  logic seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  logic chk_off;
  assign chk_off = !rst_n || !seen_reset;

  int unsigned         wait_grants [N];
  logic                mask_thermo;
  int unsigned         ptr;
  logic        [N-1:0] gnt_ref;

  // Pointer from the mask: ones at and above the pointer; an all-zero mask means pointer 0.
  always_comb begin
    mask_thermo = 1'b0;
    ptr         = 0;
    for (int p = 0; p < N; p++) begin
      if (ar_mask_q == ({N{1'b1}} << p)) begin
        mask_thermo = 1'b1;
        ptr         = p;
      end
    end
    if (ar_mask_q == '0) begin
      mask_thermo = 1'b1;
      ptr         = 0;
    end
  end

  // Reference grant: scan from the pointer, wrapping.
  always_comb begin
    gnt_ref = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (req[(ptr+k)%N]) begin
        gnt_ref = '0;
        gnt_ref[(ptr+k)%N] = 1'b1;
      end
    end
  end

  // Grants to others while a requester keeps requesting.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < N; i++) begin
        wait_grants[i] <= 0;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req[i] || (adv && gnt[i])) begin
          wait_grants[i] <= 0;
        end else if (adv && gnt != '0) begin
          wait_grants[i] <= wait_grants[i] + 1;
        end
      end
    end
  end

  a_onehot0 :
  assert property (@(posedge clk) disable iff (chk_off) $onehot0(gnt))
  else chk_fail($sformatf("%m: gnt %b is not one-hot or zero", gnt));

  a_gnt_to_req :
  assert property (@(posedge clk) disable iff (chk_off) (gnt & ~req) == '0)
  else chk_fail($sformatf("%m: gnt %b outside req %b", gnt, req));

  a_gnt_if_req :
  assert property (@(posedge clk) disable iff (chk_off) (req != '0) == (gnt != '0))
  else chk_fail($sformatf("%m: req %b but gnt %b", req, gnt));

  a_gnt_idx :
  assert property (@(posedge clk) disable iff (chk_off) gnt != '0 |-> gnt == (N'(1) << gnt_idx))
  else chk_fail($sformatf("%m: gnt_idx %0d does not match gnt %b", gnt_idx, gnt));

  a_mask_thermo :
  assert property (@(posedge clk) disable iff (chk_off) mask_thermo)
  else chk_fail($sformatf("%m: pointer mask %b is not a thermometer code", ar_mask_q));

  a_round_robin :
  assert property (@(posedge clk) disable iff (chk_off) gnt == gnt_ref)
  else chk_fail($sformatf("%m: gnt %b, first requester from %0d is %b", gnt, ptr, gnt_ref));

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_no_starvation :
    assert property (@(posedge clk) disable iff (chk_off) wait_grants[i] < N)
    else chk_fail($sformatf("%m: requester %0d passed over %0d times", i, wait_grants[i]));
  end

  a_no_x :
  assert property (@(posedge clk) disable iff (chk_off) !$isunknown({gnt, gnt_idx}))
  else chk_fail($sformatf("%m: unknown gnt or gnt_idx"));

endmodule

bind bnf_arb_rr bnf_arb_rr_chk #(
    .N(N)
) u_bnf_arb_rr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req      (req),
    .gnt      (gnt),
    .gnt_idx  (gnt_idx),
    .adv      (adv),
    .ar_mask_q(ar_mask_q)
);
