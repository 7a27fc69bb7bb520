// Unit testbench of the slot-credit pool bnf_buf_pool: three allocators, two free ports, 16
// slots, no pending writes (the free barrier clears at once), AGE_LIMIT 16, a progress reserve
// of 3; the pool's bound checker is bound. +test=deadlock runs bnf_pool_test_deadlock, else
// bnf_pool_test runs.
module bnf_pool_tb;
  localparam int NA = 3;
  localparam int NF = 2;
  localparam int BUF_SLOTS = 16;
  localparam int NWR = 2;
  localparam int PW = 3;
  localparam int AGE_LIMIT = 16;
  localparam int PROG_MAX = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  bnf_pool_tb_if #(
      .NA       (NA),
      .NF       (NF),
      .BUF_SLOTS(BUF_SLOTS)
  ) vif (
      .clk(clk)
  );

  bnf_buf_pool #(
      .NA       (NA),
      .NF       (NF),
      .BUF_SLOTS(BUF_SLOTS),
      .NWR      (NWR),
      .PW       (PW),
      .AGE_LIMIT(AGE_LIMIT),
      .PROG_MAX (PROG_MAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (vif.rst_n),
      .alloc_valid      (vif.alloc_valid),
      .alloc_ready      (vif.alloc_ready),
      .alloc_pool       (vif.alloc_pool),
      .alloc_n          (vif.alloc_n),
      .alloc_prog       (vif.alloc_prog),
      .agnt_valid       (vif.agnt_valid),
      .agnt_slot        (vif.agnt_slot),
      .free_valid       (vif.free_valid),
      .free_ready       (vif.free_ready),
      .free_slot        (vif.free_slot),
      .wr_pend          ({(NWR * PW) {1'b0}}),
      .wr_pop           ({NWR{1'b0}}),
      .cfg_pool_read_min(vif.cfg_pool_read_min),
      .sts_pool_free    (vif.sts_pool_free)
  );

  initial begin : main
    string name;
    if (!$value$plusargs("test=%s", name)) name = "aging";
    if (name == "deadlock") begin
      bnf_pool_test_deadlock t;
      t = new(vif, AGE_LIMIT, PROG_MAX);
      t.run();
    end else begin
      bnf_pool_test t;
      t = new(vif, AGE_LIMIT);
      t.run();
    end
  end
endmodule
