// bnf_bch_join: result stage of one LDPC decoder: pairs each decoder result with the BCH
// syndromes of the decoder's output and queues a correction job when they are nonzero.
//
// Function: a job entry (ctx, slot, t) is opened at each decoder job acceptance. bnf_bch_syn
//   units check the ingest stream (ING = 1, the bit-flip decoder: the slot's words from word 0,
//   counted here) and the write-back stream (words by index); each syndrome result goes to the
//   entry whose stream it was. A decoder result is checked when en, t > 0, not aborted and ok
//   or lim: it waits in J1 for its syndromes (write-back ones when wb, else ingest ones). The
//   result leaves on jr_* with jr_bch set when the checked syndromes are nonzero; the
//   correction job (odd syndromes, t, slot, ctx) then follows on bj_*, after jr_* has been
//   taken, so the recovery controller sees the result before the engine can answer.
// Latency: a result enters J1 the cycle after its transfer; jr_valid (a register) rises two
//   cycles after that transfer, or two cycles after its syndromes arrive (4 cycles after the
//   stream's word K/W).
// Handshakes: valid/ready on dr_*, jr_*, bj_*; dr_ready is high while J1 is empty; streams
//   have no ready. ev_nz pulses with a checked result of nonzero syndromes (jr transfer).
`include "bnf_assert.vh"

module bnf_bch_join #(
    parameter integer AXI_DW = 128,
    parameter integer T_MAX  = 8,
    parameter integer K_BITS = 16640,
    parameter integer WORD_W = 8,
    parameter integer SLOT_W = 7,
    parameter integer CTX_W  = 7,
    parameter integer ING    = 1,
    parameter integer PAY_W  = 22,
    parameter integer NENT   = 4
) (
    // clock and reset
    input  wire                         clk,
    input  wire                         rst_n,
    // configuration: BCH_CTRL.en
    input  wire                         cfg_en,
    // decoder job acceptance (a pulse) with the strength of its code
    input  wire                         jb_fire,
    input  wire [            CTX_W-1:0] jb_ctx,
    input  wire [           SLOT_W-1:0] jb_slot,
    input  wire [$clog2(T_MAX + 1)-1:0] jb_t,
    // ingest stream: the decoder's read data transfers (ING = 1)
    input  wire                         ig_valid,
    input  wire [           AXI_DW-1:0] ig_data,
    // write-back stream: the decoder's write transfers
    input  wire                         wb_valid,
    input  wire [           SLOT_W-1:0] wb_slot,
    input  wire [           WORD_W-1:0] wb_word,
    input  wire [           AXI_DW-1:0] wb_data,
    // decoder result (wb: the result's data was written back)
    input  wire                         dr_valid,
    output wire                         dr_ready,
    input  wire [            CTX_W-1:0] dr_ctx,
    input  wire                         dr_ok,
    input  wire                         dr_abort,
    input  wire                         dr_lim,
    input  wire                         dr_wb,
    input  wire [            PAY_W-1:0] dr_pay,
    // result to the recovery controller (bch: a correction job follows)
    output wire                         jr_valid,
    input  wire                         jr_ready,
    output wire [            CTX_W-1:0] jr_ctx,
    output wire                         jr_ok,
    output wire                         jr_abort,
    output wire                         jr_bch,
    output wire [            PAY_W-1:0] jr_pay,
    // correction job to the engine
    output wire                         bj_valid,
    input  wire                         bj_ready,
    output wire [         15*T_MAX-1:0] bj_syn,
    output wire [$clog2(T_MAX + 1)-1:0] bj_t,
    output wire [           SLOT_W-1:0] bj_slot,
    output wire [            CTX_W-1:0] bj_ctx,
    // event: a checked result with nonzero syndromes
    output wire                         ev_nz
);

  localparam integer T_W = $clog2(T_MAX + 1);
  localparam integer SW = 15 * T_MAX;
  localparam integer EW = $clog2(NENT);
  localparam integer PAR_WORD = K_BITS / AXI_DW;
  localparam [31:0] PAR_WORD32 = PAR_WORD;
  localparam [WORD_W-1:0] LAST_WORD = PAR_WORD32[WORD_W-1:0];

  `BNF_ELAB_CHECK(g_chk_ent, NENT >= 2 && (1 << EW) == NENT)
  `BNF_ELAB_CHECK(g_chk_word, (1 << WORD_W) > PAR_WORD)
  `BNF_ELAB_CHECK(g_chk_ing, ING == 0 || ING == 1)

  // ---------------------------------------------------------------------------------------------
  // Job entries
  // ---------------------------------------------------------------------------------------------
  reg     [  NENT-1:0] bj_ent_v_q;
  reg     [  NENT-1:0] bj_ent_gen_q;
  reg     [  NENT-1:0] bj_ent_ing_q;  // ingest syndromes present
  reg     [  NENT-1:0] bj_ent_wb_q;  // write-back syndromes present
  reg     [  NENT-1:0] bj_ent_nz_q;
  reg     [ CTX_W-1:0] bj_ent_ctx_q                                 [0:NENT-1];
  reg     [SLOT_W-1:0] bj_ent_slot_q                                [0:NENT-1];
  reg     [   T_W-1:0] bj_ent_t_q                                   [0:NENT-1];
  reg     [    SW-1:0] bj_ent_syn_q                                 [0:NENT-1];

  reg     [    EW-1:0] bj_alloc;
  reg                  bj_alloc_ok;
  wire                 bj_free;  // J1's entry is released
  reg     [    EW-1:0] bj_j1_ent_q;

  integer              a;
  always @* begin
    bj_alloc    = {EW{1'b0}};
    bj_alloc_ok = 1'b0;
    for (a = NENT - 1; a >= 0; a = a - 1) begin
      if (!bj_ent_v_q[a]) begin
        bj_alloc    = a[EW-1:0];
        bj_alloc_ok = 1'b1;
      end
    end
  end

  // Syndrome results: entry, generation and kind of the stream that produced them.
  wire           ig_res_valid;
  wire           ig_res_nz;
  wire [ SW-1:0] ig_res_syn;
  wire           wb_res_valid;
  wire           wb_res_nz;
  wire [ SW-1:0] wb_res_syn;
  reg  [ EW-1:0] ig_pend_ent_q;
  reg            ig_pend_gen_q;
  reg  [ EW-1:0] wb_pend_ent_q;
  reg            wb_pend_gen_q;
  wire           ig_res_hit;
  wire           wb_res_hit;
  // the entries keep t themselves
  /* verilator lint_off UNUSEDSIGNAL */
  wire [T_W-1:0] ig_res_t;
  wire [T_W-1:0] wb_res_t;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ig_res_hit = ig_res_valid && bj_ent_v_q[ig_pend_ent_q] &&
      (bj_ent_gen_q[ig_pend_ent_q] == ig_pend_gen_q);
  assign wb_res_hit = wb_res_valid && bj_ent_v_q[wb_pend_ent_q] &&
      (bj_ent_gen_q[wb_pend_ent_q] == wb_pend_gen_q);

  genvar e;
  generate
    for (e = 0; e < NENT; e = e + 1) begin : g_ent
      wire e_alloc = jb_fire && (bj_alloc == e);
      wire e_free = bj_free && (bj_j1_ent_q == e);
      wire e_ig = ig_res_hit && (ig_pend_ent_q == e);
      wire e_wb = wb_res_hit && (wb_pend_ent_q == e);
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bj_ent_v_q[e]   <= 1'b0;
          bj_ent_gen_q[e] <= 1'b0;
          bj_ent_ing_q[e] <= 1'b0;
          bj_ent_wb_q[e]  <= 1'b0;
          bj_ent_nz_q[e]  <= 1'b0;
        end else if (e_alloc) begin
          bj_ent_v_q[e]   <= 1'b1;
          bj_ent_gen_q[e] <= !bj_ent_gen_q[e];
          bj_ent_ing_q[e] <= 1'b0;
          bj_ent_wb_q[e]  <= 1'b0;
          bj_ent_nz_q[e]  <= 1'b0;
        end else begin
          if (e_free) bj_ent_v_q[e] <= 1'b0;
          // a write-back follows the ingest of its job, so its syndromes replace the ingest's
          if (e_wb) begin
            bj_ent_wb_q[e] <= 1'b1;
            bj_ent_nz_q[e] <= wb_res_nz;
          end else if (e_ig) begin
            bj_ent_ing_q[e] <= 1'b1;
            bj_ent_nz_q[e]  <= ig_res_nz;
          end
        end
      end
      always @(posedge clk) begin
        if (e_alloc) begin
          bj_ent_ctx_q[e]  <= jb_ctx;
          bj_ent_slot_q[e] <= jb_slot;
          bj_ent_t_q[e]    <= jb_t;
        end
        if (e_wb) begin
          bj_ent_syn_q[e] <= wb_res_syn;
        end else if (e_ig) begin
          bj_ent_syn_q[e] <= ig_res_syn;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Ingest stream: it belongs to the job accepted last (a bit-flip decoder accepts a job only
  // while no ingest runs), from word 0.
  // ---------------------------------------------------------------------------------------------
  generate
    if (ING != 0) begin : g_ing
      reg  [WORD_W-1:0] ig_word_q;
      reg  [    EW-1:0] ig_ent_q;
      reg               ig_gen_q;
      wire              ig_sat;
      assign ig_sat = (ig_word_q == {WORD_W{1'b1}});
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ig_word_q <= {WORD_W{1'b0}};
        end else if (jb_fire) begin
          ig_word_q <= {WORD_W{1'b0}};
        end else if (ig_valid && !ig_sat) begin
          ig_word_q <= ig_word_q + 1'b1;
        end
      end
      always @(posedge clk) begin
        if (jb_fire) begin
          ig_ent_q <= bj_alloc;
          ig_gen_q <= !bj_ent_gen_q[bj_alloc];
        end
        if (ig_valid && (ig_word_q == LAST_WORD)) begin
          ig_pend_ent_q <= ig_ent_q;
          ig_pend_gen_q <= ig_gen_q;
        end
      end
      bnf_bch_syn #(
          .AXI_DW(AXI_DW),
          .T_MAX (T_MAX),
          .K_BITS(K_BITS),
          .WORD_W(WORD_W)
      ) u_syn_ig (
          .clk          (clk),
          .rst_n        (rst_n),
          .syn_in_valid (ig_valid),
          .syn_in_word  (ig_word_q),
          .syn_in_data  (ig_data),
          .syn_in_t     (bj_ent_t_q[ig_ent_q]),
          .syn_res_valid(ig_res_valid),
          .syn_res_ready(1'b1),
          .syn_res_nz   (ig_res_nz),
          .syn_res_syn  (ig_res_syn),
          .syn_res_t    (ig_res_t)
      );
    end else begin : g_no_ing
      // the min-sum decoder has no ingest check
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_ig = &{1'b0, ig_valid, ig_data};
      /* verilator lint_on UNUSEDSIGNAL */
      assign ig_res_valid = 1'b0;
      assign ig_res_t     = {T_W{1'b0}};
      assign ig_res_nz    = 1'b0;
      assign ig_res_syn   = {SW{1'b0}};
      always @(posedge clk) begin
        ig_pend_ent_q <= {EW{1'b0}};
        ig_pend_gen_q <= 1'b0;
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------------------------
  // Write-back stream: the entry of the written slot (two jobs of one decoder never share a
  // slot), looked up at word 0.
  // ---------------------------------------------------------------------------------------------
  reg [EW-1:0] wb_hit_ent;
  reg [EW-1:0] wb_ent_q;
  reg [T_W-1:0] wb_t;
  integer s;
  always @* begin
    wb_hit_ent = {EW{1'b0}};
    for (s = 0; s < NENT; s = s + 1) begin
      if (bj_ent_v_q[s] && (bj_ent_slot_q[s] == wb_slot)) wb_hit_ent = s[EW-1:0];
    end
    wb_t = bj_ent_t_q[wb_hit_ent];
  end

  always @(posedge clk) begin
    if (wb_valid && (wb_word == {WORD_W{1'b0}})) begin
      wb_ent_q <= wb_hit_ent;
    end
    if (wb_valid && (wb_word == LAST_WORD)) begin
      wb_pend_ent_q <= wb_ent_q;
      wb_pend_gen_q <= bj_ent_gen_q[wb_ent_q];
    end
  end

  bnf_bch_syn #(
      .AXI_DW(AXI_DW),
      .T_MAX (T_MAX),
      .K_BITS(K_BITS),
      .WORD_W(WORD_W)
  ) u_syn_wb (
      .clk          (clk),
      .rst_n        (rst_n),
      .syn_in_valid (wb_valid),
      .syn_in_word  (wb_word),
      .syn_in_data  (wb_data),
      .syn_in_t     (wb_t),
      .syn_res_valid(wb_res_valid),
      .syn_res_ready(1'b1),
      .syn_res_nz   (wb_res_nz),
      .syn_res_syn  (wb_res_syn),
      .syn_res_t    (wb_res_t)
  );

  // ---------------------------------------------------------------------------------------------
  // J1: the decoder result, its entry, and the decision once the syndromes are present
  // ---------------------------------------------------------------------------------------------
  reg                 j1_v_q;
  reg                 j1_sent_q;  // jr taken, the correction job still to go
  reg     [CTX_W-1:0] j1_ctx_q;
  reg                 j1_ok_q;
  reg                 j1_abort_q;
  reg                 j1_chk_q;
  reg                 j1_wb_q;
  reg     [PAY_W-1:0] j1_pay_q;
  reg     [   EW-1:0] dr_ent;
  wire                dr_fire;
  wire                j1_have;
  wire                j1_bch;
  wire                jr_load;
  reg                 jr_v_q;  // the result is presented (registered from J1 and its entry)
  reg                 jr_bch_q;
  wire                jr_fire;
  wire                bj_fire;

  integer             m;
  always @* begin
    dr_ent = {EW{1'b0}};
    for (m = 0; m < NENT; m = m + 1) begin
      if (bj_ent_v_q[m] && (bj_ent_ctx_q[m] == dr_ctx)) dr_ent = m[EW-1:0];
    end
  end

  assign dr_ready = !j1_v_q;
  assign dr_fire  = dr_valid && dr_ready;
  assign j1_have  = !j1_chk_q || (j1_wb_q ? bj_ent_wb_q[bj_j1_ent_q] : bj_ent_ing_q[bj_j1_ent_q]);
  assign j1_bch   = j1_chk_q && bj_ent_nz_q[bj_j1_ent_q];
  assign jr_fire  = jr_valid && jr_ready;
  assign bj_fire  = bj_valid && bj_ready;
  assign bj_free  = (jr_fire && !jr_bch_q) || bj_fire;
  assign jr_load  = j1_v_q && !j1_sent_q && !jr_v_q && j1_have;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      j1_v_q    <= 1'b0;
      j1_sent_q <= 1'b0;
    end else if (dr_fire) begin
      j1_v_q    <= 1'b1;
      j1_sent_q <= 1'b0;
    end else if (bj_free) begin
      j1_v_q    <= 1'b0;
      j1_sent_q <= 1'b0;
    end else if (jr_fire) begin
      j1_sent_q <= 1'b1;
    end
  end

  // The result register: loaded once J1 holds what the result needs, so the recovery controller
  // sees flops only.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jr_v_q   <= 1'b0;
      jr_bch_q <= 1'b0;
    end else if (jr_load) begin
      jr_v_q   <= 1'b1;
      jr_bch_q <= j1_bch;
    end else if (jr_fire) begin
      jr_v_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dr_fire) begin
      bj_j1_ent_q <= dr_ent;
      j1_ctx_q <= dr_ctx;
      j1_ok_q <= dr_ok;
      j1_abort_q <= dr_abort;
      j1_wb_q <= dr_wb;
      j1_pay_q <= dr_pay;
      j1_chk_q <= cfg_en && (bj_ent_t_q[dr_ent] != {T_W{1'b0}}) && !dr_abort && (dr_ok || dr_lim);
    end
  end

  assign jr_valid = jr_v_q;
  assign jr_ctx   = j1_ctx_q;
  assign jr_ok    = j1_ok_q;
  assign jr_abort = j1_abort_q;
  assign jr_bch   = jr_bch_q;
  assign jr_pay   = j1_pay_q;
  assign ev_nz    = jr_fire && jr_bch_q;

  assign bj_valid = j1_v_q && j1_sent_q;
  assign bj_syn   = bj_ent_syn_q[bj_j1_ent_q];
  assign bj_t     = bj_ent_t_q[bj_j1_ent_q];
  assign bj_slot  = bj_ent_slot_q[bj_j1_ent_q];
  assign bj_ctx   = j1_ctx_q;

  // Every accepted job finds a free entry: a decoder holds at most NENT - 1 jobs besides the
  // result in J1.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_alloc = bj_alloc_ok;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
