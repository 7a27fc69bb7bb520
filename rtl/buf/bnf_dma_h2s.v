// bnf_dma_h2s: DMA host to slot (program staging) with CRC-32 insertion.
//
// Function: per job (qm_h2s) allocate cw_cnt slots from the write pool at once, fetch each
//   sector's 2,048 data bytes from daddr + 2048 i and its 32-byte record from maddr + 32 i over
//   AXI (ID 5, INCR bursts of at most 16 beats, never crossing 4 KiB), write the information part
//   (data, 28 metadata bytes, CRC-32 over bytes 0..2075) into the sector's slot, start the
//   encoder and report dh_stg once the encoder is done (bnf_dma_h2s_enc). Two job records
//   overlap.
// Ordering: one AXI ID returns R data in AR order, so a FIFO of burst descriptors names the slot
//   and word of every beat and one CRC engine suffices.
// Errors and abort: an SLVERR/DECERR beat or an abort (a pulse after the job was taken, or the
//   tag table's abort mark looked up once after it was taken) marks the job failed: no more
//   bursts, R beats in flight are drained and discarded, started encodes are waited for, then
//   the slots are freed and one dh_stg with err = 1 is sent.
// Handshakes: valid/ready; dh_ar_* comes from a register (stable until accepted); dh_tt_req
//   is held until dh_tt_gnt, dh_tt_aborted answers one cycle after the grant.
// Latency: an R beat is written to the slot one cycle after it is accepted.
// Stripes (the Cross-die XOR parity page): a member job's slot writes also go to the context
//   store (dh_xa pulse); a parity job waits for the older member of its context in the other
//   record, checks the context's count, and reads the context (dh_xr_req, xs_xr_*) instead of
//   host memory, through the same burst descriptor FIFO, R stage and CRC insertion.
`include "bnf_assert.vh"
module bnf_dma_h2s #(
    parameter integer XOR_CTX   = 4,
    parameter integer NUM_TAGS  = 64,
    parameter integer AXI_DW    = 128,
    parameter integer AXI_AW    = 48,
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // staging job from the queue manager
    input  wire                                   qm_h2s_valid,
    output wire                                   qm_h2s_ready,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_h2s_tag,
    input  wire [                     AXI_AW-1:0] qm_h2s_daddr,
    input  wire [                     AXI_AW-1:0] qm_h2s_maddr,
    input  wire [                            3:0] qm_h2s_cw_cnt,
    input  wire [                            1:0] qm_h2s_code,
    input  wire [                            1:0] qm_h2s_xmode,
    input  wire [                            3:0] qm_h2s_xctx,
    input  wire [                            4:0] qm_h2s_xcnt,
    // buffer agent dh: allocate, write, free
    output wire                                   dh_alloc_valid,
    input  wire                                   dh_alloc_ready,
    output wire                                   dh_alloc_pool,
    output wire [                            3:0] dh_alloc_n,
    input  wire                                   dh_agnt_valid,
    input  wire [          $clog2(BUF_SLOTS)-1:0] dh_agnt_slot,
    output wire                                   dh_wr_valid,
    input  wire                                   dh_wr_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_wr_slot,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_wr_word,
    output wire [                     AXI_DW-1:0] dh_wr_data,
    output wire                                   dh_free_valid,
    input  wire                                   dh_free_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_free_slot,
    // AXI read requester
    output wire                                   dh_ar_valid,
    input  wire                                   dh_ar_ready,
    output wire [                            3:0] dh_ar_id,
    output wire [                     AXI_AW-1:0] dh_ar_addr,
    output wire [                            7:0] dh_ar_len,
    input  wire                                   dh_r_valid,
    output wire                                   dh_r_ready,
    input  wire [                            3:0] dh_r_id,
    input  wire [                     AXI_DW-1:0] dh_r_data,
    input  wire [                            1:0] dh_r_resp,
    input  wire                                   dh_r_last,
    // encoder job and done
    output wire                                   enc_job_valid,
    input  wire                                   enc_job_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] enc_job_slot,
    output wire [                            1:0] enc_job_code,
    output wire [           $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input  wire                                   enc_done_valid,
    output wire                                   enc_done_ready,
    input  wire [          $clog2(BUF_SLOTS)-1:0] enc_done_slot,
    input  wire [           $clog2(NUM_TAGS)-1:0] enc_done_tag,
    // staged codeword report to the scheduler
    output wire                                   dh_stg_valid,
    input  wire                                   dh_stg_ready,
    output wire [           $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    output wire [                            2:0] dh_stg_cw,
    output wire [          $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    output wire                                   dh_stg_err,
    output wire                                   dh_stg_sinc,
    // XOR context store: accumulate pulse, readout request and words
    output wire                                   dh_xa_valid,
    output wire [                            3:0] dh_xa_ctx,
    output wire [                            2:0] dh_xa_sec,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] dh_xa_word,
    output wire [                     AXI_DW-1:0] dh_xa_data,
    output wire                                   dh_xr_req_valid,
    input  wire                                   dh_xr_req_ready,
    output wire [                            3:0] dh_xr_req_ctx,
    output wire [                            2:0] dh_xr_req_sec,
    input  wire                                   xs_xr_valid,
    output wire                                   xs_xr_ready,
    input  wire [                     AXI_DW-1:0] xs_xr_data,
    input  wire                                   xs_xr_last,
    // XOR context state: events (pulses) and levels
    output wire                                   dh_xe_staged,
    output wire [                            3:0] dh_xe_staged_ctx,
    output wire                                   dh_xe_mfail,
    output wire [                            3:0] dh_xe_mfail_ctx,
    output wire [                            1:0] dh_xe_clear,
    output wire [                            7:0] dh_xe_clear_ctx,
    output wire                                   dh_xe_sinc,
    output wire [                            1:0] dh_xrec_live,
    output wire [                            3:0] dh_xrec_mode,
    output wire [                            7:0] dh_xrec_ctx,
    input  wire [                  XOR_CTX*5-1:0] xs_count,
    input  wire [                    XOR_CTX-1:0] xs_broken,
    // abort broadcast
    input  wire                                   qm_abort_valid,
    input  wire [           $clog2(NUM_TAGS)-1:0] qm_abort_tag,
    // tag-table lookup of the abort mark, shared with the slot-to-host half (bnf_dma)
    output wire                                   dh_tt_req,
    input  wire                                   dh_tt_gnt,
    output wire [           $clog2(NUM_TAGS)-1:0] dh_tt_tag,
    input  wire                                   dh_tt_aborted
);
  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  localparam integer W = AXI_DW;
  localparam integer NBY = W / 8;
  localparam integer LNB = $clog2(NBY);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer DATA_WORDS = SECTOR_DATA_BYTES / NBY;
  localparam integer META_BEATS = META_REC_BYTES / NBY;
  localparam integer INFO_WORDS = DATA_WORDS + META_BEATS;
  localparam integer CRC_OFF = SECTOR_CRC_BYTES % NBY;
  localparam integer MAX_OUT = 16;
  localparam integer DW_ = 2 + 3 + WORD_W;
  localparam integer LW = 10;
  localparam [LW-1:0] LEFT_INIT = DATA_WORDS[LW-1:0];
  localparam [LW-1:0] BURST_MAX = 16;
  localparam [7:0] META_LEN = META_BEATS[7:0] - 8'd1;
  localparam [AXI_AW-1:0] META_STEP = {{(AXI_AW - 32) {1'b0}}, META_REC_BYTES};
  localparam [WORD_W-1:0] WORD_META = DATA_WORDS[WORD_W-1:0];
  localparam [WORD_W-1:0] WORD_LAST = INFO_WORDS[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, 1'b1};
  localparam [$clog2(NBY):0] NB_FULL = NBY[$clog2(NBY):0];
  localparam [$clog2(NBY):0] NB_LAST = CRC_OFF[$clog2(NBY):0];
  // Job record states
  localparam [2:0] JR_EMPTY = 3'd0;  // free
  localparam [2:0] JR_ALLOC = 3'd1;  // allocation request pending
  localparam [2:0] JR_GRANT = 3'd2;  // receiving the granted slots
  localparam [2:0] JR_RUN = 3'd3;  // fetching, writing, encoding
  localparam [2:0] JR_CLEAN = 3'd4;  // failed: freeing its slots
  localparam [2:0] JR_REPORT = 3'd5;  // failed: sending dh_stg with err
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_crc_off, CRC_OFF + 4 == NBY)
  `BNF_ELAB_CHECK(g_chk_words, INFO_WORDS <= BC_MAX * Z_MAX / AXI_DW)
  `BNF_ELAB_CHECK(g_chk_xor_ctx, XOR_CTX >= 2 && XOR_CTX <= 16 && (XOR_CTX & (XOR_CTX - 1)) == 0)

  // ---------------------------------------------------------------- declarations
  // Job records (two)
  reg  [                  2:0] jr_st_q         [0:1];
  reg  [                  2:0] jr_st_nxt       [0:1];
  reg  [                  1:0] jr_fail_q;
  reg  [                  1:0] jr_fail_nxt;
  reg  [            TAG_W-1:0] jr_tag_q        [0:1];
  reg  [                  3:0] jr_cnt_q        [0:1];
  reg  [                  1:0] jr_code_q       [0:1];
  reg  [           AXI_AW-1:0] jr_dnext_q      [0:1];
  reg  [           AXI_AW-1:0] jr_mnext_q      [0:1];
  reg  [           SLOT_W-1:0] jr_slot_q       [0:1] [0:7];
  reg  [                  3:0] jr_got_q        [0:1];
  reg  [                  3:0] jr_sec_q        [0:1];
  reg  [                  1:0] jr_meta_q;
  reg  [               LW-1:0] jr_left_q       [0:1];
  reg  [           WORD_W-1:0] jr_word_q       [0:1];
  reg  [                  4:0] jr_bur_q        [0:1];
  reg  [                  3:0] jr_enc_q        [0:1];
  reg  [                  3:0] jr_stg_q        [0:1];
  reg  [                  3:0] jr_freed_q      [0:1];
  reg                          jr_fill_q;
  wire                         jr_fill;
  reg  [                  1:0] jr_abort_hit;
  // Stripe fields of the records
  reg  [                  1:0] jr_xmode_q      [0:1];
  reg  [                  3:0] jr_xctx_q       [0:1];
  reg  [                  4:0] jr_xcnt_q       [0:1];
  reg  [                  1:0] jr_older_q;
  reg  [                  1:0] jr_go_q;
  reg  [                  1:0] jr_sinc_q;
  reg  [                  1:0] jr_xclr_q;
  reg  [                  1:0] jr_is_mem;
  reg  [                  1:0] jr_is_par;
  reg  [                  1:0] x_pwait;
  reg  [                  1:0] x_mwait;
  reg  [                  1:0] x_chk;
  reg  [                  1:0] x_bad;
  reg  [                  1:0] x_clr_fail;
  wire [                 79:0] xs_count16;
  wire [                 15:0] xs_broken16;
  // Context readout request
  reg                          xr_valid_q;
  reg  [                  3:0] xr_ctx_q;
  reg  [                  2:0] xr_sec_q;
  reg                          xr_rec_q;
  wire                         xr_fire;
  wire                         xr_last_req;
  wire                         ar_src;
  wire                         ar_slot_free;
  wire [           WORD_W-1:0] ar_desc_word;
  reg                          sg_sinc_q;
  // Abort-mark lookup: one per record, after its fill
  reg  [                  1:0] lk_pend_q;
  wire                         lk_rec;
  wire                         lk_fire;
  reg                          lk_res_q;
  reg                          lk_res_rec_q;
  reg  [                  1:0] lk_res_abort;
  // Allocation
  reg                          al_rec_q;
  wire                         al_fire;
  // AR generator
  reg                          ar_rec_q;
  reg                          ar_sel;
  reg  [                  1:0] ar_work;
  wire                         ar_load;
  wire                         ar_fire;
  reg                          ar_valid_q;
  reg  [           AXI_AW-1:0] ar_addr_q;
  reg  [                  7:0] ar_len_q;
  wire [           AXI_AW-1:0] ar_gen_addr;
  wire [                 13:0] ar_to4k_bytes;
  wire [               LW-1:0] ar_to4k_beats;
  reg  [               LW-1:0] ar_beats;
  wire [                  7:0] ar_gen_len;
  wire [           WORD_W-1:0] ar_gen_word;
  wire                         ar_credit;
  wire [$clog2(MAX_OUT+1)-1:0] ar_credit_count;
  wire                         ar_desc_ready;
  // R stage
  wire [              DW_-1:0] rs_desc_in;
  wire [              DW_-1:0] rs_desc;
  wire                         rs_desc_valid;
  wire [    $clog2(MAX_OUT):0] rs_desc_count;
  wire                         rs_rec;
  wire                         rs_src;
  wire                         rs_from_ctx;
  wire                         rs_take_ok;
  wire [                W-1:0] rs_data;
  wire                         rs_last;
  wire [                  2:0] rs_sec;
  wire [           WORD_W-1:0] rs_word0;
  reg  [           WORD_W-1:0] rs_beat_q;
  wire [           WORD_W-1:0] rs_word;
  wire                         rs_fire;
  wire                         rs_err;
  wire                         rs_keep;
  wire                         rs_end;
  // Write stage
  reg                          ws_valid_q;
  reg  [           SLOT_W-1:0] ws_slot_q;
  reg  [           WORD_W-1:0] ws_word_q;
  reg  [                W-1:0] ws_data_q;
  reg                          ws_last_q;
  reg                          ws_rec_q;
  reg  [                  2:0] ws_sec_q;
  wire                         ws_fire;
  wire [                 31:0] ws_crc;
  reg  [                W-1:0] ws_data_out;
  // Encoder jobs and staged report (bnf_dma_h2s_enc)
  wire                         ef_wr_ready;
  wire                         ef_drop;
  wire                         ef_rec;
  wire                         ed_fire;
  wire                         eo_hit_rec;
  wire                         sg_load_ok;
  wire                         sg_load_err;
  wire                         sg_err_rec;
  reg  [                  1:0] sg_report_req;
  wire [                  3:0] jr_code_flat;
  wire [          2*TAG_W-1:0] jr_tag_flat;
  // Slot release of failed jobs
  reg                          fr_rec;
  reg                          fr_rec_q;
  reg  [                  1:0] fr_req;
  wire                         fr_fire;
  wire                         fr_any;
  reg  [                  1:0] cl_drained;

  // ---------------------------------------------------------------- job records: fill
  assign qm_h2s_ready = (jr_st_q[jr_fill_q] == JR_EMPTY);
  assign jr_fill      = qm_h2s_valid && qm_h2s_ready;

  // Abort-mark lookup. A job may wait in the queue manager's staging queue while its abort
  // pulse passes; the tag table keeps the mark until the tag is allocated again, which cannot
  // happen before this job's staging has settled. So one lookup of the record's tag, any time
  // after the fill, sees every abort whose pulse came before or in the fill cycle; pulses after
  // the fill are matched against the record's tag directly.
  assign lk_rec       = lk_pend_q[0] ? 1'b0 : 1'b1;
  assign dh_tt_req    = |lk_pend_q;
  assign dh_tt_tag    = jr_tag_q[lk_rec];
  assign lk_fire      = dh_tt_req && dh_tt_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_pend_q    <= 2'b00;
      lk_res_q     <= 1'b0;
      lk_res_rec_q <= 1'b0;
    end else begin
      lk_pend_q[0] <= (jr_fill && !jr_fill_q) || (lk_pend_q[0] && !(lk_fire && !lk_rec));
      lk_pend_q[1] <= (jr_fill && jr_fill_q) || (lk_pend_q[1] && !(lk_fire && lk_rec));
      lk_res_q     <= lk_fire;
      if (lk_fire) begin
        lk_res_rec_q <= lk_rec;
      end
    end
  end

  always @* begin
    lk_res_abort[0] = lk_res_q && !lk_res_rec_q && dh_tt_aborted;
    lk_res_abort[1] = lk_res_q && lk_res_rec_q && dh_tt_aborted;
  end

  // An abort hits a record that has not yet staged its last sector; the cycle that stages the
  // last sector wins over an abort in the same cycle (the scheduler then owns the slots).
  integer a;
  always @* begin
    for (a = 0; a < 2; a = a + 1) begin
      jr_abort_hit[a] = (lk_res_abort[a] || (qm_abort_valid && (jr_tag_q[a] == qm_abort_tag)))
          && (jr_st_q[a] == JR_ALLOC || jr_st_q[a] == JR_GRANT || jr_st_q[a] == JR_RUN)
          && !(sg_load_ok && (eo_hit_rec == a[0]) && (jr_stg_q[a] + 4'd1 == jr_cnt_q[a]));
    end
  end

  // A failed record is drained when none of its bursts, encodes or writes is left.
  integer c;
  always @* begin
    for (c = 0; c < 2; c = c + 1) begin
      cl_drained[c] = (jr_bur_q[c] == 5'd0) && (jr_enc_q[c] == 4'd0)
          && !(ws_valid_q && (ws_rec_q == c[0]));
    end
  end

  // Record state per record.
  integer s;
  always @* begin
    for (s = 0; s < 2; s = s + 1) begin
      jr_st_nxt[s] = jr_st_q[s];
      case (jr_st_q[s])
        JR_EMPTY: begin
          if (jr_fill && (jr_fill_q == s[0])) begin
            jr_st_nxt[s] = JR_ALLOC;
          end
        end
        JR_ALLOC: begin
          if (al_fire && (al_rec_q == s[0])) begin
            jr_st_nxt[s] = JR_GRANT;
          end
        end
        JR_GRANT: begin
          if ((jr_got_q[s] == jr_cnt_q[s]) && !(jr_fail_q[s] && x_pwait[s])) begin
            jr_st_nxt[s] = jr_fail_q[s] ? JR_CLEAN : JR_RUN;
          end
        end
        JR_RUN: begin
          if (sg_load_ok && (eo_hit_rec == s[0]) && (jr_stg_q[s] + 4'd1 == jr_cnt_q[s])) begin
            jr_st_nxt[s] = JR_EMPTY;
          end else if (jr_fail_q[s] && cl_drained[s] && !x_pwait[s]) begin
            jr_st_nxt[s] = JR_CLEAN;
          end
        end
        JR_CLEAN: begin
          if (jr_freed_q[s] == jr_got_q[s]) begin
            jr_st_nxt[s] = JR_REPORT;
          end
        end
        JR_REPORT: begin
          if (sg_load_err && (sg_err_rec == s[0])) begin
            jr_st_nxt[s] = JR_EMPTY;
          end
        end
        default: jr_st_nxt[s] = JR_EMPTY;
      endcase
    end
  end

  // Failure mark: an error beat or an abort; cleared when the record is filled again.
  integer f;
  always @* begin
    for (f = 0; f < 2; f = f + 1) begin
      if (jr_fill && (jr_fill_q == f[0])) begin
        jr_fail_nxt[f] = 1'b0;
      end else begin
        jr_fail_nxt[f] = jr_fail_q[f] || jr_abort_hit[f] || x_bad[f] ||
            (rs_fire && rs_err && (rs_rec == f[0]));
      end
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        jr_st_q[i] <= JR_EMPTY;
      end
      jr_fail_q <= 2'b00;
      jr_fill_q <= 1'b0;
      al_rec_q  <= 1'b0;
      ar_rec_q  <= 1'b0;
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        jr_st_q[i] <= jr_st_nxt[i];
      end
      jr_fail_q <= jr_fail_nxt;
      if (jr_fill) begin
        jr_fill_q <= !jr_fill_q;
      end
      if ((jr_st_q[al_rec_q] == JR_GRANT) && (jr_got_q[al_rec_q] == jr_cnt_q[al_rec_q])) begin
        al_rec_q <= !al_rec_q;
      end
      ar_rec_q <= ar_sel;
    end
  end

  // Record payload, written at fill.
  always @(posedge clk) begin
    if (jr_fill) begin
      jr_tag_q[jr_fill_q]   <= qm_h2s_tag;
      jr_cnt_q[jr_fill_q]   <= qm_h2s_cw_cnt;
      jr_code_q[jr_fill_q]  <= qm_h2s_code;
      jr_xmode_q[jr_fill_q] <= qm_h2s_xmode;
      jr_xctx_q[jr_fill_q]  <= qm_h2s_xctx;
      jr_xcnt_q[jr_fill_q]  <= qm_h2s_xcnt;
    end
  end

  // ---------------------------------------------------------------- stripes
  // Records fill in staging order, so a record filled while the other one is held is the
  // younger. A parity record waits while the other record is an older member of its context,
  // or an older parity of it that has not yet cleared it; a member record issues nothing while
  // the other record is an older parity of its context that has not yet cleared it. Once the
  // wait is over, a parity record compares the context's count and broken flag once.
  assign xs_count16  = {{(80 - XOR_CTX * 5) {1'b0}}, xs_count};
  assign xs_broken16 = {{(16 - XOR_CTX) {1'b0}}, xs_broken};

  integer x;
  always @* begin
    for (x = 0; x < 2; x = x + 1) begin
      jr_is_mem[x] = (jr_xmode_q[x] == XMODE_MEMBER);
      jr_is_par[x] = (jr_xmode_q[x] == XMODE_PARITY);
    end
    for (x = 0; x < 2; x = x + 1) begin
      x_pwait[x] = jr_is_par[x] && jr_older_q[x] && (jr_xctx_q[x] == jr_xctx_q[1-x]) &&
          (jr_is_mem[1-x] || (jr_is_par[1-x] && !jr_xclr_q[1-x]));
      x_mwait[x] = jr_is_mem[x] && jr_older_q[x] && (jr_xctx_q[x] == jr_xctx_q[1-x]) &&
          jr_is_par[1-x] && !jr_xclr_q[1-x];
      x_chk[x] = (jr_st_q[x] == JR_RUN) && jr_is_par[x] && !jr_fail_q[x] && !x_pwait[x] &&
          !jr_go_q[x];
      x_bad[x] = x_chk[x] && (xs_broken16[jr_xctx_q[x]] ||
          (xs_count16[jr_xctx_q[x]*5+:5] != jr_xcnt_q[x]));
      // A parity record that fails before its last context read clears the context as it
      // leaves RUN (or GRANT) for CLEAN.
      x_clr_fail[x] = jr_is_par[x] && !jr_xclr_q[x] && (jr_st_nxt[x] == JR_CLEAN) &&
          (jr_st_q[x] != JR_CLEAN);
    end
  end

  assign xr_fire     = xr_valid_q && dh_xr_req_ready;
  assign xr_last_req = xr_fire && ({1'b0, xr_sec_q} + 4'd1 == jr_cnt_q[xr_rec_q]);

  integer o;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jr_older_q <= 2'b00;
      jr_go_q    <= 2'b00;
      jr_sinc_q  <= 2'b00;
      jr_xclr_q  <= 2'b00;
    end else begin
      for (o = 0; o < 2; o = o + 1) begin
        if (jr_fill && (jr_fill_q == o[0])) begin
          jr_older_q[o] <= (jr_st_nxt[1-o] != JR_EMPTY);
          jr_go_q[o]    <= 1'b0;
          jr_sinc_q[o]  <= 1'b0;
          jr_xclr_q[o]  <= 1'b0;
        end else begin
          if (jr_st_nxt[1-o] == JR_EMPTY) begin
            jr_older_q[o] <= 1'b0;
          end
          if (x_chk[o] && !x_bad[o]) begin
            jr_go_q[o] <= 1'b1;
          end
          if (x_bad[o]) begin
            jr_sinc_q[o] <= 1'b1;
          end
          if ((xr_last_req && (xr_rec_q == o[0])) || x_clr_fail[o]) begin
            jr_xclr_q[o] <= 1'b1;
          end
        end
      end
    end
  end

  assign dh_xe_clear[0] = (xr_last_req && !xr_rec_q) || x_clr_fail[0];
  assign dh_xe_clear[1] = (xr_last_req && xr_rec_q) || x_clr_fail[1];
  assign dh_xe_clear_ctx = {jr_xctx_q[1], jr_xctx_q[0]};
  assign dh_xe_sinc = |x_bad;
  assign dh_xe_staged       = sg_load_ok && jr_is_mem[eo_hit_rec] &&
      (jr_stg_q[eo_hit_rec] + 4'd1 == jr_cnt_q[eo_hit_rec]);
  assign dh_xe_staged_ctx = jr_xctx_q[eo_hit_rec];
  assign dh_xe_mfail = sg_load_err && jr_is_mem[sg_err_rec];
  assign dh_xe_mfail_ctx = jr_xctx_q[sg_err_rec];
  assign dh_xrec_live[0] = (jr_st_q[0] != JR_EMPTY);
  assign dh_xrec_live[1] = (jr_st_q[1] != JR_EMPTY);
  assign dh_xrec_mode = {jr_xmode_q[1], jr_xmode_q[0]};
  assign dh_xrec_ctx = {jr_xctx_q[1], jr_xctx_q[0]};

  // Member words go to the context store as they are written to the slot.
  assign dh_xa_valid = ws_fire && jr_is_mem[ws_rec_q];
  assign dh_xa_ctx = jr_xctx_q[ws_rec_q];
  assign dh_xa_sec = ws_sec_q;
  assign dh_xa_word = ws_word_q;
  assign dh_xa_data = ws_data_out;

  // The STRIPE_INCOMPLETE mark of the staging report, loaded with the report register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_sinc_q <= 1'b0;
    end else if (sg_load_ok || sg_load_err) begin
      sg_sinc_q <= sg_load_err && jr_sinc_q[sg_err_rec];
    end
  end

  assign dh_stg_sinc = sg_sinc_q;

  // Granted slots, in grant order (sector i in slot[i]).
  always @(posedge clk) begin
    if (dh_agnt_valid) begin
      jr_slot_q[al_rec_q][jr_got_q[al_rec_q][2:0]] <= dh_agnt_slot;
    end
  end

  // ---------------------------------------------------------------- allocation
  assign dh_alloc_valid = (jr_st_q[al_rec_q] == JR_ALLOC);
  assign dh_alloc_pool  = 1'b1;
  assign dh_alloc_n     = jr_cnt_q[al_rec_q];
  assign al_fire        = dh_alloc_valid && dh_alloc_ready;

  // ---------------------------------------------------------------- AR generator
  // Stay on the current record while it has bursts to issue, else take the other one.
  integer w;
  always @* begin
    for (w = 0; w < 2; w = w + 1) begin
      ar_work[w] = (jr_st_q[w] == JR_RUN) && !jr_fail_q[w] && (jr_sec_q[w] < jr_cnt_q[w]) &&
          (jr_is_par[w] ? jr_go_q[w] : !x_mwait[w]);
    end
    ar_sel = ar_work[ar_rec_q] ? ar_rec_q : (ar_work[!ar_rec_q] ? !ar_rec_q : ar_rec_q);
  end

  // Next burst of the selected record: data bursts up to 16 beats and the 4 KiB boundary, then
  // the metadata record.
  assign ar_gen_addr   = jr_meta_q[ar_sel] ? jr_mnext_q[ar_sel] : jr_dnext_q[ar_sel];
  assign ar_to4k_bytes = 14'h1000 - {2'b00, ar_gen_addr[11:0]};
  assign ar_to4k_beats = ar_to4k_bytes[LNB+:LW];

  always @* begin
    ar_beats = BURST_MAX;
    if (jr_left_q[ar_sel] < ar_beats) begin
      ar_beats = jr_left_q[ar_sel];
    end
    if (ar_to4k_beats < ar_beats) begin
      ar_beats = ar_to4k_beats;
    end
  end

  assign ar_gen_len   = jr_meta_q[ar_sel] ? META_LEN : (ar_beats[7:0] - 8'd1);
  assign ar_gen_word  = jr_meta_q[ar_sel] ? WORD_META : jr_word_q[ar_sel];
  // A parity record's "burst" is one context read of a whole sector (dh_xr_req).
  assign ar_src       = jr_is_par[ar_sel];
  assign ar_slot_free = ar_src ? (!xr_valid_q || xr_fire) : (!ar_valid_q || ar_fire);
  assign ar_load      = ar_slot_free && ar_work[ar_sel] && ar_credit && ar_desc_ready;
  assign ar_fire      = ar_valid_q && dh_ar_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      xr_valid_q <= 1'b0;
    end else begin
      if (ar_load && !ar_src) begin
        ar_valid_q <= 1'b1;
      end else if (ar_fire) begin
        ar_valid_q <= 1'b0;
      end
      if (ar_load && ar_src) begin
        xr_valid_q <= 1'b1;
      end else if (xr_fire) begin
        xr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load && !ar_src) begin
      ar_addr_q <= ar_gen_addr;
      ar_len_q  <= ar_gen_len;
    end
    if (ar_load && ar_src) begin
      xr_ctx_q <= jr_xctx_q[ar_sel];
      xr_sec_q <= jr_sec_q[ar_sel][2:0];
      xr_rec_q <= ar_sel;
    end
  end

  assign dh_xr_req_valid = xr_valid_q;
  assign dh_xr_req_ctx   = xr_ctx_q;
  assign dh_xr_req_sec   = xr_sec_q;

  assign dh_ar_valid = ar_valid_q;
  assign dh_ar_id    = AXID_DMA_RD0;
  assign dh_ar_addr  = ar_addr_q;
  assign dh_ar_len   = ar_len_q;

  // Per-record fetch position: running data and metadata addresses, sector, beats left.
  integer p;
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (jr_fill && (jr_fill_q == p[0])) begin
        jr_dnext_q[p] <= qm_h2s_daddr;
        jr_mnext_q[p] <= qm_h2s_maddr;
        jr_sec_q[p]   <= 4'd0;
        jr_meta_q[p]  <= 1'b0;
        jr_left_q[p]  <= LEFT_INIT;
        jr_word_q[p]  <= {WORD_W{1'b0}};
      end else if (ar_load && (ar_sel == p[0])) begin
        if (jr_is_par[p]) begin
          jr_sec_q[p] <= jr_sec_q[p] + 4'd1;
        end else if (jr_meta_q[p]) begin
          jr_mnext_q[p] <= jr_mnext_q[p] + META_STEP;
          jr_sec_q[p]   <= jr_sec_q[p] + 4'd1;
          jr_meta_q[p]  <= 1'b0;
          jr_left_q[p]  <= LEFT_INIT;
          jr_word_q[p]  <= {WORD_W{1'b0}};
        end else begin
          jr_dnext_q[p] <= jr_dnext_q[p] + {{(AXI_AW - LW - LNB) {1'b0}}, ar_beats, {LNB{1'b0}}};
          jr_left_q[p]  <= jr_left_q[p] - ar_beats;
          jr_word_q[p]  <= jr_word_q[p] + ar_beats[WORD_W-1:0];
          jr_meta_q[p]  <= (jr_left_q[p] == ar_beats);
        end
      end
    end
  end

  bnf_credit_cnt #(
      .MAX (MAX_OUT),
      .INIT(MAX_OUT)
  ) u_ar_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .take (ar_load),
      .give (rs_end),
      .count(ar_credit_count),
      .avail(ar_credit)
  );

  // ---------------------------------------------------------------- burst descriptors, R stage
  assign ar_desc_word = ar_src ? {WORD_W{1'b0}} : ar_gen_word;
  assign rs_desc_in   = {ar_src, ar_sel, jr_sec_q[ar_sel][2:0], ar_desc_word};

  bnf_fifo_sync #(
      .WIDTH(DW_),
      .DEPTH(MAX_OUT)
  ) u_desc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ar_load),
      .wr_ready(ar_desc_ready),
      .wr_data (rs_desc_in),
      .rd_valid(rs_desc_valid),
      .rd_ready(rs_end),
      .rd_data (rs_desc),
      .count   (rs_desc_count)
  );

  // The head descriptor names the source of the R stage's next beat: AXI R or the context
  // store. Beats of the other source wait (AXI R beats only ever belong to later bursts).
  assign rs_src      = rs_desc[DW_-1];
  assign rs_rec      = rs_desc[DW_-2];
  assign rs_sec      = rs_desc[WORD_W+:3];
  assign rs_word0    = rs_desc[WORD_W-1:0];
  assign rs_word     = rs_word0 + rs_beat_q;
  assign rs_from_ctx = rs_desc_valid && rs_src;
  assign rs_take_ok  = !ws_valid_q || ws_fire;
  assign dh_r_ready  = rs_take_ok && !rs_from_ctx;
  assign xs_xr_ready = rs_take_ok && rs_from_ctx;
  assign rs_fire     = (dh_r_valid && dh_r_ready) || (xs_xr_valid && xs_xr_ready);
  assign rs_data     = rs_from_ctx ? xs_xr_data : dh_r_data;
  assign rs_last     = rs_from_ctx ? xs_xr_last : dh_r_last;
  assign rs_err      = !rs_from_ctx && dh_r_resp[1];
  assign rs_keep     = rs_fire && !rs_err && !jr_fail_q[rs_rec];
  assign rs_end      = rs_fire && rs_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_beat_q <= {WORD_W{1'b0}};
    end else if (rs_end) begin
      rs_beat_q <= {WORD_W{1'b0}};
    end else if (rs_fire) begin
      rs_beat_q <= rs_beat_q + {{(WORD_W - 1) {1'b0}}, 1'b1};
    end
  end

  // CRC over bytes 0..2075 of the sector; word 0 restarts it.
  bnf_crc32 #(
      .DW(W)
  ) u_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (rs_keep && (rs_word == {WORD_W{1'b0}})),
      .en    (rs_keep),
      .nbytes((rs_word == WORD_LAST) ? NB_LAST : NB_FULL),
      .data  (rs_data),
      .crc   (ws_crc)
  );

  // ---------------------------------------------------------------- write stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_valid_q <= 1'b0;
    end else if (rs_keep) begin
      ws_valid_q <= 1'b1;
    end else if (ws_fire) begin
      ws_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rs_keep) begin
      ws_slot_q <= jr_slot_q[rs_rec][rs_sec];
      ws_word_q <= rs_word;
      ws_data_q <= rs_data;
      ws_last_q <= (rs_word == WORD_LAST);
      ws_rec_q  <= rs_rec;
      ws_sec_q  <= rs_sec;
    end
  end

  // The last information word carries the CRC in bytes 2076..2079; the CRC register is final
  // while that word sits here (it absorbed the word's bytes when the word was loaded).
  always @* begin
    ws_data_out = ws_data_q;
    if (ws_last_q) begin
      ws_data_out[CRC_OFF*8+:32] = ws_crc;
    end
  end

  // The last word waits for room in the encoder job FIFO (that room only shrinks on this write).
  assign dh_wr_valid = ws_valid_q && (!ws_last_q || ef_wr_ready);
  assign dh_wr_slot  = ws_slot_q;
  assign dh_wr_word  = ws_word_q;
  assign dh_wr_data  = ws_data_out;
  assign ws_fire     = dh_wr_valid && dh_wr_ready;

  // ---------------------------------------------------------------- encoder jobs, report
  always @* begin
    sg_report_req[0] = (jr_st_q[0] == JR_REPORT);
    sg_report_req[1] = (jr_st_q[1] == JR_REPORT);
  end

  assign jr_code_flat = {jr_code_q[1], jr_code_q[0]};
  assign jr_tag_flat  = {jr_tag_q[1], jr_tag_q[0]};

  bnf_dma_h2s_enc #(
      .NUM_TAGS (NUM_TAGS),
      .BUF_SLOTS(BUF_SLOTS)
  ) u_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .ef_push       (ws_fire && ws_last_q),
      .ef_ready      (ef_wr_ready),
      .ef_slot       (ws_slot_q),
      .ef_push_rec   (ws_rec_q),
      .ef_sec        (ws_sec_q),
      .jr_fail       (jr_fail_q),
      .jr_code       (jr_code_flat),
      .jr_tag        (jr_tag_flat),
      .ef_report_req (sg_report_req),
      .enc_job_valid (enc_job_valid),
      .enc_job_ready (enc_job_ready),
      .enc_job_slot  (enc_job_slot),
      .enc_job_code  (enc_job_code),
      .enc_job_tag   (enc_job_tag),
      .enc_done_valid(enc_done_valid),
      .enc_done_ready(enc_done_ready),
      .enc_done_slot (enc_done_slot),
      .dh_stg_valid  (dh_stg_valid),
      .dh_stg_ready  (dh_stg_ready),
      .dh_stg_tag    (dh_stg_tag),
      .dh_stg_cw     (dh_stg_cw),
      .dh_stg_slot   (dh_stg_slot),
      .dh_stg_err    (dh_stg_err),
      .ef_drop       (ef_drop),
      .ef_rec        (ef_rec),
      .ed_fire       (ed_fire),
      .eo_hit_rec    (eo_hit_rec),
      .sg_load_ok    (sg_load_ok),
      .sg_load_err   (sg_load_err),
      .sg_err_rec    (sg_err_rec)
  );

  // ---------------------------------------------------------------- record counters
  integer k;
  always @(posedge clk) begin
    for (k = 0; k < 2; k = k + 1) begin
      if (jr_fill && (jr_fill_q == k[0])) begin
        jr_got_q[k]   <= 4'd0;
        jr_bur_q[k]   <= 5'd0;
        jr_enc_q[k]   <= 4'd0;
        jr_stg_q[k]   <= 4'd0;
        jr_freed_q[k] <= 4'd0;
      end else begin
        if (dh_agnt_valid && (al_rec_q == k[0])) begin
          jr_got_q[k] <= jr_got_q[k] + 4'd1;
        end
        jr_bur_q[k] <= jr_bur_q[k] + ((ar_load && (ar_sel == k[0])) ? 5'd1 : 5'd0)
            - ((rs_end && (rs_rec == k[0])) ? 5'd1 : 5'd0);
        jr_enc_q[k] <= jr_enc_q[k] + ((ws_fire && ws_last_q && (ws_rec_q == k[0])) ? 4'd1 : 4'd0)
            - ((ef_drop && (ef_rec == k[0])) ? 4'd1 : 4'd0)
            - ((ed_fire && (eo_hit_rec == k[0])) ? 4'd1 : 4'd0);
        if (sg_load_ok && (eo_hit_rec == k[0])) begin
          jr_stg_q[k] <= jr_stg_q[k] + 4'd1;
        end
        if (fr_fire && (fr_rec == k[0])) begin
          jr_freed_q[k] <= jr_freed_q[k] + 4'd1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- slot release of failures
  // The record being freed is kept until it is done, so the free payload stays stable.
  always @* begin
    fr_req[0] = (jr_st_q[0] == JR_CLEAN) && (jr_freed_q[0] != jr_got_q[0]);
    fr_req[1] = (jr_st_q[1] == JR_CLEAN) && (jr_freed_q[1] != jr_got_q[1]);
    fr_rec    = fr_req[fr_rec_q] ? fr_rec_q : !fr_rec_q;
  end

  assign fr_any        = fr_req[fr_rec];
  assign dh_free_valid = fr_any;
  assign dh_free_slot  = jr_slot_q[fr_rec][jr_freed_q[fr_rec][2:0]];
  assign fr_fire       = dh_free_valid && dh_free_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_rec_q <= 1'b0;
    end else begin
      fr_rec_q <= fr_rec;
    end
  end

  // Inputs and status outputs that only the checker uses.
  wire dh_unused;
  assign dh_unused = ^{
    dh_r_id, dh_r_resp[0], ar_to4k_bytes, enc_done_tag, ar_credit_count, rs_desc_count,
    rs_desc_valid
  };

endmodule
