// Unit testbench top of the layered min-sum decoder bnf_ldpc_ms, built once per configuration
// (BNF_CFG_BOOT selects boot-2ch). +test=<name> selects the test: ms_hard, ms_soft,
// ms_shared_column_early_term, ms_first_iter_and_limit, ms_back_to_back, ms_edge_rate, ms_reset,
// ms_settings, ms_ctab_busy, ms_stress, ms_reject, ms_abort, ms_unloaded, ms_sc_unloaded,
// ms_sc_window.
// Expected values come from the reference model (dv/model, DPI-C). The soft-read combiner
// bnf_ldpc_soft sits in front of the decoder as in the block: its port 0 reads the decoder's
// write-back slots (the buffer model of the unit test), ports 1 and 2 two more buffer models;
// ms_sc_unloaded and ms_sc_window feed the decoder from it, with the combiner's pair record;
// every other test from the LLR stream driver (the combiner then gets no job), with a pair
// record that this top forms from its own copy of each code's n_b (header word 0 as last
// broadcast, zero after reset), as the combiner would.
module bnf_ldpc_ms_tb;
  import bnf_codec_tb_cfg_pkg::*;
  import bnf_ms_tb_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  bnf_tb_ctl_if ctl (.clk(clk));
  bnf_tb_ctab_if ctab (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_buf_if bufp (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_hs_if job (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_hs_if res (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_llr_if llr (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  // combiner: job port, read ports 1 and 2, and its LLR output as seen by the decoder
  bnf_tb_hs_if scj (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_buf_if sc1p (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_buf_if sc2p (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_llr_if scl (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bit sc_path = 1'b0;  // the decoder takes the combiner's stream

  logic [NUM_CODES-1:0] ms_code_busy;
  logic [NUM_CODES-1:0] ms_code_reject;
  logic [NUM_CODES-1:0] sc_code_busy;
  logic [NUM_CODES-1:0] rg_ctab_hold;

  // Register file: the code-table port as firmware uses it (CTAB_SEL, CTAB_DATA, CTAB_STATUS,
  // ERR_STATUS), with the unit's code-busy outputs. The unit's broadcast input takes the
  // register file's writes, or the loader's (a test never runs both at once).
  bnf_tb_apb_if apb (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_ctab_if rg_ctab (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  bnf_tb_regs u_regs (
      .clk      (clk),
      .rst_n    (ctl.rst_n),
      .apb      (apb),
      .rg_ctab  (rg_ctab),
      .code_busy(ms_code_busy | sc_code_busy),
      .ctab_hold(rg_ctab_hold)
  );
  logic               ut_ctab_valid;
  logic [ CODE_W-1:0] ut_ctab_code;
  logic [CTAB_AW-1:0] ut_ctab_addr;
  logic [       31:0] ut_ctab_data;
  assign ut_ctab_valid = rg_ctab.wr_valid | ctab.wr_valid;
  assign ut_ctab_code = rg_ctab.wr_valid ? rg_ctab.wr_code : ctab.wr_code;
  assign ut_ctab_addr = rg_ctab.wr_valid ? rg_ctab.wr_addr : ctab.wr_addr;
  assign ut_ctab_data = rg_ctab.wr_valid ? rg_ctab.wr_data : ctab.wr_data;
  assign ctl.code_busy = 4'(ms_code_busy | sc_code_busy);
  assign ctl.code_reject = 4'(ms_code_reject);
  assign res.payload[63:MS_RES_END] = '0;
  // The decoder has only the write handshake of the buffer agent port; the read handshakes of
  // the same buffer model serve the combiner's port 0, as slot 0 of a soft job is the decoder's
  // write-back slot in the block. Outside the combiner test the combiner gets no job and its
  // ports 1 and 2 no data.
  logic               ms_llr_valid;
  logic               ms_llr_ready;
  logic [Z_MAX*3-1:0] ms_llr_data;
  logic               ms_llr_last;
  logic               sc_llr_ready;
  // the pair record as the decoder sees it
  logic               sc_pair_valid;
  logic [        9:0] sc_pair_n_b;
  logic               ms_pair_take;
  logic               ms_pair_valid;
  logic [        9:0] ms_pair_n_b;
  logic [        9:0] tb_n_b        [NUM_CODES];
  always_ff @(posedge clk or negedge ctl.rst_n) begin
    if (!ctl.rst_n) begin
      for (int c = 0; c < NUM_CODES; c++) tb_n_b[c] <= '0;
    end else begin
      for (int c = 0; c < NUM_CODES; c++)
      if (ut_ctab_valid && ut_ctab_addr == '0 && int'(ut_ctab_code) == c)
        tb_n_b[c] <= ut_ctab_data[25:16];
    end
  end
  assign ms_pair_valid = sc_path ? sc_pair_valid : 1'b1;
  assign ms_pair_n_b = sc_path ? sc_pair_n_b :
      tb_n_b[int'(job.payload[MS_JOB_CODE_LSB+:CODE_W]) % NUM_CODES];
  assign ms_llr_valid = sc_path ? scl.valid : llr.valid;
  assign ms_llr_data = sc_path ? scl.data : llr.data;
  assign ms_llr_last = sc_path ? scl.last : llr.last;
  assign llr.ready = !sc_path && ms_llr_ready;
  assign sc_llr_ready = sc_path && ms_llr_ready;
  assign scl.ready = sc_llr_ready;
  assign sc1p.wr_valid = 1'b0;
  assign sc1p.wr_slot = '0;
  assign sc1p.wr_word = '0;
  assign sc1p.wr_data = '0;
  assign sc2p.wr_valid = 1'b0;
  assign sc2p.wr_slot = '0;
  assign sc2p.wr_word = '0;
  assign sc2p.wr_data = '0;
  assign scj.payload[63:SC_JOB_END] = '0;

  bnf_ldpc_ms #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .BR_MAX   (BR_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .CPC      (CPC),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_dut (
      // clock and reset
      .clk             (clk),
      .rst_n           (ctl.rst_n),
      // code-table broadcast
      .ctab_wr_valid   (ut_ctab_valid),
      .ctab_wr_code    (ut_ctab_code),
      .ctab_wr_addr    (ut_ctab_addr),
      .ctab_wr_data    (ut_ctab_data),
      .ctab_hold       (rg_ctab_hold),
      .ms_code_busy    (ms_code_busy),
      .ms_code_reject  (ms_code_reject),
      // configuration
      .cfg_ms_max_iter (ctl.cfg[MS_CFG_MAX_ITER_LSB+:6]),
      .cfg_ms_offset   (ctl.cfg[MS_CFG_OFFSET_LSB+:3]),
      .cfg_ms_hard_mag (ctl.cfg[MS_CFG_HARD_MAG_LSB+:7]),
      .cfg_ms_soft_mag (ctl.cfg[MS_CFG_SOFT_MAG_LSB+:28]),
      // job
      .ms_job_valid    (job.valid),
      .ms_job_ready    (job.ready),
      .ms_job_soft     (job.payload[MS_JOB_SOFT_LSB]),
      .ms_job_wb_slot  (job.payload[MS_JOB_SLOT_LSB+:SLOT_W]),
      .ms_job_code     (job.payload[MS_JOB_CODE_LSB+:CODE_W]),
      .ms_job_ctx      (job.payload[MS_JOB_CTX_LSB+:CTX_W]),
      .sc_pair_valid   (ms_pair_valid),
      .sc_pair_n_b     (ms_pair_n_b),
      .ms_pair_take    (ms_pair_take),
      // abort
      .ms_abort_map    (ctl.abort_map[BUF_SLOTS-1:0]),
      // LLR stream
      .sc_llr_valid    (ms_llr_valid),
      .sc_llr_ready    (ms_llr_ready),
      .sc_llr_data     (ms_llr_data),
      .sc_llr_last     (ms_llr_last),
      // result
      .ms_res_valid    (res.valid),
      .ms_res_ready    (res.ready),
      .ms_res_ctx      (res.payload[MS_RES_CTX_LSB+:CTX_W]),
      .ms_res_ok       (res.payload[MS_RES_OK_LSB]),
      .ms_res_iter     (res.payload[MS_RES_ITER_LSB+:6]),
      .ms_res_abort    (res.payload[MS_RES_ABORT_LSB]),
      .ms_res_lim      (res.payload[MS_RES_LIM_LSB]),
      // buffer write
      .ms_wr_valid     (bufp.wr_valid),
      .ms_wr_ready     (bufp.wr_ready),
      .ms_wr_slot      (bufp.wr_slot),
      .ms_wr_word      (bufp.wr_word),
      .ms_wr_data      (bufp.wr_data),
      // performance counters
      .perf_clear      (ctl.perf_clear),
      .ms_edges_used   (ctl.perf_used),
      .ms_edges_offered(ctl.perf_offered)
  );

  bnf_ldpc_soft #(
      .Z_MAX    (Z_MAX),
      .BC_MAX   (BC_MAX),
      .NUM_CODES(NUM_CODES),
      .AXI_DW   (AXI_DW),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_soft (
      // clock and reset
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      // code-table broadcast and code use
      .ctab_wr_valid (ut_ctab_valid),
      .ctab_wr_code  (ut_ctab_code),
      .ctab_wr_addr  (ut_ctab_addr),
      .ctab_wr_data  (ut_ctab_data),
      .ctab_hold     (rg_ctab_hold),
      .sc_code_busy  (sc_code_busy),
      // job
      .sc_job_valid  (sc_path && scj.valid),
      .sc_job_ready  (scj.ready),
      .sc_job_soft   (scj.payload[SC_JOB_SOFT_LSB]),
      .sc_job_slot0  (scj.payload[SC_JOB_SLOT0_LSB+:SLOT_W]),
      .sc_job_slot1  (scj.payload[SC_JOB_SLOT1_LSB+:SLOT_W]),
      .sc_job_slot2  (scj.payload[SC_JOB_SLOT2_LSB+:SLOT_W]),
      .sc_job_code   (scj.payload[SC_JOB_CODE_LSB+:CODE_W]),
      // pair record
      .sc_pair_valid (sc_pair_valid),
      .sc_pair_n_b   (sc_pair_n_b),
      .ms_pair_take  (sc_path && ms_pair_take),
      // buffer read port sc0
      .sc0_rreq_valid(bufp.rreq_valid),
      .sc0_rreq_ready(bufp.rreq_ready),
      .sc0_rreq_slot (bufp.rreq_slot),
      .sc0_rreq_word (bufp.rreq_word),
      .sc0_rreq_len  (bufp.rreq_len),
      .sc0_rdat_valid(sc_path && bufp.rdat_valid),
      .sc0_rdat_ready(bufp.rdat_ready),
      .sc0_rdat_data (bufp.rdat_data),
      .sc0_rdat_last (bufp.rdat_last),
      // buffer read port sc1
      .sc1_rreq_valid(sc1p.rreq_valid),
      .sc1_rreq_ready(sc1p.rreq_ready),
      .sc1_rreq_slot (sc1p.rreq_slot),
      .sc1_rreq_word (sc1p.rreq_word),
      .sc1_rreq_len  (sc1p.rreq_len),
      .sc1_rdat_valid(sc_path && sc1p.rdat_valid),
      .sc1_rdat_ready(sc1p.rdat_ready),
      .sc1_rdat_data (sc1p.rdat_data),
      .sc1_rdat_last (sc1p.rdat_last),
      // buffer read port sc2
      .sc2_rreq_valid(sc2p.rreq_valid),
      .sc2_rreq_ready(sc2p.rreq_ready),
      .sc2_rreq_slot (sc2p.rreq_slot),
      .sc2_rreq_word (sc2p.rreq_word),
      .sc2_rreq_len  (sc2p.rreq_len),
      .sc2_rdat_valid(sc_path && sc2p.rdat_valid),
      .sc2_rdat_ready(sc2p.rdat_ready),
      .sc2_rdat_data (sc2p.rdat_data),
      .sc2_rdat_last (sc2p.rdat_last),
      // LLR stream to the decoder
      .sc_llr_valid  (scl.valid),
      .sc_llr_ready  (sc_llr_ready),
      .sc_llr_data   (scl.data),
      .sc_llr_last   (scl.last),
      // configuration
      .cfg_soft_llr  (ctl.cfg[MS_CFG_SOFT_LLR_LSB+:24])
  );

  initial begin : main
    string test_name;
    bnf_ms_test_base t;
    bnf_ms_test_hard t_hard;
    bnf_ms_test_soft t_soft;
    bnf_ms_test_shared_column_early_term t_shared;
    bnf_ms_test_first_iter_and_limit t_first;
    bnf_ms_test_back_to_back t_b2b;
    bnf_ms_test_edge_rate t_rate;
    bnf_ms_test_reset t_reset;
    bnf_ms_test_settings t_settings;
    bnf_ms_test_ctab_busy t_ctab_busy;
    bnf_ms_test_stress t_stress;
    bnf_ms_test_reject t_reject;
    bnf_ms_test_abort t_abort;
    bnf_ms_test_unloaded t_unloaded;
    bnf_ms_test_sc_unloaded t_sc_unloaded;
    bnf_ms_test_sc_window t_sc_window;
    // power-up: the reset is asserted with an edge before the first clock edge, so that every
    // asynchronously reset flop (the checkers' included) leaves its random initial state
    ctl.rst_n = 1'b1;
    #(1);
    ctl.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ms_hard";
    case (test_name)
      "ms_hard": begin
        t_hard = new(ctl, ctab, bufp, job, res, llr);
        t = t_hard;
      end
      "ms_soft": begin
        t_soft = new(ctl, ctab, bufp, job, res, llr);
        t = t_soft;
      end
      "ms_shared_column_early_term": begin
        t_shared = new(ctl, ctab, bufp, job, res, llr);
        t = t_shared;
      end
      "ms_first_iter_and_limit": begin
        t_first = new(ctl, ctab, bufp, job, res, llr);
        t = t_first;
      end
      "ms_back_to_back": begin
        t_b2b = new(ctl, ctab, bufp, job, res, llr);
        t = t_b2b;
      end
      "ms_edge_rate": begin
        t_rate = new(ctl, ctab, bufp, job, res, llr);
        t = t_rate;
      end
      "ms_reset": begin
        t_reset = new(ctl, ctab, bufp, job, res, llr);
        t = t_reset;
      end
      "ms_settings": begin
        t_settings = new(ctl, ctab, bufp, job, res, llr);
        t = t_settings;
      end
      "ms_ctab_busy": begin
        t_ctab_busy = new(ctl, ctab, bufp, job, res, llr);
        t = t_ctab_busy;
      end
      "ms_stress": begin
        t_stress = new(ctl, ctab, bufp, job, res, llr);
        t = t_stress;
      end
      "ms_abort": begin
        t_abort = new(ctl, ctab, bufp, job, res, llr);
        t = t_abort;
      end
      "ms_reject": begin
        t_reject = new(ctl, ctab, bufp, job, res, llr);
        t = t_reject;
      end
      "ms_unloaded": begin
        t_unloaded = new(ctl, ctab, bufp, job, res, llr);
        t = t_unloaded;
      end
      "ms_sc_unloaded": begin
        sc_path = 1'b1;
        t_sc_unloaded = new(ctl, ctab, bufp, job, res, llr);
        t_sc_unloaded.attach_sc(scj, sc1p, sc2p, scl);
        t = t_sc_unloaded;
      end
      "ms_sc_window": begin
        sc_path = 1'b1;
        t_sc_window = new(ctl, ctab, bufp, job, res, llr);
        t_sc_window.attach_sc(scj, sc1p, sc2p, scl);
        t = t_sc_window;
      end
      default: begin
        $display("TEST FAILED: %s: no such test", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    // the loader writes only the image words that the unit's address port reaches
    t.loader.aw = $bits(u_dut.ctab_wr_addr);
    t.apb = new(apb, rg_ctab);
    t.run();
  end
endmodule
