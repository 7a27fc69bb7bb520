// bnf_flash_smoke_hold: checker self-test of the flash smoke test (+HOLD_SELFTEST), included in
// the body of bnf_flash_smoke_tb. Each step holds one port's ready low while its valid is high,
// changes one payload field for one cycle with force and release (valid untouched), and expects
// the bound checker's hold property of that port to fire: the payload half of the "valid and
// payload held until ready" checks, which correct traffic never exercises. Steps: the done port
// (bnf_chseq_chk a_done_hold), the slot reservation port (bnf_chseq_slot_chk a_alloc_hold) and
// the codeword report of the PHY adapter (bnf_phy_adapter_chk). The run passes when every step
// fired and nothing fired outside the fault cycles.

// Number of checker failures so far.
function automatic int chk_count();
  return int'(bnf_chk_pkg::chk_errors);
endfunction

// Checks that the step's fault fired and that nothing fired before it.
function automatic void hold_expect(string step, int n_prev, int base);
  if (n_prev != base)
    fail($sformatf("%s: %0d checker failures before the fault", step, n_prev - base));
  if (chk_count() <= n_prev) fail($sformatf("%s: the hold check did not fire", step));
endfunction

task automatic hold_selftest();
  done_t              d;
  cw_t                c;
  int                 base;
  int                 n_prev;
  logic  [      31:0] v_data;
  logic  [       3:0] v_n;
  logic  [SLOT_W-1:0] v_slot;

  // ------------------------------------------------------------ done port
  base = chk_count();
  force cs_done_ready = 1'b0;
  send_op(OPK_READ_STATUS, 0, 1);
  while (!cs_done_valid) @(posedge clk);
  @(negedge clk);
  n_prev = chk_count();
  v_data = u_chseq.cs_done_data;
  force u_chseq.cs_done_data = ~v_data;
  repeat (2) @(posedge clk);
  @(negedge clk);
  release u_chseq.cs_done_data;
  @(negedge clk);
  hold_expect("done port", n_prev, base);
  base = chk_count();
  release cs_done_ready;
  wait_done(OPK_READ_STATUS, 1, d);

  // ------------------------------------------------------------ slot reservation port
  // The buffer model holds its ready flags low (its own flop, not a force).
  buf_m.ready_pct = 0;
  force ph_cw_ready = 1'b0;
  send_op(OPK_READ, 0, 2, .row(20'h00F00), .cws(0), .cnt(1));
  while (!buf_if.alloc_valid) @(posedge clk);
  @(negedge clk);
  n_prev = chk_count();
  v_n = u_chseq.cs_alloc_n;
  force u_chseq.cs_alloc_n = v_n + 4'd1;
  repeat (2) @(posedge clk);
  @(negedge clk);
  release u_chseq.cs_alloc_n;
  @(negedge clk);
  hold_expect("slot reservation port", n_prev, base);
  base = chk_count();
  buf_m.ready_pct = 70;

  // ------------------------------------------------------------ codeword report port
  while (!ph_cw_valid) @(posedge clk);
  @(negedge clk);
  n_prev = chk_count();
  v_slot = u_phy.ph_cw_slot;
  force u_phy.ph_cw_slot = ~v_slot;
  repeat (2) @(posedge clk);
  @(negedge clk);
  release u_phy.ph_cw_slot;
  @(negedge clk);
  hold_expect("codeword report port", n_prev, base);
  base = chk_count();
  release ph_cw_ready;
  wait_cw(2, 0, c);
  wait_done(OPK_READ, 2, d);
  expect_eq("self-test read: status", d.status, ST_OK);
  repeat (50) @(posedge clk);
  if (chk_count() != base)
    fail($sformatf("%0d checker failures after the faults", chk_count() - base));

  if (fails.size() == 0) begin
    $display("TEST PASSED: %s_hold", TEST_NAME);
    $finish;
  end else begin
    $display("TEST FAILED: %s_hold: %s", TEST_NAME, fails[0]);
    $fatal(1);
  end
endtask
