// bnf_dma_h2s_enc: encoder jobs and staged-codeword reports of the host-to-slot DMA.
//
// Function: each sector whose information part is in its slot enters a 4-entry job FIFO; a job
//   of a failed job record is dropped, any other goes to the job register (enc_job) and to one
//   of four outstanding-encode entries. enc_done finds its entry by slot and, unless the record
//   has failed meanwhile, loads the staged report register (dh_stg, err = 0) with the record's
//   tag and the sector. A failed record that has freed its slots is reported once with err = 1
//   (ef_report_req) when no enc_done is offered.
// Latency: a sector's job one cycle after it enters the FIFO (when the job register is free);
//   dh_stg one cycle after enc_done.
// Handshakes: ef_push only while ef_ready; enc_job, enc_done and dh_stg valid/ready; enc_job
//   and dh_stg come from registers (payload stable until taken).
`include "bnf_assert.vh"
module bnf_dma_h2s_enc #(
    parameter integer NUM_TAGS  = 64,
    parameter integer BUF_SLOTS = 128
) (
    // clock and reset
    input  wire                          clk,
    input  wire                          rst_n,
    // sectors written (slot, job record, sector index)
    input  wire                          ef_push,
    output wire                          ef_ready,
    input  wire [ $clog2(BUF_SLOTS)-1:0] ef_slot,
    input  wire                          ef_push_rec,
    input  wire [                   2:0] ef_sec,
    // job records (record r in bit r or [r*W +: W])
    input  wire [                   1:0] jr_fail,
    input  wire [                   3:0] jr_code,
    input  wire [2*$clog2(NUM_TAGS)-1:0] jr_tag,
    input  wire [                   1:0] ef_report_req,
    // encoder job and done
    output wire                          enc_job_valid,
    input  wire                          enc_job_ready,
    output wire [ $clog2(BUF_SLOTS)-1:0] enc_job_slot,
    output wire [                   1:0] enc_job_code,
    output wire [  $clog2(NUM_TAGS)-1:0] enc_job_tag,
    input  wire                          enc_done_valid,
    output wire                          enc_done_ready,
    input  wire [ $clog2(BUF_SLOTS)-1:0] enc_done_slot,
    // staged codeword report to the scheduler
    output wire                          dh_stg_valid,
    input  wire                          dh_stg_ready,
    output wire [  $clog2(NUM_TAGS)-1:0] dh_stg_tag,
    output wire [                   2:0] dh_stg_cw,
    output wire [ $clog2(BUF_SLOTS)-1:0] dh_stg_slot,
    output wire                          dh_stg_err,
    // record bookkeeping: a job dropped, an encode done, a report loaded
    output wire                          ef_drop,
    output wire                          ef_rec,
    output wire                          ed_fire,
    output reg                           eo_hit_rec,
    output wire                          sg_load_ok,
    output wire                          sg_load_err,
    output reg                           sg_err_rec
);
  localparam integer SLOT_W = $clog2(BUF_SLOTS);
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer ENC_OUT = 4;
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4)

  // Encoder job FIFO, job register, outstanding table
  wire [ SLOT_W+3:0] ef_in;
  wire [ SLOT_W+3:0] ef_head;
  wire               ef_valid;
  wire               ef_pop;
  wire [        2:0] ef_count;
  wire               ef_load;
  reg                ej_valid_q;
  reg  [ SLOT_W-1:0] ej_slot_q;
  reg  [        1:0] ej_code_q;
  reg  [  TAG_W-1:0] ej_tag_q;
  wire               ej_fire;
  reg  [ENC_OUT-1:0] eo_valid_q;
  reg  [ENC_OUT-1:0] eo_valid_d;
  reg  [ SLOT_W-1:0] eo_slot_q   [0:ENC_OUT-1];
  reg                eo_rec_q    [0:ENC_OUT-1];
  reg  [        2:0] eo_sec_q    [0:ENC_OUT-1];
  reg  [ENC_OUT-1:0] eo_free_one;
  reg  [ENC_OUT-1:0] eo_hit;
  reg  [        2:0] eo_hit_sec;
  wire               eo_any_free;
  // Staged report register
  reg                sg_valid_q;
  reg  [  TAG_W-1:0] sg_tag_q;
  reg  [        2:0] sg_cw_q;
  reg  [ SLOT_W-1:0] sg_slot_q;
  reg                sg_err_q;
  wire               sg_free;

  // ---------------------------------------------------------------- encoder jobs
  assign ef_in = {ef_slot, ef_push_rec, ef_sec};

  bnf_fifo_sync #(
      .WIDTH(SLOT_W + 4),
      .DEPTH(4)
  ) u_enc_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(ef_push),
      .wr_ready(ef_ready),
      .wr_data (ef_in),
      .rd_valid(ef_valid),
      .rd_ready(ef_pop),
      .rd_data (ef_head),
      .count   (ef_count)
  );

  // A job of a failed record is dropped; otherwise it needs the job register and a table entry.
  assign ef_rec      = ef_head[3];
  assign ef_drop     = ef_valid && jr_fail[ef_rec];
  assign ef_load     = ef_valid && !jr_fail[ef_rec] && (!ej_valid_q || ej_fire) && eo_any_free;
  assign ef_pop      = ef_drop || ef_load;
  assign ej_fire     = ej_valid_q && enc_job_ready;
  assign eo_any_free = !(&eo_valid_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ej_valid_q <= 1'b0;
    end else if (ef_load) begin
      ej_valid_q <= 1'b1;
    end else if (ej_fire) begin
      ej_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ef_load) begin
      ej_slot_q <= ef_head[SLOT_W+3:4];
      ej_code_q <= jr_code[ef_rec*2+:2];
      ej_tag_q  <= jr_tag[ef_rec*TAG_W+:TAG_W];
    end
  end

  assign enc_job_valid = ej_valid_q;
  assign enc_job_slot  = ej_slot_q;
  assign enc_job_code  = ej_code_q;
  assign enc_job_tag   = ej_tag_q;

  // ---------------------------------------------------------------- outstanding encodes
  // The first free entry takes a loaded job; enc_done finds it by slot.
  integer e;
  always @* begin
    eo_free_one = {ENC_OUT{1'b0}};
    for (e = ENC_OUT - 1; e >= 0; e = e - 1) begin
      if (!eo_valid_q[e]) begin
        eo_free_one = {ENC_OUT{1'b0}};
        eo_free_one[e] = 1'b1;
      end
    end
  end

  integer h;
  always @* begin
    eo_hit_rec = 1'b0;
    eo_hit_sec = 3'd0;
    for (h = 0; h < ENC_OUT; h = h + 1) begin
      eo_hit[h] = eo_valid_q[h] && (eo_slot_q[h] == enc_done_slot);
      if (eo_hit[h]) begin
        eo_hit_rec = eo_hit_rec | eo_rec_q[h];
        eo_hit_sec = eo_hit_sec | eo_sec_q[h];
      end
    end
  end

  assign enc_done_ready = sg_free;
  assign ed_fire        = enc_done_valid && enc_done_ready;

  integer o;
  always @* begin
    eo_valid_d = eo_valid_q;
    for (o = 0; o < ENC_OUT; o = o + 1) begin
      if (ef_load && eo_free_one[o]) begin
        eo_valid_d[o] = 1'b1;
      end else if (ed_fire && eo_hit[o]) begin
        eo_valid_d[o] = 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eo_valid_q <= {ENC_OUT{1'b0}};
    end else begin
      eo_valid_q <= eo_valid_d;
    end
  end

  integer n;
  always @(posedge clk) begin
    for (n = 0; n < ENC_OUT; n = n + 1) begin
      if (ef_load && eo_free_one[n]) begin
        eo_slot_q[n] <= ef_head[SLOT_W+3:4];
        eo_rec_q[n]  <= ef_rec;
        eo_sec_q[n]  <= ef_head[2:0];
      end
    end
  end

  // ---------------------------------------------------------------- staged report
  always @* begin
    sg_err_rec = !ef_report_req[0];
  end

  assign sg_free     = !sg_valid_q || dh_stg_ready;
  assign sg_load_ok  = ed_fire && !jr_fail[eo_hit_rec];
  assign sg_load_err = sg_free && !enc_done_valid && (|ef_report_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_valid_q <= 1'b0;
    end else if (sg_load_ok || sg_load_err) begin
      sg_valid_q <= 1'b1;
    end else if (dh_stg_ready) begin
      sg_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (sg_load_ok) begin
      sg_tag_q  <= jr_tag[eo_hit_rec*TAG_W+:TAG_W];
      sg_cw_q   <= eo_hit_sec;
      sg_slot_q <= enc_done_slot;
      sg_err_q  <= 1'b0;
    end else if (sg_load_err) begin
      sg_tag_q  <= jr_tag[sg_err_rec*TAG_W+:TAG_W];
      sg_cw_q   <= 3'd0;
      sg_slot_q <= {SLOT_W{1'b0}};
      sg_err_q  <= 1'b1;
    end
  end

  assign dh_stg_valid = sg_valid_q;
  assign dh_stg_tag   = sg_tag_q;
  assign dh_stg_cw    = sg_cw_q;
  assign dh_stg_slot  = sg_slot_q;
  assign dh_stg_err   = sg_err_q;

  // FIFO status output that only the checker uses.
  wire eo_unused;
  assign eo_unused = ^{ef_count};

endmodule
