// bf_ctab_race: a code-table write on each cycle around a job's acceptance ("Registers",
// CTAB_DATA; "LDPC codec: formats and algorithms", "Code-table image"; "Register file
// (bnf_regs)", "Code-table window"). For each offset k from -4 to +4, the decoder is idle and
// code 0 loaded; one sparse job on code 0 is offered in cycle v (valid high from v, the decoder
// ready) and a CTAB_DATA write of header word 0 of code 0 with n_b = 0 has its setup phase in
// cycle v + k. The specification makes the write and the acceptance one decision: a job
// accepted up to the write's setup cycle holds the code at the decision, so the write is
// refused (PSLVERR) and the job decodes with the loaded code, as the model predicts; a job
// offered after the setup cycle is accepted only once the write has reached the decoder's
// copies (at least two cycles after its broadcast), so the write is accepted and the job finds
// the code not loaded (ok = 0, iter = 0, flips = 0, no read). The test checks, per offset, the
// offset it reached, PSLVERR, the acceptance cycle against the broadcast, and the result; then
// it restores the header (or clears ERR_STATUS[9]). A job that decodes with the loaded code
// while its write was accepted, or finds the code not loaded while its write was refused, used
// a header that the write's outcome contradicts. +offset=<k> runs offset k alone.
class bnf_bf_test_ctab_race extends bnf_bf_test_base;
  localparam int K_MIN = -4;
  localparam int K_MAX = 4;
  // a broadcast word is in every column-major copy two cycles after its broadcast cycle
  localparam longint CTAB_LAND = 2;

  longint t_setup;  // setup cycle of the CTAB_DATA write
  longint t_offer;  // first cycle the job is offered
  longint t_bcast;  // broadcast cycle of the write
  bit watch_on;
  int unsigned n_refused;
  int unsigned n_taken;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif);
    super.new("bf_ctab_race", ctl, ctab_vif, buf_vif, job_vif, res_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind,
                             output int unsigned nerr);
    c = 0;
    kind = "sparse";
    nerr = $urandom_range(bf_errors(c), 1);
  endfunction

  // Cycles of the write's setup phase, the job's first offer and the broadcast, sampled like the
  // other components (after the falling edge).
  task watch();
    forever begin
      @(negedge ctl.clk);
      #(SAMPLE_DLY);
      if (!watch_on) continue;
      if (t_setup < 0 && apb.vif.psel && !apb.vif.penable && apb.vif.pwrite &&
          apb.vif.paddr == bnf_tb_apb_driver::A_CTAB_DATA)
        t_setup = longint'(ctl.cycle);
      if (t_offer < 0 && job_vif.valid) t_offer = longint'(ctl.cycle);
      if (t_bcast < 0 && apb.rg_vif.wr_valid === 1'b1) t_bcast = longint'(ctl.cycle);
    end
  endtask

  // The CTAB_DATA write of header word 0 with n_b = 0, after `delay` falling edges.
  task write_empty(int unsigned delay, bit expect_err, output bit err);
    string got;
    string want;
    repeat (delay) @(negedge ctl.clk);
    apb.write(bnf_tb_apb_driver::A_CTAB_DATA, codes.img[0][0] & ~(32'h3FF << 16), err);
    n_checks++;
    got  = err ? "refused" : "accepted";
    want = expect_err ? "refused" : "accepted";
    if (err != expect_err)
      fail($sformatf(
           "offset %0d: header word 0 with n_b = 0 %s, expected %s", t_setup - t_offer, got, want));
  endtask

  // The job after `delay` falling edges, pushed after the job driver's drive of that edge, so it
  // is offered from the next falling edge on (as the write's setup phase starts at its first).
  task offer_job(int unsigned delay);
    repeat (delay) begin
      @(negedge ctl.clk);
      #(CHECK_DLY);
    end
    fill(n_made + 1);
  endtask

  task one_offset(int k);
    bit refuse;
    bit err;  // the write's PSLVERR (write_empty checks it)
    bit [31:0] d;
    bnf_tb_job j;
    bit done;
    refuse = (k >= 0);
    apb_write(bnf_tb_apb_driver::A_CTAB_SEL, 32'h0, 1'b0, "CTAB_SEL, code 0 word 0");
    @(negedge ctl.clk);
    #(CHECK_DLY);
    t_setup = -1;
    t_offer = -1;
    t_bcast = -1;
    watch_on = 1'b1;
    // the job's expectations: the loaded code, or not loaded once the accepted write has landed
    loaded[0] = refuse;
    done = 1'b0;
    fork
      begin
        fork
          write_empty((k > 0) ? k : 0, refuse, err);
          offer_job((k < 0) ? -k : 0);
        join
        done = 1'b1;
      end
    join_none
    while (!done && n_fail == 0) step();
    j = pushed[pushed.size()-1];
    while (n_checked < n_made && n_fail == 0) step();
    watch_on = 1'b0;
    if (n_fail != 0) return;
    n_checks++;
    if (t_setup - t_offer != longint'(k)) begin
      fail($sformatf(
           "setup in cycle %0d, job offered in %0d: offset %0d, the test wanted %0d",
           t_setup,
           t_offer,
           t_setup - t_offer,
           k
           ));
      return;
    end
    n_checks++;
    if (refuse) begin
      n_refused++;
      if (t_bcast >= 0) fail($sformatf("offset %0d: the refused write was broadcast", k));
      if (j.accept_cycle != t_offer)
        fail($sformatf(
             "offset %0d: job offered in cycle %0d to an idle decoder, accepted in %0d",
             k,
             t_offer,
             j.accept_cycle
             ));
      apb_read(bnf_tb_apb_driver::A_ERR_STATUS, d);
      n_checks++;
      if (!d[bnf_tb_apb_driver::ERR_CTAB_REFUSED])
        fail($sformatf("offset %0d: ERR_STATUS %h without the refused-write bit", k, d));
      apb_write(bnf_tb_apb_driver::A_ERR_STATUS, 32'(1) << bnf_tb_apb_driver::ERR_CTAB_REFUSED,
                1'b0, "ERR_STATUS clear");
    end else begin
      n_taken++;
      if (t_bcast < 0 || j.accept_cycle < t_bcast + CTAB_LAND)
        fail($sformatf(
             "offset %0d: job accepted in cycle %0d, the write broadcast in %0d (lands in %0d)",
             k,
             j.accept_cycle,
             t_bcast,
             t_bcast + CTAB_LAND
             ));
      // the real header again
      apb_write(bnf_tb_apb_driver::A_CTAB_SEL, 32'h0, 1'b0, "CTAB_SEL, code 0 word 0");
      apb_write(bnf_tb_apb_driver::A_CTAB_DATA, codes.img[0][0], 1'b0, "header word 0 of code 0");
      repeat (CTAB_SETTLE) @(negedge ctl.clk);
      loaded[0] = 1'b1;
    end
    if (verbose != 0)
      $display(
          "INFO: %s: offset %0d: setup %0d, offer %0d, accepted %0d, broadcast %0d",
          name,
          k,
          t_setup,
          t_offer,
          j.accept_cycle,
          t_bcast
      );
    progress();
  endtask

  virtual task body();
    int k_lo = K_MIN;
    int k_hi = K_MAX;
    set_stalls(0, 1);
    window = 1;
    start();
    if (n_fail != 0) return;
    if (apb == null) begin
      fail("no APB driver: the tb top has no register file");
      return;
    end
    // Code 0 through the register file as firmware loads it: the register file decides header
    // word 0 with the words 1 and 2 written before it, so the restored header passes the
    // code-table rule only after such a load.
    ctab_load_apb(0);
    if (n_fail != 0) return;
    fork
      watch();
    join_none
    if ($value$plusargs("offset=%d", k_lo)) k_hi = k_lo;
    for (int k = k_lo; k <= k_hi && n_fail == 0; k++) begin
      wait_idle(20);
      one_offset(k);
    end
    if (n_fail == 0) run_jobs(2);
    $display("INFO: %s: %0d offsets: %0d writes refused, %0d accepted", name, k_hi - k_lo + 1,
             n_refused, n_taken);
    report();
  endtask
endclass
