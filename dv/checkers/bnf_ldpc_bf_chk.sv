// bnf_ldpc_bf_chk: bound checker of bnf_ldpc_bf.
//
// Checks the handshake rules on the job, result, read request, read data and write ports, at
// most two jobs held and a result only for a held context, bf_code_busy equal to the codes of
// the held jobs, the read requests of each ingest consecutive from word 0 in requests of
// RQ_WORDS words (the last shorter) covering the specification's word count, fewer only when
// the ingest is aborted, at most RQ_OUT outstanding and none presented anew once the ingest's
// abort is registered, no read data without a request and rdat_last on the last word of each
// request, writes only during a write-back, in order from word 0, at most K_b * Z / W of them
// and all of them before the result, buffer states legal and the ingest and decode buffers in
// their states, the write-back FIFO never written full, and known control outputs after reset.
// Abort: no write-back starts for an aborted decode, an aborted waiting buffer goes to its
// result the next cycle, and a result with abort has ok = 0 and names a context of the abort
// map.
module bnf_ldpc_bf_chk #(
    parameter int Z_MAX          = 128,
    parameter int BC_MAX         = 144,
    parameter int BR_MAX         = 14,
    parameter int NUM_CODES      = 4,
    parameter int AXI_DW         = 128,
    parameter int BF_COL_PER_CYC = 1,
    parameter int BUF_SLOTS      = 128
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                  NUM_CODES-1:0] bf_code_busy,
    input logic                                   bf_job_valid,
    input logic                                   bf_job_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] bf_job_slot,
    input logic [                            1:0] bf_job_code,
    input logic [          $clog2(BUF_SLOTS)-1:0] bf_job_ctx,
    input logic [                  BUF_SLOTS-1:0] bf_abort_map,
    input logic                                   bf_res_valid,
    input logic                                   bf_res_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] bf_res_ctx,
    input logic                                   bf_res_ok,
    input logic                                   bf_res_abort,
    input logic [                            5:0] bf_res_iter,
    input logic [                           15:0] bf_res_flips,
    input logic                                   bf_rreq_valid,
    input logic                                   bf_rreq_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] bf_rreq_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_rreq_word,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_rreq_len,
    input logic                                   bf_rdat_valid,
    input logic                                   bf_rdat_ready,
    input logic [                     AXI_DW-1:0] bf_rdat_data,
    input logic                                   bf_rdat_last,
    input logic                                   bf_wr_valid,
    input logic                                   bf_wr_ready,
    input logic [          $clog2(BUF_SLOTS)-1:0] bf_wr_slot,
    input logic [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] bf_wr_word,
    input logic [                     AXI_DW-1:0] bf_wr_data,
    // internal state
    input logic [                            2:0] bs0,
    input logic [                            2:0] bs1,
    input logic                                   ab0,
    input logic                                   ab1,
    input logic [                            1:0] code0,
    input logic [                            1:0] code1,
    input logic [          $clog2(BUF_SLOTS)-1:0] slot0,
    input logic [          $clog2(BUF_SLOTS)-1:0] slot1,
    input logic                                   hdr_loaded,
    input logic [    $clog2($clog2(Z_MAX)+1)-1:0] hdr_z_log2,
    input logic [           $clog2(BC_MAX+1)-1:0] hdr_n_b,
    input logic [           $clog2(BC_MAX+1)-1:0] hdr_k_b,
    input logic                                   ig_busy,
    input logic                                   ig_buf,
    input logic                                   dc_buf,
    input logic                                   ctl_idle,
    input logic                                   wb_start,
    input logic                                   wb_busy,
    input logic                                   wb_fifo_wr,
    input logic                                   wb_fifo_wr_ready
);

  import bnf_chk_pkg::chk_fail;

  localparam int LOG2_W = $clog2(AXI_DW);
  // Read requests of an ingest ("Bit-flip decoder (bnf_ldpc_bf)", "Ingest").
  localparam int RQ_WORDS = 16;
  localparam int RQ_OUT = 2;
  localparam logic [2:0] BS_FREE = 3'd0;
  localparam logic [2:0] BS_INGEST = 3'd1;
  localparam logic [2:0] BS_WAIT = 3'd3;
  localparam logic [2:0] BS_DECODE = 3'd4;
  localparam logic [2:0] BS_RESULT = 3'd5;

  logic active;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) active <= 1'b0;
    else active <= 1'b1;
  end

  wire job_fire = bf_job_valid && bf_job_ready;
  wire res_fire = bf_res_valid && bf_res_ready;
  wire rreq_fire = bf_rreq_valid && bf_rreq_ready;
  wire rdat_fire = bf_rdat_valid && bf_rdat_ready;
  wire wr_fire = bf_wr_valid && bf_wr_ready;

  // Held jobs by context; words expected from the read requests; write-back words.
  int unsigned held_ctx[$];
  int unsigned rreq_expect[$];  // words of each accepted loaded job, in order
  int unsigned rq_next;  // first word of the head job's next request
  logic ig_busy_prev;
  logic ig_ab;
  int unsigned req_left[$];
  int unsigned wb_words;
  int unsigned wb_kb_words[2];
  int unsigned n_wr;
  bit wb_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_ctx.delete();
      rreq_expect.delete();
      req_left.delete();
      rq_next = 0;
      ig_busy_prev <= 1'b0;
      n_wr    <= 0;
      wb_open <= 1'b0;
    end else begin
      ig_busy_prev <= ig_busy;
      if (req_left.size() + (bf_rreq_valid ? 1 : 0) > RQ_OUT)
        chk_fail($sformatf("%m: %0d read requests outstanding and one presented", req_left.size()));
      // An ingest that ended with requests still due must have been aborted.
      if (ig_busy_prev && !ig_busy && rreq_expect.size() != 0) begin
        if (!(ig_buf ? ab1 : ab0))
          chk_fail($sformatf(
                   "%m: ingest ended after %0d of %0d words requested, not aborted",
                   rq_next,
                   rreq_expect[0]
                   ));
        void'(rreq_expect.pop_front());
        rq_next = 0;
      end
      if (job_fire) begin
        if (held_ctx.size() >= 2) chk_fail($sformatf("%m: a third job accepted"));
        held_ctx.push_back(int'(bf_job_ctx));
        if (hdr_loaded) rreq_expect.push_back(int'(hdr_n_b) >> (LOG2_W - int'(hdr_z_log2)));
        wb_kb_words[(bs0==BS_FREE)?0 : 1] <= int'(hdr_k_b) >> (LOG2_W - int'(hdr_z_log2));
      end
      if (res_fire) begin
        int idx;
        idx = -1;
        foreach (held_ctx[i]) if (held_ctx[i] == int'(bf_res_ctx)) idx = i;
        if (idx < 0) chk_fail($sformatf("%m: result for ctx %0d, which is not held", bf_res_ctx));
        else held_ctx.delete(idx);
      end
      if (rreq_fire) begin
        if (rreq_expect.size() == 0) begin
          chk_fail($sformatf("%m: read request without an ingest"));
        end else begin
          int unsigned n;
          n = rreq_expect[0] - rq_next;
          if (n > RQ_WORDS) n = RQ_WORDS;
          if (int'(bf_rreq_word) != rq_next || int'(bf_rreq_len) + 1 != n)
            chk_fail($sformatf(
                     "%m: read request word %0d len %0d, expected %0d %0d",
                     bf_rreq_word,
                     bf_rreq_len,
                     rq_next,
                     n - 1
                     ));
          rq_next += n;
          if (rq_next >= rreq_expect[0]) begin
            void'(rreq_expect.pop_front());
            rq_next = 0;
          end
        end
        req_left.push_back(int'(bf_rreq_len) + 1);
      end
      if (rdat_fire) begin
        if (req_left.size() == 0) begin
          chk_fail($sformatf("%m: read data without a request"));
        end else begin
          if (bf_rdat_last != (req_left[0] == 1))
            chk_fail($sformatf("%m: rdat_last %0b with %0d words left", bf_rdat_last, req_left[0]));
          req_left[0] = req_left[0] - 1;
          if (req_left[0] == 0) void'(req_left.pop_front());
        end
      end
      if (wb_start) begin
        wb_open  <= 1'b1;
        n_wr     <= 0;
        wb_words <= wb_kb_words[dc_buf];
      end
      if (wr_fire) begin
        n_wr <= n_wr + 1;
        if (!wb_open) chk_fail($sformatf("%m: write outside a write-back"));
        if (int'(bf_wr_word) != n_wr || n_wr >= wb_words)
          chk_fail($sformatf("%m: write of word %0d as write %0d of %0d", bf_wr_word, n_wr, wb_words
                   ));
        if (bf_wr_slot != (dc_buf ? slot1 : slot0))
          chk_fail($sformatf("%m: write to slot %0d, not the decoded job's", bf_wr_slot));
      end
      if (wb_open && !wb_busy && !wb_start) begin
        wb_open <= 1'b0;
        if (n_wr != wb_words)
          chk_fail($sformatf("%m: write-back ended after %0d of %0d words", n_wr, wb_words));
      end
    end
  end

  // Codes of the held jobs.
  logic [NUM_CODES-1:0] busy_exp;
  always_comb begin
    busy_exp = '0;
    if (bs0 != BS_FREE) busy_exp |= NUM_CODES'(1) << code0;
    if (bs1 != BS_FREE) busy_exp |= NUM_CODES'(1) << code1;
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bf_code_busy == busy_exp)
  else chk_fail($sformatf("%m: bf_code_busy %b, expected %b", bf_code_busy, busy_exp));

  a_states :
  assert property (@(posedge clk) disable iff (!rst_n) bs0 <= BS_RESULT && bs1 <= BS_RESULT)
  else chk_fail($sformatf("%m: illegal buffer state %0d %0d", bs0, bs1));

  a_ingest_buf :
  assert property (@(posedge clk) disable iff (!rst_n) ig_busy |->
      (ig_buf ? bs1 : bs0) == BS_INGEST)
  else chk_fail($sformatf("%m: ingest runs into a buffer not in the ingest state"));

  a_decode_buf :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_idle |->
      (dc_buf ? bs1 : bs0) == BS_DECODE)
  else chk_fail($sformatf("%m: decode engine on a buffer not in the decode state"));

  a_one_ingest :
  assert property (@(posedge clk) disable iff (!rst_n) !(bs0 == BS_INGEST && bs1 == BS_INGEST))
  else chk_fail($sformatf("%m: both buffers in the ingest state"));

  a_res_held :
  assert property (@(posedge clk) disable iff (!rst_n) bf_res_valid |->
      (bs0 == BS_RESULT || bs1 == BS_RESULT))
  else chk_fail($sformatf("%m: result valid with no buffer holding a result"));

  // A request is presented anew only while the running ingest's abort is not registered.
  assign ig_ab = ig_busy && (ig_buf ? ab1 : ab0);

  a_abort_no_rreq :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(bf_rreq_valid) |-> !$past(ig_ab))
  else chk_fail($sformatf("%m: read request presented after the ingest's abort"));

  a_abort_no_wb :
  assert property (@(posedge clk) disable iff (!rst_n) wb_start |-> !(dc_buf ? ab1 : ab0))
  else chk_fail($sformatf("%m: write-back started for an aborted decode"));

  a_abort_wait0 :
  assert property (@(posedge clk) disable iff (!rst_n) bs0 == BS_WAIT && ab0 |=> bs0 == BS_RESULT)
  else chk_fail($sformatf("%m: aborted waiting buffer 0 did not go to its result"));

  a_abort_wait1 :
  assert property (@(posedge clk) disable iff (!rst_n) bs1 == BS_WAIT && ab1 |=> bs1 == BS_RESULT)
  else chk_fail($sformatf("%m: aborted waiting buffer 1 did not go to its result"));

  a_abort_res :
  assert property (@(posedge clk) disable iff (!rst_n) bf_res_valid && bf_res_abort |->
      !bf_res_ok && bf_abort_map[bf_res_ctx])
  else chk_fail($sformatf("%m: abort result with ok or for a context not aborted"));

  a_wb_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) wb_fifo_wr |-> wb_fifo_wr_ready)
  else chk_fail($sformatf("%m: write-back FIFO written while full"));

  // Handshake rules.
  a_job_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bf_job_valid && !bf_job_ready |=>
      bf_job_valid && $stable(
      {bf_job_slot, bf_job_code, bf_job_ctx}
  ))
  else chk_fail($sformatf("%m: job valid or payload changed before ready"));

  a_res_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bf_res_valid && !bf_res_ready |=>
      bf_res_valid && $stable(
      {bf_res_ctx, bf_res_ok, bf_res_abort, bf_res_iter, bf_res_flips}
  ))
  else chk_fail($sformatf("%m: result valid or payload changed before ready"));

  a_rreq_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rreq_valid && !bf_rreq_ready |=>
      bf_rreq_valid && $stable(
      {bf_rreq_slot, bf_rreq_word, bf_rreq_len}
  ))
  else chk_fail($sformatf("%m: read request valid or payload changed before ready"));

  a_rdat_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bf_rdat_valid && !bf_rdat_ready |=>
      bf_rdat_valid && $stable(
      {bf_rdat_data, bf_rdat_last}
  ))
  else chk_fail($sformatf("%m: read data valid or payload changed before ready"));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bf_wr_valid && !bf_wr_ready |=>
      bf_wr_valid && $stable(
      {bf_wr_slot, bf_wr_word, bf_wr_data}
  ))
  else chk_fail($sformatf("%m: write valid or payload changed before ready"));

  a_ctrl_known :
  assert property (@(posedge clk) active |-> !$isunknown(
      {
        bf_job_ready,
        bf_res_valid,
        bf_rreq_valid,
        bf_rdat_ready,
        bf_wr_valid,
        bf_code_busy,
        ab0,
        ab1
      }
  ))
  else chk_fail($sformatf("%m: unknown value on a control output"));

  a_payload_known :
  assert property (@(posedge clk) active |-> (!bf_res_valid || !$isunknown(
      {bf_res_ctx, bf_res_ok, bf_res_iter, bf_res_flips}
  )) && (!bf_rreq_valid || !$isunknown(
      {bf_rreq_slot, bf_rreq_word, bf_rreq_len}
  )) && (!bf_wr_valid || !$isunknown(
      {bf_wr_slot, bf_wr_word}
  )))
  else chk_fail($sformatf("%m: unknown payload on a valid output"));

endmodule

bind bnf_ldpc_bf bnf_ldpc_bf_chk #(
    .Z_MAX         (Z_MAX),
    .BC_MAX        (BC_MAX),
    .BR_MAX        (BR_MAX),
    .NUM_CODES     (NUM_CODES),
    .AXI_DW        (AXI_DW),
    .BF_COL_PER_CYC(BF_COL_PER_CYC),
    .BUF_SLOTS     (BUF_SLOTS)
) u_bnf_ldpc_bf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .bf_code_busy    (bf_code_busy),
    .bf_job_valid    (bf_job_valid),
    .bf_job_ready    (bf_job_ready),
    .bf_job_slot     (bf_job_slot),
    .bf_job_code     (bf_job_code),
    .bf_job_ctx      (bf_job_ctx),
    .bf_abort_map    (bf_abort_map),
    .bf_res_valid    (bf_res_valid),
    .bf_res_ready    (bf_res_ready),
    .bf_res_ctx      (bf_res_ctx),
    .bf_res_ok       (bf_res_ok),
    .bf_res_abort    (bf_res_abort),
    .bf_res_iter     (bf_res_iter),
    .bf_res_flips    (bf_res_flips),
    .bf_rreq_valid   (bf_rreq_valid),
    .bf_rreq_ready   (bf_rreq_ready),
    .bf_rreq_slot    (bf_rreq_slot),
    .bf_rreq_word    (bf_rreq_word),
    .bf_rreq_len     (bf_rreq_len),
    .bf_rdat_valid   (bf_rdat_valid),
    .bf_rdat_ready   (bf_rdat_ready),
    .bf_rdat_data    (bf_rdat_data),
    .bf_rdat_last    (bf_rdat_last),
    .bf_wr_valid     (bf_wr_valid),
    .bf_wr_ready     (bf_wr_ready),
    .bf_wr_slot      (bf_wr_slot),
    .bf_wr_word      (bf_wr_word),
    .bf_wr_data      (bf_wr_data),
    .bs0             (bf_bs_q[0]),
    .bs1             (bf_bs_q[1]),
    .ab0             (bf_ab_q[0]),
    .ab1             (bf_ab_q[1]),
    .code0           (bf_code_q[0]),
    .code1           (bf_code_q[1]),
    .slot0           (bf_slot_q[0]),
    .slot1           (bf_slot_q[1]),
    .hdr_loaded      (bf_hdr_loaded),
    .hdr_z_log2      (bf_hdr_zl),
    .hdr_n_b         (bf_hdr_nb),
    .hdr_k_b         (bf_hdr_kb),
    .ig_busy         (bf_ig_busy),
    .ig_buf          (bf_ig_buf_q),
    .dc_buf          (bf_dc_buf_q),
    .ctl_idle        (bf_ctl_idle),
    .wb_start        (bf_wb_start),
    .wb_busy         (bf_wb_busy),
    .wb_fifo_wr      (u_wb.bw_inflight_q),
    .wb_fifo_wr_ready(u_wb.bw_fifo_wr_ready)
);
