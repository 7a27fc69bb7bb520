// bnf_ldpc_ms_ctx: codeword contexts, termination decision and result port of the decoder.
//
// Function: two contexts, each IDLE -> LOAD -> DEC -> DRAIN -> OUTW -> OUT -> RES -> IDLE (an
//   aborted decode goes DRAIN -> RES). A job is accepted while no context loads, the loader is
//   idle, a context is idle and the combiner holds the pair's record (pr_valid); it takes the
//   lowest idle context, latches the code's header fields, the iteration limit and the offset,
//   and loads pr_n_b columns. ld_done moves it to DEC (cx_start restarts the read side). Layer
//   parity results (f_*) set the parity-fail flag of their iteration (two flags, by iteration
//   parity); each pair at W3 adds its sign change to the change flag; at W3 of an iteration's
//   last pair the context decides: success, limit, or continue; then it is squashed and leaves
//   DRAIN when its layers have passed W3; a success or a stop at the iteration limit then
//   writes the information part back (OUTW, OUT). A job on a rejected code is loaded, then
//   LOAD -> RES (ok = 0, iter = 0); with pr_n_b = 0 (the combiner found the code never loaded) IDLE -> RES
//   without a stream. Abort (ab_map[ctx], a level): a loading job goes LOAD -> RES at once
//   (iter = 0) and ld_cut makes the loader drop the rest of its stream; a decoding job ends at
//   its iteration decision (DEC -> DRAIN, no write-back); ms_res_abort.
// Handshakes: ms_job_* (not ready while ctab_hold marks the job's code) and ms_res_* valid/
//   ready (pr_take: the job is taken); the result holds ctx, ok and iter while ms_res_valid.
//   ms_res_lim marks a stop at the iteration limit (ok = 0, hard decisions written back).
// Latency: result register loaded the cycle after the context reaches RES.
`include "bnf_assert.vh"

module bnf_ldpc_ms_ctx #(
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer NUM_CODES = 4,
    parameter integer CPC       = 2,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                                                   clk,
    input  wire                                                   rst_n,
    // job
    input  wire                                                   ms_job_valid,
    output wire                                                   ms_job_ready,
    input  wire                                                   ms_job_soft,
    input  wire [                          $clog2(BUF_SLOTS)-1:0] ms_job_wb_slot,
    input  wire [                                            1:0] ms_job_code,
    input  wire [                          $clog2(BUF_SLOTS)-1:0] ms_job_ctx,
    // the combiner's record of the pair: its column count until the job is taken
    input  wire                                                   pr_valid,
    input  wire [                                            9:0] pr_n_b,
    output wire                                                   pr_take,
    // result
    output wire                                                   ms_res_valid,
    input  wire                                                   ms_res_ready,
    output wire [                          $clog2(BUF_SLOTS)-1:0] ms_res_ctx,
    output wire                                                   ms_res_ok,
    output wire                                                   ms_res_abort,
    output wire                                                   ms_res_lim,
    // abort: bit c set while recovery context c is aborted
    input  wire [                                  BUF_SLOTS-1:0] ab_map,
    output wire [                                            5:0] ms_res_iter,
    // code header fields
    input  wire [                                  NUM_CODES-1:0] hd_usable,
    input  wire [                                NUM_CODES*4-1:0] hd_z_log2,
    input  wire [                                NUM_CODES*8-1:0] hd_m_b,
    input  wire [                               NUM_CODES*10-1:0] hd_k_b,
    input  wire [                               NUM_CODES*12-1:0] hd_n_row,
    output wire [                                  NUM_CODES-1:0] ms_code_busy,
    input  wire [                                  NUM_CODES-1:0] ctab_hold,
    // configuration
    input  wire [                                            5:0] cfg_max_iter,
    input  wire [                                            2:0] cfg_offset,
    output wire [                                           11:0] cx_max_iter,
    output wire [                                            5:0] cx_offset,
    // loader
    output wire                                                   ld_go,
    output wire                                                   ld_go_ctx,
    output wire                                                   ld_go_soft,
    output wire [                                            9:0] ld_go_n_b,
    input  wire                                                   ld_done,
    input  wire                                                   ld_done_ctx,
    input  wire                                                   ld_busy,
    output wire                                                   ld_cut,
    // read side, node and write pipeline events
    input  wire                                                   lay_start,
    input  wire                                                   lay_start_ctx,
    input  wire                                                   f_v,
    input  wire                                                   f_ctx,
    input  wire [                                            5:0] f_iter,
    input  wire                                                   f_lay_ok,
    input  wire                                                   w3_ev_v,
    input  wire                                                   w3_ev_ctx,
    input  wire                                                   w3_ev_chg,
    input  wire                                                   w3_ev_lastp,
    input  wire                                                   w3_ev_eoi,
    input  wire [                                            5:0] w3_ev_iter,
    // context fields for the pipeline (context c in bit or field c)
    output wire [                                            1:0] cx_run,
    output wire [                                            1:0] cx_fetch,
    output wire [                                            1:0] cx_start,
    output wire [                                            1:0] cx_squash,
    output wire [2*((NUM_CODES > 1) ? $clog2(NUM_CODES) : 1)-1:0] cx_code,
    output wire [  2*$clog2((4 * BC_MAX + 2 * BR_MAX) / CPC)-1:0] cx_last_pair,
    output wire [                                           15:0] cx_m_b,
    output wire [                                            7:0] cx_z_log2,
    output wire [                                           11:0] cx_dec_cnt,
    // write-back engine
    input  wire                                                   out_busy,
    output wire                                                   out_go,
    output wire                                                   out_go_ctx,
    output wire [                                            9:0] out_go_k_b,
    output wire [                                            3:0] out_go_z_log2,
    output wire [                          $clog2(BUF_SLOTS)-1:0] out_go_slot,
    input  wire                                                   out_done,
    input  wire                                                   out_done_ctx
);

  localparam integer CODEW = (NUM_CODES > 1) ? $clog2(NUM_CODES) : 1;
  localparam integer PAW = $clog2((4 * BC_MAX + 2 * BR_MAX) / CPC);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer ITW = 6;
  localparam integer LCW = 4;
  // Context states.
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_LOAD = 3'd1;
  localparam [2:0] ST_DEC = 3'd2;
  localparam [2:0] ST_DRAIN = 3'd3;
  localparam [2:0] ST_OUTW = 3'd4;
  localparam [2:0] ST_OUT = 3'd5;
  localparam [2:0] ST_RES = 3'd6;

  `BNF_ELAB_CHECK(g_chk_cpc, CPC == 1 || CPC == 2)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)

  // An iteration limit of 0 acts as 1.
  wire [ITW-1:0] cx_cfg_max_iter;
  assign cx_cfg_max_iter = (cfg_max_iter == 6'd0) ? 6'd1 : cfg_max_iter;

  reg  [       2:0] cx_st_q       [0:1];
  reg  [ CODEW-1:0] cx_code_q     [0:1];
  reg  [SLOT_W-1:0] cx_slot_q     [0:1];
  reg  [SLOT_W-1:0] cx_rctx_q     [0:1];
  reg  [       7:0] cx_m_b_q      [0:1];
  reg  [       9:0] cx_k_b_q      [0:1];
  reg  [       3:0] cx_zl_q       [0:1];
  reg  [   PAW-1:0] cx_last_pair_q[0:1];
  reg  [   ITW-1:0] cx_dec_cnt_q  [0:1];
  reg  [       1:0] cx_par_fail_q [0:1];
  reg               cx_chg_q      [0:1];
  reg  [   LCW-1:0] cx_lay_q      [0:1];
  reg               cx_ok_q       [0:1];
  reg               cx_lim_q      [0:1];  // stopped at the iteration limit, not aborted
  reg  [   ITW-1:0] cx_iter_q     [0:1];
  reg  [   ITW-1:0] cx_mi_q       [0:1];
  reg  [       2:0] cx_off_q      [0:1];
  reg               cx_bad_q      [0:1];  // no decode: code not usable, or no stream
  reg               cx_ab_q       [0:1];  // the job's context is aborted (registered lookup)
  reg               cx_rab_q      [0:1];  // the job ended by abort

  // ---------------------------------------------------------------------------------------------
  // Job acceptance
  // ---------------------------------------------------------------------------------------------
  wire              cx_loading;
  wire [       1:0] cx_idle;
  wire              cx_job_fire;
  wire              cx_job_sel;
  wire [ CODEW-1:0] cx_jcode;
  wire [      11:0] cx_j_n_row;
  wire              cx_j_empty;
  wire [       1:0] cx_cut;
  wire              cx_job_held;

  assign cx_idle      = {cx_st_q[1] == ST_IDLE, cx_st_q[0] == ST_IDLE};
  assign cx_loading   = (cx_st_q[0] == ST_LOAD) || (cx_st_q[1] == ST_LOAD);
  // The loader may still drop an aborted job's stream after its context has left LOAD.
  // The pair's record is the combiner's: both units act on the one column count it holds.
  assign ms_job_ready = !cx_loading && !ld_busy && (|cx_idle) && pr_valid && !cx_job_held;
  assign cx_job_fire  = ms_job_valid && ms_job_ready;
  assign pr_take      = cx_job_fire;
  assign cx_job_sel   = !cx_idle[0];
  assign cx_jcode     = ms_job_code[CODEW-1:0];
  assign cx_j_n_row   = hd_n_row[cx_jcode*12+:12];

  // A code-table write of the job's code in flight (ctab_hold) holds the job off until it lands.
  wire [NUM_CODES+3:0] cx_hold_pad;
  assign cx_hold_pad = {4'h0, ctab_hold};
  assign cx_job_held = cx_hold_pad[{1'b0, ms_job_code}];

  // Bits not needed here: the iteration parity selects the flag; n_row beyond the pair count;
  // code bits above the resident codes.
  wire cx_unused;
  assign cx_unused  = ^{f_iter[5:1], cx_j_n_row, ms_job_code};

  // The combiner found the code never loaded (n_b = 0): it streams nothing, nothing to take.
  assign cx_j_empty = (pr_n_b == 10'd0);
  assign ld_go      = cx_job_fire && !cx_j_empty;
  assign ld_go_ctx  = cx_job_sel;
  assign ld_go_soft = ms_job_soft;
  assign ld_go_n_b  = pr_n_b;
  // Only one context loads at a time: the cut is that context's.
  assign ld_cut     = |cx_cut;

  // ---------------------------------------------------------------------------------------------
  // Write-back and result selection
  // ---------------------------------------------------------------------------------------------
  wire [       1:0] cx_outw;
  wire [       1:0] cx_res;
  wire              cx_out_sel;
  wire              cx_res_sel;
  wire              cx_res_load;
  reg               cx_res_v_q;
  reg  [SLOT_W-1:0] cx_res_ctx_q;
  reg               cx_res_ok_q;
  reg               cx_res_ab_q;
  reg               cx_res_lim_q;
  reg  [   ITW-1:0] cx_res_iter_q;
  reg  [ CODEW-1:0] cx_res_code_q;

  assign cx_outw       = {cx_st_q[1] == ST_OUTW, cx_st_q[0] == ST_OUTW};
  assign cx_res        = {cx_st_q[1] == ST_RES, cx_st_q[0] == ST_RES};
  assign cx_out_sel    = !cx_outw[0];
  assign out_go        = !out_busy && (|cx_outw);
  assign out_go_ctx    = cx_out_sel;
  assign out_go_k_b    = cx_k_b_q[cx_out_sel];
  assign out_go_z_log2 = cx_zl_q[cx_out_sel];
  assign out_go_slot   = cx_slot_q[cx_out_sel];
  assign cx_res_sel    = !cx_res[0];
  assign cx_res_load   = (|cx_res) && (!cx_res_v_q || ms_res_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cx_res_v_q <= 1'b0;
    end else if (cx_res_load) begin
      cx_res_v_q <= 1'b1;
    end else if (ms_res_ready) begin
      cx_res_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cx_res_load) begin
      cx_res_ctx_q  <= cx_rctx_q[cx_res_sel];
      cx_res_ok_q   <= cx_ok_q[cx_res_sel];
      cx_res_ab_q   <= cx_rab_q[cx_res_sel];
      cx_res_lim_q  <= cx_lim_q[cx_res_sel];
      cx_res_iter_q <= cx_iter_q[cx_res_sel];
      cx_res_code_q <= cx_code_q[cx_res_sel];
    end
  end

  assign ms_res_valid = cx_res_v_q;
  assign ms_res_ctx   = cx_res_ctx_q;
  assign ms_res_ok    = cx_res_ok_q;
  assign ms_res_abort = cx_res_ab_q;
  assign ms_res_lim   = cx_res_lim_q;
  assign ms_res_iter  = cx_res_iter_q;

  // ---------------------------------------------------------------------------------------------
  // Per-context state
  // ---------------------------------------------------------------------------------------------
  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_ctx
      wire           cx_take;
      wire           cx_loaded;
      wire           cx_ev;
      wire           cx_decide;
      wire [  ITW:0] cx_next_iter;
      wire           cx_success;
      wire           cx_limit;
      wire           cx_lay_inc;
      wire           cx_lay_dec;
      wire           cx_par_set;
      wire [ITW-1:0] cx_ev_iter;
      wire           cx_to_res;

      assign cx_take      = cx_job_fire && (cx_job_sel == c);
      assign cx_loaded    = (cx_st_q[c] == ST_LOAD) && ld_done && (ld_done_ctx == c);
      assign cx_ev        = w3_ev_v && (w3_ev_ctx == c) && (cx_st_q[c] == ST_DEC);
      assign cx_decide    = cx_ev && w3_ev_lastp && w3_ev_eoi;
      assign cx_ev_iter   = w3_ev_iter;
      assign cx_next_iter = {1'b0, cx_ev_iter} + 1'b1;
      assign cx_success   = !cx_par_fail_q[c][cx_ev_iter[0]] && !cx_chg_q[c] && !w3_ev_chg;
      assign cx_limit     = (cx_next_iter >= {1'b0, cx_mi_q[c]});
      assign cx_lay_inc   = lay_start && (lay_start_ctx == c);
      assign cx_lay_dec   = w3_ev_v && (w3_ev_ctx == c) && w3_ev_lastp;
      assign cx_par_set   = f_v && (f_ctx == c) && !f_lay_ok;
      // A job that is not decoded: its code is not usable, or it was aborted while loading;
      // an abort does not wait for the end of the load.
      assign cx_to_res    = (cx_st_q[c] == ST_LOAD) && (cx_ab_q[c] || (cx_loaded && cx_bad_q[c]));
      assign cx_cut[c]    = (cx_st_q[c] == ST_LOAD) && cx_ab_q[c] && !cx_loaded;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_ab_q[c] <= 1'b0;
        end else begin
          cx_ab_q[c] <= (cx_st_q[c] != ST_IDLE) && ab_map[cx_rctx_q[c]];
        end
      end

      // State transitions.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_st_q[c] <= ST_IDLE;
        end else begin
          case (cx_st_q[c])
            ST_IDLE: if (cx_take) cx_st_q[c] <= cx_j_empty ? ST_RES : ST_LOAD;
            ST_LOAD: begin
              if (cx_to_res) begin
                cx_st_q[c] <= ST_RES;
              end else if (cx_loaded) begin
                cx_st_q[c] <= ST_DEC;
              end
            end
            ST_DEC: if (cx_decide && (cx_success || cx_limit || cx_ab_q[c])) cx_st_q[c] <= ST_DRAIN;
            ST_DRAIN: begin
              if (cx_lay_q[c] == {LCW{1'b0}}) begin
                cx_st_q[c] <= (cx_ok_q[c] || cx_lim_q[c]) ? ST_OUTW : ST_RES;
              end
            end
            ST_OUTW: if (out_go && (cx_out_sel == c)) cx_st_q[c] <= ST_OUT;
            ST_OUT: if (out_done && (out_done_ctx == c)) cx_st_q[c] <= ST_RES;
            ST_RES: if (cx_res_load && (cx_res_sel == c)) cx_st_q[c] <= ST_IDLE;
            default: cx_st_q[c] <= ST_IDLE;
          endcase
        end
      end

      // Job fields and the job's settings, latched at acceptance.
      always @(posedge clk) begin
        if (cx_take) begin
          cx_code_q[c]      <= cx_jcode;
          cx_slot_q[c]      <= ms_job_wb_slot;
          cx_rctx_q[c]      <= ms_job_ctx;
          cx_m_b_q[c]       <= hd_m_b[cx_jcode*8+:8];
          cx_k_b_q[c]       <= hd_k_b[cx_jcode*10+:10];
          cx_zl_q[c]        <= hd_z_log2[cx_jcode*4+:4];
          cx_last_pair_q[c] <= cx_j_n_row[PAW+CPC-2:CPC-1] - 1'b1;
          cx_mi_q[c]        <= cx_cfg_max_iter;
          cx_off_q[c]       <= cfg_offset;
          // Not decoded: the code is not usable here, or the combiner streams nothing.
          cx_bad_q[c]       <= !hd_usable[cx_jcode] || cx_j_empty;
        end
      end

      // Decision bookkeeping: decided iterations, parity-fail flags, change flag.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_dec_cnt_q[c] <= {ITW{1'b0}};
        end else if (cx_loaded) begin
          cx_dec_cnt_q[c] <= {ITW{1'b0}};
        end else if (cx_decide) begin
          cx_dec_cnt_q[c] <= cx_next_iter[ITW-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_par_fail_q[c] <= 2'b00;
        end else if (cx_loaded) begin
          cx_par_fail_q[c] <= 2'b00;
        end else begin
          if (cx_par_set) begin
            cx_par_fail_q[c][f_iter[0]] <= 1'b1;
          end
          if (cx_decide) begin
            cx_par_fail_q[c][cx_ev_iter[0]] <= 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_chg_q[c] <= 1'b0;
        end else if (cx_loaded || cx_decide) begin
          cx_chg_q[c] <= 1'b0;
        end else if (cx_ev && w3_ev_chg) begin
          cx_chg_q[c] <= 1'b1;
        end
      end

      // Result of the decision.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_ok_q[c]   <= 1'b0;
          cx_rab_q[c]  <= 1'b0;
          cx_iter_q[c] <= {ITW{1'b0}};
        end else if (cx_take) begin
          cx_ok_q[c]   <= 1'b0;
          cx_rab_q[c]  <= 1'b0;
          cx_iter_q[c] <= {ITW{1'b0}};
        end else if (cx_to_res) begin
          cx_ok_q[c]   <= 1'b0;
          cx_rab_q[c]  <= cx_ab_q[c];
          cx_iter_q[c] <= {ITW{1'b0}};
        end else if (cx_decide && cx_ab_q[c]) begin
          cx_ok_q[c]   <= 1'b0;
          cx_rab_q[c]  <= 1'b1;
          cx_iter_q[c] <= cx_next_iter[ITW-1:0];
        end else if (cx_decide) begin
          cx_ok_q[c]   <= cx_success;
          cx_iter_q[c] <= cx_success ? cx_next_iter[ITW-1:0] : cx_mi_q[c];
        end
      end

      // A stop at the limit: decided without success, not aborted, at the last iteration. Its
      // hard decisions are written back like a success's (the BCH check reads them).
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_lim_q[c] <= 1'b0;
        end else if (cx_take || cx_to_res) begin
          cx_lim_q[c] <= 1'b0;
        end else if (cx_decide) begin
          cx_lim_q[c] <= !cx_ab_q[c] && !cx_success && cx_limit;
        end
      end

      // Layers started and not yet past W3.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cx_lay_q[c] <= {LCW{1'b0}};
        end else if (cx_lay_inc != cx_lay_dec) begin
          cx_lay_q[c] <= cx_lay_inc ? cx_lay_q[c] + 1'b1 : cx_lay_q[c] - 1'b1;
        end
      end

      assign cx_run[c]                = (cx_st_q[c] == ST_DEC);
      assign cx_fetch[c]              = (cx_st_q[c] == ST_DEC) || (cx_st_q[c] == ST_DRAIN);
      assign cx_start[c]              = cx_loaded && !cx_bad_q[c];
      assign cx_squash[c]             = (cx_st_q[c] != ST_DEC);
      assign cx_code[c*CODEW+:CODEW]  = cx_code_q[c];
      assign cx_last_pair[c*PAW+:PAW] = cx_last_pair_q[c];
      assign cx_m_b[c*8+:8]           = cx_m_b_q[c];
      assign cx_z_log2[c*4+:4]        = cx_zl_q[c];
      assign cx_dec_cnt[c*ITW+:ITW]   = cx_dec_cnt_q[c];
      assign cx_max_iter[c*ITW+:ITW]  = cx_mi_q[c];
      assign cx_offset[c*3+:3]        = cx_off_q[c];
    end
  endgenerate

  // A code is busy while a non-idle context or the result register holds its job.
  genvar k;
  generate
    for (k = 0; k < NUM_CODES; k = k + 1) begin : g_busy
      assign ms_code_busy[k] = ((cx_st_q[0] != ST_IDLE) && (cx_code_q[0] == k)) ||
                               ((cx_st_q[1] != ST_IDLE) && (cx_code_q[1] == k)) ||
                               (cx_res_v_q && (cx_res_code_q == k));
    end
  endgenerate

endmodule
