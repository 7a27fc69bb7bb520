// Unit testbench top of the BCH units (bnf_bch_enc, bnf_bch_syn, bnf_bch_eng with bnf_bch_bm
// and bnf_bch_chien), built once per configuration (BNF_CFG_BOOT selects boot-2ch).
// +test=<name> selects the test: bch_units, bch_b2b, bch_reset. Expected values come from the
// vectors that gen_bch_vectors.py wrote with galois (dv/tests/cases/bch_vectors_<cfg>.txt).
module bnf_bch_tb;
  import bnf_bch_tb_cfg_pkg::*;
  import bnf_bch_tb_pkg::*;

  logic clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  bnf_bch_tb_if tb (.clk(clk));

  bnf_bch_enc #(
      .AXI_DW(AXI_DW),
      .T_MAX (T_MAX),
      .K_BITS(K_BITS),
      .WORD_W(WORD_W)
  ) u_enc (
      // clock and reset
      .clk          (clk),
      .rst_n        (tb.rst_n),
      // word stream
      .enc_in_valid (tb.enc_in_valid),
      .enc_in_word  (tb.enc_in_word),
      .enc_in_data  (tb.enc_in_data),
      .enc_in_t     (tb.enc_in_t),
      // parity word
      .enc_par_valid(tb.enc_par_valid),
      .enc_par_ready(tb.enc_par_ready),
      .enc_par_data (tb.enc_par_data),
      .enc_par_t    (tb.enc_par_t)
  );

  bnf_bch_syn #(
      .AXI_DW(AXI_DW),
      .T_MAX (T_MAX),
      .K_BITS(K_BITS),
      .WORD_W(WORD_W)
  ) u_syn (
      // clock and reset
      .clk          (clk),
      .rst_n        (tb.rst_n),
      // word stream
      .syn_in_valid (tb.syn_in_valid),
      .syn_in_word  (tb.syn_in_word),
      .syn_in_data  (tb.syn_in_data),
      .syn_in_t     (tb.syn_in_t),
      // result
      .syn_res_valid(tb.syn_res_valid),
      .syn_res_ready(tb.syn_res_ready),
      .syn_res_nz   (tb.syn_res_nz),
      .syn_res_syn  (tb.syn_res_syn),
      .syn_res_t    (tb.syn_res_t)
  );

  bnf_bch_eng #(
      .AXI_DW (AXI_DW),
      .T_MAX  (T_MAX),
      .K_BITS (K_BITS),
      .P      (CH_P),
      .WORD_W (WORD_W),
      .SLOT_W (SLOT_W),
      .CTX_W  (CTX_W),
      .NUM_SRC(NUM_SRC),
      .Q_DEPTH(4)
  ) u_eng (
      // clock and reset
      .clk          (clk),
      .rst_n        (tb.rst_n),
      // jobs
      .bc_job_valid (tb.job_valid),
      .bc_job_ready (tb.job_ready),
      .bc_job_syn   (tb.job_syn),
      .bc_job_t     (tb.job_t),
      .bc_job_slot  (tb.job_slot),
      .bc_job_ctx   (tb.job_ctx),
      // buffer agent
      .bc_rreq_valid(tb.rreq_valid),
      .bc_rreq_ready(tb.rreq_ready),
      .bc_rreq_slot (tb.rreq_slot),
      .bc_rreq_word (tb.rreq_word),
      .bc_rreq_len  (tb.rreq_len),
      .bc_rdat_valid(tb.rdat_valid),
      .bc_rdat_ready(tb.rdat_ready),
      .bc_rdat_data (tb.rdat_data),
      .bc_rdat_last (tb.rdat_last),
      .bc_wr_valid  (tb.wr_valid),
      .bc_wr_ready  (tb.wr_ready),
      .bc_wr_slot   (tb.wr_slot),
      .bc_wr_word   (tb.wr_word),
      .bc_wr_data   (tb.wr_data),
      // result
      .bc_res_valid (tb.res_valid),
      .bc_res_ready (tb.res_ready),
      .bc_res_ok    (tb.res_ok),
      .bc_res_nerr  (tb.res_nerr),
      .bc_res_slot  (tb.res_slot),
      .bc_res_ctx   (tb.res_ctx),
      .bc_res_src   (tb.res_src),
      // queue status (observed by the top level's status register only)
      .bc_q_count   ()
  );

  // The engine's locator handshake and the search's outputs, observed for the locator check
  // and the measurements.
  assign tb.bm_in_valid  = u_eng.u_bm.bm_in_valid;
  assign tb.bm_in_ready  = u_eng.u_bm.bm_in_ready;
  assign tb.bm_out_valid = u_eng.u_bm.bm_out_valid;
  assign tb.bm_out_ready = u_eng.u_bm.bm_out_ready;
  assign tb.bm_out_loc   = u_eng.u_bm.bm_out_loc;
  assign tb.bm_out_deg   = u_eng.u_bm.bm_out_deg;
  assign tb.bm_out_fail  = u_eng.u_bm.bm_out_fail;
  assign tb.bm_out_slot  = u_eng.u_bm.bm_out_tag[SLOT_W-1:0];
  assign tb.ch_cor_valid = u_eng.u_chien.ch_cor_valid;
  assign tb.ch_res_valid = u_eng.u_chien.ch_res_valid;

  // Hang check.
  always @(posedge clk) begin
    if (tb.cycle > MAX_CYCLES) begin
      $display("TEST FAILED: cycle limit %0d reached", MAX_CYCLES);
      $finish;
    end
  end

  initial begin : main
    string test_name;
    bnf_bch_test_base t;
    bnf_bch_test_units t_units;
    bnf_bch_test_b2b t_b2b;
    bnf_bch_test_reset t_reset;
    // power-up: the reset is asserted with an edge before the first clock edge, so that every
    // asynchronously reset flop (the checkers' included) leaves its random initial state
    tb.rst_n = 1'b1;
    #(1);
    tb.rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bch_units";
    case (test_name)
      "bch_units": begin
        t_units = new(tb);
        t = t_units;
      end
      "bch_b2b": begin
        t_b2b = new(tb);
        t = t_b2b;
      end
      "bch_reset": begin
        t_reset = new(tb);
        t = t_reset;
      end
      default: begin
        $display("TEST FAILED: %s: no such test", test_name);
        $fatal(1, "unknown test");
      end
    endcase
    t.run();
  end
endmodule
