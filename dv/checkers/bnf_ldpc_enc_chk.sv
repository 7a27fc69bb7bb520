// bnf_ldpc_enc_chk: bound checker of bnf_ldpc_enc.
//
// Checks the handshake rules on the job, done, read request, read data and write ports (a
// source holds valid and payload until ready), one job at a time, enc_code_busy equal to the
// running job's code, one read request per job of the specification's word count (none for a
// code that is not loaded), no read data without a request and rdat_last on the last word of
// each request, parity words written in order from word K_b * Z / W with the job's slot and as
// many as M_b * Z / W, done only after the last write, and known control outputs after reset.
module bnf_ldpc_enc_chk #(
    parameter int Z_MAX     = 128,
    parameter int BC_MAX    = 144,
    parameter int BR_MAX    = 14,
    parameter int NUM_CODES = 4,
    parameter int AXI_DW    = 128,
    parameter int CPC       = 2,
    parameter int BUF_SLOTS = 128,
    parameter int NUM_TAGS  = 64
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                  NUM_CODES-1:0] enc_code_busy,
    input logic                                   enc_job_valid,
    input logic                                   enc_job_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] enc_job_slot,
    input logic [                            1:0] enc_job_code,
    input logic [           $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input logic                                   enc_done_valid,
    input logic                                   enc_done_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] enc_done_slot,
    input logic [           $clog2(NUM_TAGS)-1:0] enc_done_tag,
    input logic                                   enc_rreq_valid,
    input logic                                   enc_rreq_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] enc_rreq_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_rreq_word,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_rreq_len,
    input logic                                   enc_rdat_valid,
    input logic                                   enc_rdat_ready,
    input logic [                     AXI_DW-1:0] enc_rdat_data,
    input logic                                   enc_rdat_last,
    input logic                                   enc_wr_valid,
    input logic                                   enc_wr_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] enc_wr_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] enc_wr_word,
    input logic [                     AXI_DW-1:0] enc_wr_data,
    // internal state
    input logic [                            1:0] st,
    input logic                                   hdr_loaded,
    input logic [    $clog2($clog2(Z_MAX)+1)-1:0] hdr_z_log2,
    input logic [           $clog2(BR_MAX+1)-1:0] hdr_m_b,
    input logic [           $clog2(BC_MAX+1)-1:0] hdr_k_b
);

  import bnf_chk_pkg::chk_fail;

  localparam int LOG2_W = $clog2(AXI_DW);
  localparam logic [1:0] ST_IDLE = 2'd0;

  logic active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  wire         job_fire = enc_job_valid && enc_job_ready;
  wire         rreq_fire = enc_rreq_valid && enc_rreq_ready;
  wire         rdat_fire = enc_rdat_valid && enc_rdat_ready;
  wire         wr_fire = enc_wr_valid && enc_wr_ready;

  // Job bookkeeping: expected words, requests and writes of the running job.
  int unsigned job_slot;
  int unsigned job_code;
  bit          job_loaded;
  int unsigned info_words;
  int unsigned par_words;
  int unsigned n_rreq;
  int unsigned n_wr;
  int unsigned req_left                                     [$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      n_rreq <= 0;
      n_wr   <= 0;
      req_left.delete();
    end else begin
      if (job_fire) begin
        job_slot   <= int'(enc_job_slot);
        job_code   <= int'(enc_job_code);
        job_loaded <= hdr_loaded;
        info_words <= int'(hdr_k_b) >> (LOG2_W - int'(hdr_z_log2));
        par_words  <= int'(hdr_m_b) >> (LOG2_W - int'(hdr_z_log2));
        n_rreq     <= 0;
        n_wr       <= 0;
      end
      if (rreq_fire) begin
        n_rreq <= n_rreq + 1;
        if (n_rreq != 0) chk_fail($sformatf("%m: a second read request in one job"));
        if (!job_loaded) chk_fail($sformatf("%m: read request for a code that is not loaded"));
        if (int'(enc_rreq_slot) != job_slot || enc_rreq_word != 0 ||
            int'(enc_rreq_len) + 1 != info_words)
          chk_fail($sformatf(
                   "%m: read request slot %0d word %0d len %0d, expected %0d 0 %0d",
                   enc_rreq_slot,
                   enc_rreq_word,
                   enc_rreq_len,
                   job_slot,
                   info_words - 1
                   ));
        req_left.push_back(int'(enc_rreq_len) + 1);
      end
      if (rdat_fire) begin
        if (req_left.size() == 0) begin
          chk_fail($sformatf("%m: read data without a request"));
        end else begin
          if (enc_rdat_last != (req_left[0] == 1))
            chk_fail($sformatf("%m: rdat_last %0b with %0d words left", enc_rdat_last, req_left[0]
                     ));
          req_left[0] = req_left[0] - 1;
          if (req_left[0] == 0) void'(req_left.pop_front());
        end
      end
      if (wr_fire) begin
        n_wr <= n_wr + 1;
        if (int'(enc_wr_slot) != job_slot || int'(enc_wr_word) != info_words + n_wr)
          chk_fail($sformatf(
                   "%m: write slot %0d word %0d, expected %0d %0d",
                   enc_wr_slot,
                   enc_wr_word,
                   job_slot,
                   info_words + n_wr
                   ));
        if (n_wr >= par_words) chk_fail($sformatf("%m: more than %0d parity writes", par_words));
      end
    end
  end

  // Done: after every parity write (none for a code that is not loaded).
  a_done_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid && !$past(
      enc_done_valid
  ) |-> n_wr == (job_loaded ? par_words : 0) && (!job_loaded || n_rreq == 1))
  else chk_fail($sformatf("%m: done after %0d of %0d parity writes", n_wr, par_words));

  a_done_payload :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid |->
      int'(enc_done_slot) == job_slot)
  else chk_fail($sformatf("%m: done for slot %0d, job slot %0d", enc_done_slot, job_slot));

  // One job at a time.
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enc_job_ready |-> st == ST_IDLE &&
      !enc_done_valid)
  else chk_fail($sformatf("%m: job ready while a job runs"));

  // enc_code_busy: exactly the running job's code.
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      enc_code_busy == ((st != ST_IDLE) ? NUM_CODES'(1) << job_code : '0))
  else
    chk_fail($sformatf("%m: enc_code_busy %b, job code %0d, state %0d", enc_code_busy, job_code, st
             ));

  // Handshake rules: valid and payload held until ready.
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_job_valid && !enc_job_ready |=>
      enc_job_valid && $stable(
      {enc_job_slot, enc_job_code, enc_job_tag}
  ))
  else chk_fail($sformatf("%m: job valid or payload changed before ready"));

  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_done_valid && !enc_done_ready |=>
      enc_done_valid && $stable(
      {enc_done_slot, enc_done_tag}
  ))
  else chk_fail($sformatf("%m: done valid or payload changed before ready"));

  a_rreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_rreq_valid && !enc_rreq_ready |=>
      enc_rreq_valid && $stable(
      {enc_rreq_slot, enc_rreq_word, enc_rreq_len}
  ))
  else chk_fail($sformatf("%m: read request valid or payload changed before ready"));

  a_rdat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_rdat_valid && !enc_rdat_ready |=>
      enc_rdat_valid && $stable(
      {enc_rdat_data, enc_rdat_last}
  ))
  else chk_fail($sformatf("%m: read data valid or payload changed before ready"));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) enc_wr_valid && !enc_wr_ready |=>
      enc_wr_valid && $stable(
      {enc_wr_slot, enc_wr_word, enc_wr_data}
  ))
  else chk_fail($sformatf("%m: write valid or payload changed before ready"));

  a_ctrl_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      {enc_job_ready, enc_done_valid, enc_rreq_valid, enc_rdat_ready, enc_wr_valid, enc_code_busy}
  ))
  else chk_fail($sformatf("%m: unknown value on a control output"));

  a_payload_known :
  assert property (@(posedge clk) active |-> (!enc_done_valid || !$isunknown(
      {enc_done_slot, enc_done_tag}
  )) && (!enc_rreq_valid || !$isunknown(
      {enc_rreq_slot, enc_rreq_word, enc_rreq_len}
  )) && (!enc_wr_valid || !$isunknown(
      {enc_wr_slot, enc_wr_word}
  )))
  else chk_fail($sformatf("%m: unknown payload on a valid output"));

endmodule

bind bnf_ldpc_enc bnf_ldpc_enc_chk #(
    .Z_MAX    (Z_MAX),
    .BC_MAX   (BC_MAX),
    .BR_MAX   (BR_MAX),
    .NUM_CODES(NUM_CODES),
    .AXI_DW   (AXI_DW),
    .CPC      (CPC),
    .BUF_SLOTS(BUF_SLOTS),
    .NUM_TAGS (NUM_TAGS)
) u_bnf_ldpc_enc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .enc_code_busy (enc_code_busy),
    .enc_job_valid (enc_job_valid),
    .enc_job_ready (enc_job_ready),
    .enc_job_slot  (enc_job_slot),
    .enc_job_code  (enc_job_code),
    .enc_job_tag   (enc_job_tag),
    .enc_done_valid(enc_done_valid),
    .enc_done_ready(enc_done_ready),
    .enc_done_slot (enc_done_slot),
    .enc_done_tag  (enc_done_tag),
    .enc_rreq_valid(enc_rreq_valid),
    .enc_rreq_ready(enc_rreq_ready),
    .enc_rreq_slot (enc_rreq_slot),
    .enc_rreq_word (enc_rreq_word),
    .enc_rreq_len  (enc_rreq_len),
    .enc_rdat_valid(enc_rdat_valid),
    .enc_rdat_ready(enc_rdat_ready),
    .enc_rdat_data (enc_rdat_data),
    .enc_rdat_last (enc_rdat_last),
    .enc_wr_valid  (enc_wr_valid),
    .enc_wr_ready  (enc_wr_ready),
    .enc_wr_slot   (enc_wr_slot),
    .enc_wr_word   (enc_wr_word),
    .enc_wr_data   (enc_wr_data),
    .st            (en_st_q),
    .hdr_loaded    (en_hdr_loaded),
    .hdr_z_log2    (en_hdr_zl),
    .hdr_m_b       (en_hdr_mb),
    .hdr_k_b       (en_hdr_kb)
);
