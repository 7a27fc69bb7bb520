// bnf_sched_tb: unit testbench top of the die scheduler bnf_sched, built once per configuration
// (BNF_CFG_BOOT selects boot-2ch). +test=<name> selects the test: sched_ordering,
// sched_chains, sched_aging, sched_fairness, sched_staging, sched_reread, sched_reread_order,
// sched_offline, sched_random, sched_reset, sched_susp, sched_susp_cross, sched_susp_limit,
// sched_susp_left, sched_rdfirst, sched_pair, sched_cache, sched_pair_abort, sched_pair_done,
// sched_dep. The common cells inside the unit carry their bound checkers. The result is one
// line, TEST PASSED: <name> or TEST FAILED: <name>: <reason>; a failure ends with $fatal. A
// watchdog on simulated time stops a hung run.
module bnf_sched_tb;
  import bnf_sched_tb_pkg::*;

  logic clk;
  initial clk = 1'b0;
  always #5 clk = ~clk;

  bnf_sched_if #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS)
  ) sif (
      .clk(clk)
  );

  bnf_sched #(
      .NUM_CH     (NUM_CH),
      .DIES_PER_CH(DIES_PER_CH),
      .NUM_PLANES (NUM_PLANES),
      .NUM_TAGS   (NUM_TAGS),
      .BUF_SLOTS  (BUF_SLOTS)
  ) u_dut (
      // clock and reset
      .clk               (clk),
      .rst_n             (sif.rst_n),
      // configuration
      .cfg_enable        (sif.cfg_enable),
      .cfg_mp_en         (sif.cfg_mp_en),
      .cfg_cache_en      (sif.cfg_cache_en),
      .cfg_susp_en       (sif.cfg_susp_en),
      .cfg_pair_hold     (sif.cfg_pair_hold),
      .cfg_age_limit     (sif.cfg_age_limit),
      .cfg_susp_reads    (sif.cfg_susp_reads),
      .cfg_susp_time     (sif.cfg_susp_time),
      // commands from the queue manager
      .qm_cmd_valid      (sif.qm_cmd_valid),
      .qm_cmd_ready      (sif.qm_cmd_ready),
      .qm_cmd_tag        (sif.qm_cmd_tag),
      .qm_cmd_ring       (sif.qm_cmd_ring),
      .qm_cmd_kind       (sif.qm_cmd_kind),
      .qm_cmd_die        (sif.qm_cmd_die),
      .qm_cmd_row        (sif.qm_cmd_row),
      .qm_cmd_cw_start   (sif.qm_cmd_cw_start),
      .qm_cmd_cw_cnt     (sif.qm_cmd_cw_cnt),
      .qm_cmd_code       (sif.qm_cmd_code),
      .qm_cmd_faddr      (sif.qm_cmd_faddr),
      .qm_cmd_fdata      (sif.qm_cmd_fdata),
      .qm_cmd_nopair     (sif.qm_cmd_nopair),
      .qm_cmd_nocache    (sif.qm_cmd_nocache),
      // array operation done to the queue manager
      .sd_done_valid     (sif.sd_done_valid),
      .sd_done_ready     (sif.sd_done_ready),
      .sd_done_tag       (sif.sd_done_tag),
      .sd_done_status    (sif.sd_done_status),
      .sd_done_data      (sif.sd_done_data),
      // staged program codewords from the DMA
      .dh_stg_valid      (sif.dh_stg_valid),
      .dh_stg_ready      (sif.dh_stg_ready),
      .dh_stg_tag        (sif.dh_stg_tag),
      .dh_stg_cw         (sif.dh_stg_cw),
      .dh_stg_slot       (sif.dh_stg_slot),
      .dh_stg_err        (sif.dh_stg_err),
      .dh_stg_sinc       (1'b0),
      // slots of a program that leaves without an operation
      .sd_free_valid     (sif.sd_free_valid),
      .sd_free_ready     (sif.sd_free_ready),
      .sd_free_slot      (sif.sd_free_slot),
      // re-reads from the recovery controller
      .rc_rd_valid       (sif.rc_rd_valid),
      .rc_rd_ready       (sif.rc_rd_ready),
      .rc_rd_tag         (sif.rc_rd_tag),
      .rc_rd_ctx         (sif.rc_rd_ctx),
      .rc_rd_die         (sif.rc_rd_die),
      .rc_rd_row         (sif.rc_rd_row),
      .rc_rd_cw          (sif.rc_rd_cw),
      .rc_rd_code        (sif.rc_rd_code),
      .rc_rd_oset        (sif.rc_rd_oset),
      .rc_rd_soft        (sif.rc_rd_soft),
      .sd_rd_drop_valid  (sif.sd_rd_drop_valid),
      .sd_rd_drop_ready  (sif.sd_rd_drop_ready),
      .sd_rd_drop_ctx    (sif.sd_rd_drop_ctx),
      .sd_rd_drop_status (),
      // abort broadcast
      .qm_abort_valid    (sif.qm_abort_valid),
      .qm_abort_tag      (sif.qm_abort_tag),
      // die operations to the channel sequencers
      .sd_op_valid       (sif.sd_op_valid),
      .sd_op_ready       (sif.sd_op_ready),
      .sd_op_kind        (sif.sd_op_kind),
      .sd_op_ce          (sif.sd_op_ce),
      .sd_op_tag         (sif.sd_op_tag),
      .sd_op_row         (sif.sd_op_row),
      .sd_op_cw_start    (sif.sd_op_cw_start),
      .sd_op_cw_cnt      (sif.sd_op_cw_cnt),
      .sd_op_code        (sif.sd_op_code),
      .sd_op_oset        (sif.sd_op_oset),
      .sd_op_nreads      (sif.sd_op_nreads),
      .sd_op_rctx        (sif.sd_op_rctx),
      .sd_op_rctx_vld    (sif.sd_op_rctx_vld),
      .sd_op_faddr       (sif.sd_op_faddr),
      .sd_op_fdata       (sif.sd_op_fdata),
      .sd_op_slots       (sif.sd_op_slots),
      .sd_op_cache       (sif.sd_op_cache),
      .sd_op_nrow        (sif.sd_op_nrow),
      .sd_op_nrow_vld    (sif.sd_op_nrow_vld),
      .sd_op_mp          (sif.sd_op_mp),
      .sd_op_tag2        (sif.sd_op_tag2),
      .sd_op_row2        (sif.sd_op_row2),
      .sd_op_cw_start2   (sif.sd_op_cw_start2),
      .sd_op_cw_cnt2     (sif.sd_op_cw_cnt2),
      .sd_op_slots2      (sif.sd_op_slots2),
      .cs_ctx_busy       (sif.cs_ctx_busy),
      .sd_rr_wait        (sif.sd_rr_wait),
      .sd_rd_wait        (sif.sd_rd_wait),
      // dones from the channel sequencers
      .cs_done_valid     (sif.cs_done_valid),
      .cs_done_ready     (sif.cs_done_ready),
      .cs_done_ce        (sif.cs_done_ce),
      .cs_done_kind      (sif.cs_done_kind),
      .cs_done_tag       (sif.cs_done_tag),
      .cs_done_tag2      (sif.cs_done_tag2),
      .cs_done_mp        (sif.cs_done_mp),
      .cs_done_status    (sif.cs_done_status),
      .cs_done_data      (sif.cs_done_data),
      .cs_done_offline   (sif.cs_done_offline),
      .cs_done_susp_done (sif.cs_done_susp_done),
      // codeword reports of the recovery controller (the recovery driver)
      .rc_cw_valid       (sif.rc_cw_valid),
      .rc_cw_ready       (sif.rc_cw_ready),
      .rc_cw_tag         (sif.rc_cw_tag),
      // suspend events to the register file
      .sd_perf_susp_valid(sif.sd_perf_susp_valid),
      .sd_perf_susp_die  (sif.sd_perf_susp_die),
      .sd_perf_susp_cross(sif.sd_perf_susp_cross)
  );

  // The done arbiter takes the buffered dones of the done input stage (rule 9); the monitor
  // checks that arbitration there.
  assign sif.dbuf_valid = u_dut.dbuf_valid;
  assign sif.dbuf_ready = u_dut.dbuf_ready;

  initial begin
    string tname;
    bnf_sched_test_base test;
    bnf_sched_test_pair test_pair;
    bnf_sched_test_cache test_cache;
    bnf_sched_test_pair_abort test_pair_abort;
    bnf_sched_test_pair_done test_pair_done;
    bit passed;
    sif.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", tname)) tname = "sched_random";
    case (tname)
      "sched_ordering": begin
        bnf_sched_test_ordering t;
        t = new(tname, sif);
        test = t;
      end
      "sched_chains": begin
        bnf_sched_test_chains t;
        t = new(tname, sif);
        test = t;
      end
      "sched_aging": begin
        bnf_sched_test_aging t;
        t = new(tname, sif);
        test = t;
      end
      "sched_fairness": begin
        bnf_sched_test_fairness t;
        t = new(tname, sif);
        test = t;
      end
      "sched_staging": begin
        bnf_sched_test_staging t;
        t = new(tname, sif);
        test = t;
      end
      "sched_requeue": begin
        bnf_sched_test_requeue t;
        t = new(tname, sif);
        test = t;
      end
      "sched_reread": begin
        bnf_sched_test_reread t;
        t = new(tname, sif);
        test = t;
      end
      "sched_reread_order": begin
        bnf_sched_test_reread_order t;
        t = new(tname, sif);
        test = t;
      end
      "sched_dep": begin
        bnf_sched_test_dep t;
        t = new(tname, sif);
        test = t;
      end
      "sched_offline": begin
        bnf_sched_test_offline t;
        t = new(tname, sif);
        test = t;
      end
      "sched_random": begin
        bnf_sched_test_random t;
        t = new(tname, sif);
        test = t;
      end
      "sched_reset": begin
        bnf_sched_test_reset t;
        t = new(tname, sif);
        test = t;
      end
      "sched_susp": begin
        bnf_sched_test_susp t;
        t = new(tname, sif);
        test = t;
      end
      "sched_susp_cross": begin
        bnf_sched_test_susp_cross t;
        t = new(tname, sif);
        test = t;
      end
      "sched_susp_limit": begin
        bnf_sched_test_susp_limit t;
        t = new(tname, sif);
        test = t;
      end
      "sched_susp_left": begin
        bnf_sched_test_susp_left t;
        t = new(tname, sif);
        test = t;
      end
      "sched_rdfirst": begin
        bnf_sched_test_rdfirst t;
        t = new(tname, sif);
        test = t;
      end
      "sched_pair": begin
        // pairing and chaining: a directed test with its own sequencer (no ordering model)
        test_pair = new(tname, sif);
      end
      "sched_cache": begin
        // chains of one block: directed, on the pairing test's sequencer
        test_cache = new(tname, sif);
        test_pair  = test_cache;
      end
      "sched_pair_abort": begin
        test_pair_abort = new(tname, sif);
        test_pair = test_pair_abort;
      end
      "sched_pair_done": begin
        test_pair_done = new(tname, sif);
        test_pair = test_pair_done;
      end
      default: begin
        $display("TEST FAILED: %s: unknown test", tname);
        $fatal(1, "unknown test %s", tname);
      end
    endcase
    if (test_cache != null) test_cache.run(passed);
    else if (test_pair_abort != null) test_pair_abort.run(passed);
    else if (test_pair_done != null) test_pair_done.run(passed);
    else if (test_pair != null) test_pair.run(passed);
    else test.run(passed);
    if (passed) begin
      $display("TEST PASSED: %s", tname);
      $finish;
    end else begin
      $display("TEST FAILED: %s: %s", tname,
               (test_pair != null) ? test_pair.fail_reason : test.fail_reason);
      $fatal(1, "%s failed", tname);
    end
  end

  // Watchdog on simulated time (a hang inside a cycle).
  initial begin
    #(64'd100_000_000);
    $display("TEST FAILED: watchdog: simulation time limit");
    $fatal(1, "watchdog");
  end

endmodule
