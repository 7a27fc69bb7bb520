// bnf_ldpc_bf_ctl: iteration control of the bit-flip decode engine (the Codec page).
//
// Function: decodes the codeword of one buffer whose syndrome is nonzero: samples the
//   configuration, then per pass: weight w (bnf_popcount of the syndrome) -> limit check
//   (iter >= BF_MAX_ITER fails without a pass, as the reference model orders it) -> threshold
//   T from the weight table -> one pass (bnf_ldpc_bf_pass) -> zero detect (the buffer's
//   bnf_or_tree): zero succeeds; otherwise the next weight. On success with flips the
//   write-back runs. fin is a pulse with ok, iter and flips. Abort (a level) acts at a pass
//   boundary: when the weight before a pass arrives, or when the zero detect after a pass
//   succeeds (no write-back then); fin then carries fin_abort with ok = 0.
// Latency: per pass, the pass plus the zero detect and the weight (about 14 cycles at
//   BR_MAX * Z_MAX = 1,792 bits).
// Handshakes: start when idle; every other input is a pulse or a valid of a fixed pipeline.
//   A weight requested at a pass end whose zero detect then succeeds is still in the
//   popcount pipeline; it is counted and discarded when it arrives.
`include "bnf_assert.vh"

module bnf_ldpc_bf_ctl #(
    parameter integer Z_MAX  = 128,
    parameter integer BR_MAX = 14
) (
    // clock and reset
    input  wire                              clk,
    input  wire                              rst_n,
    // configuration, sampled at start
    input  wire [                       5:0] cfg_bf_max_iter,
    input  wire [                      47:0] cfg_bf_thr_w,
    input  wire [                      11:0] cfg_bf_thr_t,
    // decode start (a pulse) and result (fin, a pulse)
    input  wire                              start,
    input  wire                              abort,
    output wire                              idle,
    output wire                              fin,
    output wire                              fin_ok,
    output wire                              fin_abort,
    output wire [                       5:0] fin_iter,
    output wire [                      15:0] fin_flips,
    // syndrome weight (request pulse, result)
    output wire                              wt_req,
    input  wire                              wt_valid,
    input  wire [$clog2(BR_MAX*Z_MAX+1)-1:0] wt_count,
    // syndrome zero detect (request pulse, result: nonzero)
    output wire                              zd_req,
    input  wire                              zd_valid,
    input  wire                              zd_nonzero,
    // pass
    output wire                              ps_start,
    output wire [                       2:0] ps_thr,
    input  wire                              ps_done,
    input  wire                              fl_valid,
    input  wire [       $clog2(Z_MAX+1)-1:0] fl_count,
    // write-back
    output wire                              wb_start,
    input  wire                              wb_done
);

  localparam integer WT_W = $clog2(BR_MAX * Z_MAX + 1);
  localparam integer FLC_W = $clog2(Z_MAX + 1);
  localparam [15:0] FLIPS_MAX = 16'hFFFF;

  // Engine states.
  localparam [2:0] ST_IDLE = 3'd0;  // no codeword
  localparam [2:0] ST_WEIGHT = 3'd1;  // waiting for the syndrome weight
  localparam [2:0] ST_PASS = 3'd2;  // a pass runs
  localparam [2:0] ST_ZERO = 3'd3;  // waiting for the zero detect
  localparam [2:0] ST_WB = 3'd4;  // write-back runs
  localparam [2:0] ST_FIN = 3'd5;  // result pulse

  `BNF_ELAB_CHECK(g_chk_weight_w, WT_W <= 16)

  reg  [ 2:0] bc_st_q;
  reg  [ 5:0] bc_max_iter_q;
  reg  [47:0] bc_thr_w_q;
  reg  [11:0] bc_thr_t_q;
  reg  [ 5:0] bc_iter_q;
  reg  [15:0] bc_flips_q;
  reg         bc_ok_q;
  reg         bc_ab_q;  // the decode ended by abort
  reg         bc_wt_skip_q;  // a weight to discard is in the popcount pipeline
  wire        bc_wt_use;
  wire        bc_ab_take;
  wire        bc_limit;
  wire [15:0] bc_w;
  wire [ 2:0] bc_t_nxt;
  wire [16:0] bc_flips_sum;

  assign bc_wt_use = wt_valid && !bc_wt_skip_q;
  // Abort taken at a pass boundary: before the next pass, or instead of the write-back.
  assign bc_ab_take = abort && (((bc_st_q == ST_WEIGHT) && bc_wt_use)
      || ((bc_st_q == ST_ZERO) && zd_valid && !zd_nonzero));
  assign bc_limit = (bc_iter_q >= bc_max_iter_q);
  assign bc_w = {{(16 - WT_W) {1'b0}}, wt_count};
  assign bc_t_nxt  = (bc_w >= bc_thr_w_q[15:0]) ? bc_thr_t_q[2:0] :
      (bc_w >= bc_thr_w_q[31:16]) ? bc_thr_t_q[5:3] :
      (bc_w >= bc_thr_w_q[47:32]) ? bc_thr_t_q[8:6] : bc_thr_t_q[11:9];
  assign bc_flips_sum = {1'b0, bc_flips_q} + {{(17 - FLC_W) {1'b0}}, fl_count};

  // Next state.
  reg [2:0] bc_st_nxt;
  always @* begin
    bc_st_nxt = bc_st_q;
    case (bc_st_q)
      ST_IDLE:   if (start) bc_st_nxt = ST_WEIGHT;
      ST_WEIGHT: if (bc_wt_use) bc_st_nxt = (bc_limit || abort) ? ST_FIN : ST_PASS;
      ST_PASS:   if (ps_done) bc_st_nxt = ST_ZERO;
      ST_ZERO: begin
        if (zd_valid) begin
          if (zd_nonzero) begin
            bc_st_nxt = ST_WEIGHT;
          end else begin
            bc_st_nxt = ((bc_flips_q != 16'd0) && !abort) ? ST_WB : ST_FIN;
          end
        end
      end
      ST_WB:     if (wb_done) bc_st_nxt = ST_FIN;
      default:   bc_st_nxt = ST_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bc_st_q      <= ST_IDLE;
      bc_wt_skip_q <= 1'b0;
    end else begin
      bc_st_q <= bc_st_nxt;
      // The weight asked for at a pass end is not needed when the syndrome is zero.
      if ((bc_st_q == ST_ZERO) && zd_valid && !zd_nonzero) begin
        bc_wt_skip_q <= 1'b1;
      end else if (wt_valid) begin
        bc_wt_skip_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bc_max_iter_q <= cfg_bf_max_iter;
      bc_thr_w_q    <= cfg_bf_thr_w;
      bc_thr_t_q    <= cfg_bf_thr_t;
      bc_iter_q     <= 6'd0;
      bc_flips_q    <= 16'd0;
      bc_ab_q       <= 1'b0;
    end else begin
      if (bc_ab_take) begin
        bc_ab_q <= 1'b1;
      end
      if (ps_done) begin
        bc_iter_q <= bc_iter_q + 6'd1;
      end
      if (fl_valid) begin
        bc_flips_q <= bc_flips_sum[16] ? FLIPS_MAX : bc_flips_sum[15:0];
      end
    end
    if ((bc_st_q == ST_WEIGHT) && bc_wt_use) begin
      bc_ok_q <= 1'b0;
    end
    if ((bc_st_q == ST_ZERO) && zd_valid && !zd_nonzero) begin
      bc_ok_q <= 1'b1;
    end
  end

  assign idle = (bc_st_q == ST_IDLE);
  assign wt_req = start || ((bc_st_q == ST_PASS) && ps_done);
  assign zd_req = (bc_st_q == ST_PASS) && ps_done;
  assign ps_start = (bc_st_q == ST_WEIGHT) && bc_wt_use && !bc_limit && !abort;
  assign ps_thr = bc_t_nxt;
  assign wb_start  = (bc_st_q == ST_ZERO) && zd_valid && !zd_nonzero && (bc_flips_q != 16'd0)
      && !abort;
  assign fin = (bc_st_q == ST_FIN);
  assign fin_ok = bc_ok_q && !bc_ab_q;
  assign fin_abort = bc_ab_q;
  assign fin_iter = bc_iter_q;
  assign fin_flips = bc_flips_q;

endmodule
