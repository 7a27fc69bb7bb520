// bnf_ldpc_bf_ingest: codeword ingest of the bit-flip decoder: hard bits and syndrome.
//
// Function: on start, reads the N_b * Z / W words of the slot in requests of RQ_WORDS words
//   (at most RQ_OUT outstanding), turns them into block columns (bnf_ldpc_col_unpack), writes
//   column j to the hard-bit RAM at address j and sends it with its circulants (table read one
//   column ahead) through LANES rotators, LANES circulants per cycle, to the commit port: the
//   syndrome store XORs rot(c_j, s) into block row i of each circulant (i, j, s). done is a
//   pulse in the cycle after the last commit, when the syndrome is complete.
// Abort (a level): no new request; the words of the outstanding requests are taken and
//   dropped, the column pipeline empties, then done (the syndrome is then meaningless).
// Latency: about N_b * ceil(d_j / LANES) cycles after the first word, plus 3.
// Handshakes: rreq (valid held until ready), rdat (ready when the issue register takes a
//   column, always while aborted). The commit and RAM write ports have no handshake.
// Timing: rotator inputs and commit outputs are registers; the table word and the column meet
//   in the issue register.
`include "bnf_assert.vh"

module bnf_ldpc_bf_ingest #(
    parameter integer Z_MAX     = 128,
    parameter integer BC_MAX    = 144,
    parameter integer BR_MAX    = 14,
    parameter integer AXI_DW    = 128,
    parameter integer BUF_SLOTS = 128,
    parameter integer LANES     = 4
) (
    // clock and reset
    input  wire                                   clk,
    input  wire                                   rst_n,
    // job start (a pulse) with its slot and code header
    input  wire                                   start,
    input  wire [          $clog2(BUF_SLOTS)-1:0] start_slot,
    input  wire [                            1:0] start_code,
    input  wire [    $clog2($clog2(Z_MAX)+1)-1:0] start_z_log2,
    input  wire [           $clog2(BC_MAX+1)-1:0] start_n_b,
    output wire                                   busy,
    output wire                                   done,
    // the running job's context is aborted (level)
    input  wire                                   abort,
    // code-table read port
    output wire                                   ct_rd_en,
    output wire [                            1:0] ct_rd_code,
    output wire [             $clog2(BC_MAX)-1:0] ct_rd_col,
    input  wire [                            3:0] ct_cv,
    input  wire [           4*$clog2(BR_MAX)-1:0] ct_row,
    input  wire [            4*$clog2(Z_MAX)-1:0] ct_sh,
    // buffer read request and data
    output wire                                   rreq_valid,
    input  wire                                   rreq_ready,
    output wire [          $clog2(BUF_SLOTS)-1:0] rreq_slot,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] rreq_word,
    output wire [$clog2(BC_MAX*Z_MAX/AXI_DW)-1:0] rreq_len,
    input  wire                                   rdat_valid,
    output wire                                   rdat_ready,
    input  wire [                     AXI_DW-1:0] rdat_data,
    input  wire                                   rdat_last,
    // syndrome commit lanes
    output wire [                      LANES-1:0] cm_valid,
    output wire [       LANES*$clog2(BR_MAX)-1:0] cm_row,
    output wire [                LANES*Z_MAX-1:0] cm_vec,
    // hard-bit RAM write
    output wire                                   hb_wr_en,
    output wire [             $clog2(BC_MAX)-1:0] hb_wr_addr,
    output wire [                      Z_MAX-1:0] hb_wr_data
);

  localparam integer LOG2_Z = $clog2(Z_MAX);
  localparam integer LOG2_W = $clog2(AXI_DW);
  localparam integer ZL_W = $clog2(LOG2_Z + 1);
  localparam integer SH_W = LOG2_Z;
  localparam integer ROW_W = $clog2(BR_MAX);
  localparam integer COL_W = $clog2(BC_MAX);
  localparam integer NB_W = $clog2(BC_MAX + 1);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer WORD_W = $clog2(BC_MAX * Z_MAX / AXI_DW);
  localparam integer CIRC_MAX = 4;
  // Read requests: RQ_WORDS words each, at most RQ_OUT presented or with words still to come.
  localparam integer RQ_WORDS = 16;
  localparam integer RQ_OUT = 2;
  localparam integer RQO_W = 2;
  localparam [WORD_W-1:0] RQ_LEN_FULL = RQ_WORDS[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}}, 1'b1};
  localparam [RQO_W-1:0] RQO_ONE = 1;
  localparam [RQO_W-1:0] RQO_MAX = RQ_OUT[RQO_W-1:0];

  `BNF_ELAB_CHECK(g_chk_lanes, LANES == 1 || LANES == 4)
  `BNF_ELAB_CHECK(g_chk_rq, (1 << WORD_W) > RQ_WORDS)

  // Job registers.
  reg               bi_active_q;
  reg               bi_drain_q;
  reg  [SLOT_W-1:0] bi_slot_q;
  reg  [       1:0] bi_code_q;
  reg  [  ZL_W-1:0] bi_zl_q;
  reg  [  NB_W-1:0] bi_nb_q;
  wire [      31:0] bi_cpw_log2;
  wire [  NB_W-1:0] bi_words;
  wire              bi_drain;

  assign bi_cpw_log2 = LOG2_W - {{(32 - ZL_W) {1'b0}}, start_z_log2};
  assign bi_words    = start_n_b >> bi_cpw_log2;
  // The abort is a level held until the result is taken; the flop keeps the drain going
  // whatever the level does before done.
  assign bi_drain    = bi_active_q && (abort || bi_drain_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_active_q <= 1'b0;
      bi_drain_q  <= 1'b0;
    end else begin
      if (start) begin
        bi_active_q <= 1'b1;
      end else if (done) begin
        bi_active_q <= 1'b0;
      end
      if (start || done) begin
        bi_drain_q <= 1'b0;
      end else if (bi_drain) begin
        bi_drain_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bi_slot_q <= start_slot;
      bi_code_q <= start_code;
      bi_zl_q   <= start_z_log2;
      bi_nb_q   <= start_n_b;
    end
  end

  // Read requests: the next request's first word and the words not yet requested. A request is
  // presented only while fewer than RQ_OUT are outstanding (presented, or accepted with words
  // still to come; rdat_last ends one) and never in a drain; once presented it is held until
  // accepted.
  reg               bi_rq_v_q;
  reg  [WORD_W-1:0] bi_rq_word_q;
  reg  [WORD_W-1:0] bi_rq_len_q;
  reg  [  NB_W-1:0] bi_rq_left_q;
  reg  [ RQO_W-1:0] bi_rq_out_q;
  wire              bi_rq_fire;
  wire              bi_rq_end;
  wire              bi_rq_new;
  wire              bi_rq_full;
  wire [  NB_W-1:0] bi_rq_n;
  wire              bi_rdat_fire;

  assign bi_rq_fire = bi_rq_v_q && rreq_ready;
  assign bi_rdat_fire = rdat_valid && rdat_ready;
  assign bi_rq_end = bi_rdat_fire && rdat_last;
  assign bi_rq_full = (bi_rq_left_q >= RQ_WORDS[NB_W-1:0]);
  assign bi_rq_n = bi_rq_full ? RQ_WORDS[NB_W-1:0] : bi_rq_left_q;
  assign bi_rq_new    = bi_active_q && !bi_drain && !bi_rq_v_q && (bi_rq_left_q != {NB_W{1'b0}})
      && (bi_rq_out_q != RQO_MAX);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_rq_v_q    <= 1'b0;
      bi_rq_out_q  <= {RQO_W{1'b0}};
      bi_rq_left_q <= {NB_W{1'b0}};
    end else begin
      if (bi_rq_new) begin
        bi_rq_v_q <= 1'b1;
      end else if (bi_rq_fire) begin
        bi_rq_v_q <= 1'b0;
      end
      if (bi_rq_new && !bi_rq_end) begin
        bi_rq_out_q <= bi_rq_out_q + RQO_ONE;
      end else if (bi_rq_end && !bi_rq_new) begin
        bi_rq_out_q <= bi_rq_out_q - RQO_ONE;
      end
      if (start) begin
        bi_rq_left_q <= bi_words;
      end else if (bi_rq_new) begin
        bi_rq_left_q <= bi_rq_left_q - bi_rq_n;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bi_rq_word_q <= {WORD_W{1'b0}};
    end else if (bi_rq_fire) begin
      bi_rq_word_q <= bi_rq_word_q + RQ_WORDS[WORD_W-1:0];
    end
    if (bi_rq_new) begin
      bi_rq_len_q <= bi_rq_full ? RQ_LEN_FULL : (bi_rq_left_q[WORD_W-1:0] - {{(WORD_W - 1) {1'b0}},
                                                                          1'b1});
    end
  end

  assign busy       = bi_active_q;
  assign rreq_valid = bi_rq_v_q;
  assign rreq_slot  = bi_slot_q;
  assign rreq_word  = bi_rq_word_q;
  assign rreq_len   = bi_rq_len_q;
  assign ct_rd_code = bi_code_q;

  // Words to columns.
  wire             bi_cu_valid;
  wire             bi_cu_ready;
  wire             bi_cu_in_valid;
  wire             bi_cu_in_ready;
  wire [Z_MAX-1:0] bi_cu_data;

  bnf_ldpc_col_unpack #(
      .Z_MAX (Z_MAX),
      .AXI_DW(AXI_DW)
  ) u_unpack (
      .clk      (clk),
      .rst_n    (rst_n),
      .z_log2   (bi_zl_q),
      .in_valid (bi_cu_in_valid),
      .in_ready (bi_cu_in_ready),
      .in_data  (rdat_data),
      .out_valid(bi_cu_valid),
      .out_ready(bi_cu_ready),
      .out_data (bi_cu_data)
  );

  // In a drain the words bypass the unpacker and are dropped; the unpacker gives up what it
  // holds (at most W / Z - 1 columns) without taking another word.
  assign bi_cu_in_valid = rdat_valid && !bi_drain;
  assign rdat_ready     = bi_drain || bi_cu_in_ready;

  // Column fetch: the table word of the next column waits on the RAM output.
  reg  [NB_W-1:0] bi_cf_col_q;
  reg  [NB_W-1:0] bi_ld_col_q;
  reg             bi_ct_pend_q;
  wire            bi_i_load;

  assign ct_rd_en  = bi_active_q && !bi_drain && (bi_cf_col_q < bi_nb_q) &&
      (!bi_ct_pend_q || bi_i_load);
  assign ct_rd_col = bi_cf_col_q[COL_W-1:0];

  // A table word left pending by a drained job is dropped at the next start.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_ct_pend_q <= 1'b0;
    end else if (start) begin
      bi_ct_pend_q <= 1'b0;
    end else if (ct_rd_en) begin
      bi_ct_pend_q <= 1'b1;
    end else if (bi_i_load) begin
      bi_ct_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bi_cf_col_q <= {NB_W{1'b0}};
      bi_ld_col_q <= {NB_W{1'b0}};
    end else begin
      if (ct_rd_en) begin
        bi_cf_col_q <= bi_cf_col_q + {{(NB_W - 1) {1'b0}}, 1'b1};
      end
      if (bi_i_load) begin
        bi_ld_col_q <= bi_ld_col_q + {{(NB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Issue register: the column and its circulant list, LANES circulants per cycle.
  reg                       bi_i_valid_q;
  reg                       bi_i_last_q;
  reg  [         Z_MAX-1:0] bi_i_vec_q;
  reg  [      CIRC_MAX-1:0] bi_i_cv_q;
  reg  [CIRC_MAX*ROW_W-1:0] bi_i_row_q;
  reg  [ CIRC_MAX*SH_W-1:0] bi_i_sh_q;
  reg                       bi_issued_q;
  wire                      bi_i_more;
  wire                      bi_i_fin;

  generate
    if (LANES < CIRC_MAX) begin : g_more
      assign bi_i_more = |bi_i_cv_q[CIRC_MAX-1:LANES];
    end else begin : g_nomore
      assign bi_i_more = 1'b0;
    end
  endgenerate

  assign bi_i_fin = bi_i_valid_q && !bi_i_more;
  assign bi_i_load   = bi_active_q && !bi_drain && (!bi_i_valid_q || bi_i_fin) && bi_ct_pend_q &&
      bi_cu_valid;
  assign bi_cu_ready = bi_i_load || bi_drain;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bi_i_valid_q <= 1'b0;
      bi_issued_q  <= 1'b0;
    end else begin
      if (bi_i_load) begin
        bi_i_valid_q <= 1'b1;
      end else if (bi_i_fin || bi_drain) begin
        bi_i_valid_q <= 1'b0;
      end
      if (start) begin
        bi_issued_q <= 1'b0;
      end else if (bi_i_fin && bi_i_last_q) begin
        bi_issued_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (bi_i_load) begin
      bi_i_vec_q  <= bi_cu_data;
      bi_i_last_q <= (bi_ld_col_q == bi_nb_q - {{(NB_W - 1) {1'b0}}, 1'b1});
    end
  end

  // The circulant list moves down by LANES per cycle (a column always fits when LANES = 4).
  generate
    if (LANES < CIRC_MAX) begin : g_shift
      always @(posedge clk) begin
        if (bi_i_load) begin
          bi_i_cv_q  <= ct_cv;
          bi_i_row_q <= ct_row;
          bi_i_sh_q  <= ct_sh;
        end else if (bi_i_valid_q) begin
          bi_i_cv_q  <= {{LANES{1'b0}}, bi_i_cv_q[CIRC_MAX-1:LANES]};
          bi_i_row_q <= {{(LANES * ROW_W) {1'b0}}, bi_i_row_q[CIRC_MAX*ROW_W-1:LANES*ROW_W]};
          bi_i_sh_q  <= {{(LANES * SH_W) {1'b0}}, bi_i_sh_q[CIRC_MAX*SH_W-1:LANES*SH_W]};
        end
      end
    end else begin : g_noshift
      always @(posedge clk) begin
        if (bi_i_load) begin
          bi_i_cv_q  <= ct_cv;
          bi_i_row_q <= ct_row;
          bi_i_sh_q  <= ct_sh;
        end
      end
    end
  endgenerate

  // The column goes to the hard-bit RAM as it enters the issue register.
  assign hb_wr_en   = bi_i_load;
  assign hb_wr_addr = bi_ld_col_q[COL_W-1:0];
  assign hb_wr_data = bi_cu_data;

  // Rotators and the registered block row of each lane: the commit lanes.
  reg [LANES-1:0] bi_r_valid_q;
  reg [LANES*ROW_W-1:0] bi_r_row_q;

  genvar l;
  generate
    for (l = 0; l < LANES; l = l + 1) begin : g_lane
      wire bi_lane_valid;
      assign bi_lane_valid = bi_i_valid_q && bi_i_cv_q[l];

      bnf_rotator #(
          .Z_MAX (Z_MAX),
          .ELEM_W(1)
      ) u_rot (
          .clk   (clk),
          .en    (bi_lane_valid),
          .z_log2(bi_zl_q),
          .shift (bi_i_sh_q[l*SH_W+:SH_W]),
          .din   (bi_i_vec_q),
          .dout  (cm_vec[l*Z_MAX+:Z_MAX])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bi_r_valid_q[l] <= 1'b0;
        end else begin
          bi_r_valid_q[l] <= bi_lane_valid;
        end
      end

      always @(posedge clk) begin
        if (bi_lane_valid) begin
          bi_r_row_q[l*ROW_W+:ROW_W] <= bi_i_row_q[l*ROW_W+:ROW_W];
        end
      end
    end
  endgenerate

  // A drain ends once every requested word has been taken (no request presented or
  // outstanding), the unpacker and the issue register are empty and the last commit is out.
  wire bi_drained;
  assign bi_drained = bi_drain && !bi_rq_v_q && (bi_rq_out_q == {RQO_W{1'b0}}) && !bi_cu_valid &&
      !bi_i_valid_q;

  assign cm_valid = bi_r_valid_q;
  assign cm_row = bi_r_row_q;
  assign done = bi_active_q && (bi_issued_q || bi_drained) && !(|bi_r_valid_q);

endmodule
