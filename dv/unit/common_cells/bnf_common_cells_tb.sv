// bnf_common_cells_tb: top of the common-cell unit tests, one build for all of them.
//
// +test=<name> selects the test (see the case below); the others stay idle. A 500 MHz clock
// (2,000 ps period) drives every test. A cycle watchdog fails a hung test; the first checker or
// test error ends the run with its TEST FAILED line.
module bnf_common_cells_tb;

  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic  clk;
  string name;
  // One start per test, in the order of the case below.
  localparam int TESTS = 22;
  logic [TESTS-1:0] start;

  initial begin
    clk = 1'b0;
    forever #1000 clk = ~clk;
  end

  initial begin
    start = '0;
    if (!$value$plusargs("test=%s", name)) name = "";
    case (name)
      "crc32_dw8": start[0] = 1'b1;
      "crc32_dw16": start[1] = 1'b1;
      "crc32_dw24": start[2] = 1'b1;
      "crc32_dw128": start[3] = 1'b1;
      "prbs_w1": start[4] = 1'b1;
      "prbs_w16": start[5] = 1'b1;
      "prbs_w128": start[6] = 1'b1;
      "rotator_z128_e1": start[7] = 1'b1;
      "rotator_z32_e3": start[8] = 1'b1;
      "rotator_z2_e1": start[9] = 1'b1;
      "ram": start[10] = 1'b1;
      "fifo_sync_w8_d4": start[11] = 1'b1;
      "fifo_sync_w5_d2": start[12] = 1'b1;
      "arb_rr_n5": start[13] = 1'b1;
      "arb_rr_n2": start[14] = 1'b1;
      "arb_prio_n7": start[15] = 1'b1;
      "credit_cnt_m5": start[16] = 1'b1;
      "popcount_w100": start[17] = 1'b1;
      "or_tree_w100_f4": start[18] = 1'b1;
      "sync_pulse_s2": start[19] = 1'b1;
      "rst_sync_s3": start[20] = 1'b1;
      "clk_gate": start[21] = 1'b1;
      default: begin
        $display("TEST FAILED: %s: unknown test (give +test=<name>)", name);
        $fatal(1);
      end
    endcase
  end

  // Cycle watchdog and fail-fast on the first error.
  initial begin
    static longint cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (bnf_cc_result::errors != 0 || bnf_chk_pkg::chk_errors != 0) begin
        bnf_cc_result::finish(name);
      end
      if (cycles > WATCHDOG_CYCLES) begin
        bnf_cc_result::fail($sformatf("watchdog: no result after %0d cycles", cycles));
        bnf_cc_result::finish(name);
      end
    end
  end

  bnf_cc_crc32_test #(
      .DW(8)
  ) u_crc32_dw8 (
      .clk  (clk),
      .start(start[0])
  );
  bnf_cc_crc32_test #(
      .DW(16)
  ) u_crc32_dw16 (
      .clk  (clk),
      .start(start[1])
  );
  bnf_cc_crc32_test #(
      .DW(24)
  ) u_crc32_dw24 (
      .clk  (clk),
      .start(start[2])
  );
  bnf_cc_crc32_test #(
      .DW(128)
  ) u_crc32_dw128 (
      .clk  (clk),
      .start(start[3])
  );
  bnf_cc_prbs_test #(
      .W(1)
  ) u_prbs_w1 (
      .clk  (clk),
      .start(start[4])
  );
  bnf_cc_prbs_test #(
      .W(16)
  ) u_prbs_w16 (
      .clk  (clk),
      .start(start[5])
  );
  bnf_cc_prbs_test #(
      .W(128)
  ) u_prbs_w128 (
      .clk  (clk),
      .start(start[6])
  );
  bnf_cc_rotator_test #(
      .Z_MAX (128),
      .ELEM_W(1)
  ) u_rotator_z128 (
      .clk  (clk),
      .start(start[7])
  );
  bnf_cc_rotator_test #(
      .Z_MAX (32),
      .ELEM_W(3)
  ) u_rotator_z32 (
      .clk  (clk),
      .start(start[8])
  );
  bnf_cc_rotator_test #(
      .Z_MAX (2),
      .ELEM_W(1)
  ) u_rotator_z2 (
      .clk  (clk),
      .start(start[9])
  );
  bnf_cc_ram_test #(
      .NAME("ram")
  ) u_ram (
      .clk  (clk),
      .start(start[10])
  );
  bnf_cc_fifo_sync_test #(
      .WIDTH(8),
      .DEPTH(4)
  ) u_fifo_sync_d4 (
      .clk  (clk),
      .start(start[11])
  );
  bnf_cc_fifo_sync_test #(
      .WIDTH(5),
      .DEPTH(2)
  ) u_fifo_sync_d2 (
      .clk  (clk),
      .start(start[12])
  );
  bnf_cc_arb_rr_test #(
      .N(5)
  ) u_arb_rr_n5 (
      .clk  (clk),
      .start(start[13])
  );
  bnf_cc_arb_rr_test #(
      .N(2)
  ) u_arb_rr_n2 (
      .clk  (clk),
      .start(start[14])
  );
  bnf_cc_arb_prio_test #(
      .N(7)
  ) u_arb_prio_n7 (
      .clk  (clk),
      .start(start[15])
  );
  bnf_cc_credit_cnt_test #(
      .MAX (5),
      .INIT(3)
  ) u_credit_cnt (
      .clk  (clk),
      .start(start[16])
  );
  bnf_cc_popcount_test #(
      .W(100),
      .LEAF(8)
  ) u_popcount (
      .clk  (clk),
      .start(start[17])
  );
  bnf_cc_or_tree_test #(
      .W(100),
      .FANIN(4)
  ) u_or_tree (
      .clk  (clk),
      .start(start[18])
  );
  bnf_cc_sync_pulse_test #(
      .STAGES(2)
  ) u_sync_pulse (
      .clk  (clk),
      .start(start[19])
  );
  bnf_cc_rst_sync_test #(
      .STAGES(3)
  ) u_rst_sync (
      .clk  (clk),
      .start(start[20])
  );
  bnf_cc_clk_gate_test u_clk_gate (
      .clk  (clk),
      .start(start[21])
  );

endmodule
