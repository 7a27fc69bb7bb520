// bnf_qm_intake: tag allocation, descriptor decode and validation.
//
// Function: a free-list FIFO holds the free tags (filled with 0 .. NUM_TAGS-1 after reset).
//   A ring may take a tag only while the free tags outnumber the other holders' unused reserves
//   (rings: sq_tag_resv minus tags held, at least 0; the rebuild engine: one tag, see below);
//   rings with a prefetched descriptor are served by weighted round robin (sq_weight, ring 0
//   first). The granted descriptor's 256 used bits are read from the prefetch RAM beat by beat
//   and decoded per the Interfaces page, "Descriptor". Every descriptor takes a tag: the
//   tag-table write (tw_*) records it, a valid command goes to the dispatch queues (dp_*), an
//   invalid or fetch-error one completes at once (INVALID, or FETCH_ERR with cid FFFFh). A valid
//   rebuild read (XOR mode 3) goes to the rebuild engine (rj_*); a ring whose oldest descriptor
//   is one is not granted while the engine's job register is full (rj_full), nor one whose
//   oldest descriptor is a program (pf_prog) while the dispatch's staging window is full
//   (dp_stg_full): the intake goes on with other rings' descriptors. A member read of
//   the engine (mr_*) is granted before the rings, counted for the engine: the first one in
//   flight takes any free tag, further ones only tags no ring's reserve withholds; it reads no
//   prefetch entry and is written to the tag table and the dispatch as a read.
// Pipeline: one descriptor at a time, IDLE (grant, tag) -> READ (beats) -> LAST -> DECODE ->
//   WRITE, about 3 + 256/AXI_DW cycles; the reserve check is registered in two stages and is
//   fresh again when the next grant comes, since a grant is at least five cycles after the last.
//   Its stage 2 compares a free count and unused reserves of the same cycle (the free count is
//   registered alongside stage 1): a free of a reserving ring's tag raises both, and seeing only
//   the raised free count would let another ring take that ring's reserve.
// Handshakes: tw_valid is a pulse; dp_valid/dp_ready for the dispatch push; fr_valid frees a
//   tag (a pulse, always accepted: the free list has room for every tag).
`include "bnf_assert.vh"

module bnf_qm_intake #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_DW      = 128,
    parameter integer AXI_AW      = 48,
    parameter integer NUM_CODES   = 4,
    parameter integer XOR_CTX     = 4
) (
    // clock and reset
    input  wire                          clk,
    input  wire                          rst_n,
    // configuration
    input  wire [               4*8-1:0] cfg_sq_weight,
    input  wire [               4*8-1:0] cfg_sq_tag_resv,
    input  wire [              4*16-1:0] cfg_sq_size,
    input  wire [                   3:0] cfg_cw_per_page,
    input  wire [         NUM_CODES-1:0] rg_code_loaded,
    input  wire                          cfg_xor_en,
    // prefetch buffer
    input  wire [                   3:0] pf_avail,
    input  wire [                   3:0] pf_err,
    input  wire [                   3:0] pf_rsv,
    input  wire [              4*17-1:0] pf_x_w8,
    input  wire [                   3:0] pf_x_lnz,
    input  wire [      4*(AXI_AW-8)-1:0] pf_x_la,
    input  wire [                   3:0] pf_x_lbad,
    input  wire [                   3:0] pf_prog,
    input  wire [              4*16-1:0] pf_slot,
    output reg                           pf_rd_en,
    output reg  [                   1:0] pf_rd_ring,
    output reg  [$clog2(256/AXI_DW)-1:0] pf_rd_beat,
    input  wire [            AXI_DW-1:0] pf_rd_data,
    output reg                           pf_pop,
    output wire [                   1:0] pf_pop_ring,
    // rebuild job to the rebuild engine (pulse) and its job register's level
    output reg                           rj_valid,
    input  wire                          rj_full,
    output reg  [                   4:0] rj_len,
    output reg  [            AXI_AW-9:0] rj_list,
    // member read of the rebuild engine (mr_take: granted, with its tag)
    input  wire                          mr_valid,
    output wire                          mr_take,
    output wire [  $clog2(NUM_TAGS)-1:0] mr_tag,
    input  wire [                   1:0] mr_ring,
    input  wire [                   7:0] mr_die,
    input  wire [                  19:0] mr_row,
    input  wire [                   2:0] mr_cws,
    input  wire [                   3:0] mr_cwc,
    input  wire [                   1:0] mr_code,
    input  wire                          mr_nopair,
    input  wire                          mr_nocache,
    // rebuild tags held by the engine (its rebuild read; the job register is rj_full)
    input  wire [          NUM_TAGS-1:0] xr_rb_vec,
    // tag free (completion writer; fr_member: a member read's tag)
    input  wire                          fr_valid,
    input  wire [  $clog2(NUM_TAGS)-1:0] fr_tag,
    input  wire [                   1:0] fr_ring,
    input  wire                          fr_member,
    // tag-table write
    output reg                           tw_valid,
    output reg  [  $clog2(NUM_TAGS)-1:0] tw_tag,
    output reg  [                  15:0] tw_cid,
    output reg  [                   1:0] tw_ring,
    output reg  [                  15:0] tw_slot,
    output reg  [                  15:0] tw_head,
    output reg  [                  19:0] tw_row,
    output reg  [                   7:0] tw_die,
    output reg  [                   2:0] tw_cw_start,
    output reg  [                   3:0] tw_cw_expect,
    output reg  [            AXI_AW-1:0] tw_daddr,
    output reg  [            AXI_AW-1:0] tw_maddr,
    output reg  [                   7:0] tw_status,
    output reg                           tw_immediate,
    // dispatch push
    output reg                           dp_valid,
    input  wire                          dp_ready,
    input  wire                          dp_stg_full,
    output reg  [                   3:0] dp_kind,
    output reg                           dp_is_prog,
    output reg  [                   3:0] dp_cw_cnt,
    output reg  [                   1:0] dp_code,
    output reg  [                   7:0] dp_faddr,
    output reg  [                  31:0] dp_fdata,
    output reg                           dp_nopair,
    output reg                           dp_nocache,
    output reg  [                  10:0] dp_xor
);

  `include "bnf_defs.vh"

  localparam integer NR = NUM_RINGS;
  localparam integer TAG_W = $clog2(NUM_TAGS);
  localparam integer CNT_W = TAG_W + 1;
  localparam integer NUM_DIES = NUM_CH * DIES_PER_CH;
  localparam integer USED_BEATS = 256 / AXI_DW;
  localparam integer UB_W = $clog2(USED_BEATS);
  localparam integer ALIGN_W = $clog2(AXI_DW / 8);
  localparam integer UB_LAST_I = USED_BEATS - 1;
  localparam [UB_W-1:0] UB_LAST = UB_LAST_I[UB_W-1:0];
  localparam [7:0] NUM_DIES8 = NUM_DIES[7:0];
  localparam [4:0] XOR_CTX5 = XOR_CTX[4:0];
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [CNT_W-1:0] TAGS_N = NUM_TAGS[CNT_W-1:0];
  // States
  localparam [2:0] IN_INIT = 3'd0;  // fill the free list
  localparam [2:0] IN_IDLE = 3'd1;  // wait for a grant
  localparam [2:0] IN_READ = 3'd2;  // read the descriptor beats
  localparam [2:0] IN_LAST = 3'd3;  // last beat's data
  localparam [2:0] IN_DEC = 3'd4;  // decode and validate
  localparam [2:0] IN_WRITE = 3'd5;  // tag table write and dispatch push

  `BNF_ELAB_CHECK(g_chk_tags, NUM_TAGS >= 4 && NUM_TAGS <= 256 && (1 << TAG_W) == NUM_TAGS)
  `BNF_ELAB_CHECK(g_chk_dw, AXI_DW == 64 || AXI_DW == 128)
  `BNF_ELAB_CHECK(g_chk_dies, NUM_DIES >= 2 && NUM_DIES <= 255)
  `BNF_ELAB_CHECK(g_chk_codes, NUM_CODES >= 1 && NUM_CODES <= 4)
  `BNF_ELAB_CHECK(g_chk_aw, AXI_AW >= 32 && AXI_AW <= 64)

  reg  [       2:0] in_state_q;
  reg  [       2:0] in_state_nxt;
  reg  [ TAG_W-1:0] in_init_cnt_q;
  reg  [  UB_W-1:0] in_beat_q;
  reg  [       1:0] in_ring_q;
  reg               in_err_q;
  reg               in_rsv_q;
  reg  [      15:0] in_slot_q;
  reg  [     255:0] in_desc_q;
  reg  [      16:0] in_x_w8_q;
  reg               in_x_lnz_q;
  reg               in_x_lbad_q;
  reg  [AXI_AW-9:0] in_x_la_q;
  reg               in_mem_q;
  reg  [       1:0] in_m_ring_q;
  reg  [       7:0] in_m_die_q;
  reg  [      19:0] in_m_row_q;
  reg  [       2:0] in_m_cws_q;
  reg  [       3:0] in_m_cwc_q;
  reg  [       1:0] in_m_code_q;
  reg               in_m_nopair_q;
  reg               in_m_nocache_q;
  reg  [  UB_W-1:0] in_dbeat_q;
  reg               in_dvld_q;


  // ---------------------------------------------------------------------------------------------
  // Free list
  // ---------------------------------------------------------------------------------------------
  wire              fl_wr_valid;
  // Every tag is either free or held, so the free list always has room (checker).
  /* verilator lint_off UNUSEDSIGNAL */
  wire              fl_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ TAG_W-1:0] fl_wr_data;
  wire              fl_rd_valid;
  wire              fl_rd_ready;
  wire [ TAG_W-1:0] fl_rd_data;
  wire [   TAG_W:0] fl_count;
  wire              in_init;
  wire              in_grant;
  wire              in_mgrant;
  wire              in_any_grant;
  wire [    NR-1:0] in_rb_head;
  wire [    NR-1:0] in_rb_block;
  wire [    NR-1:0] in_pg_block;
  wire [    NR-1:0] in_req;
  wire [    NR-1:0] in_gnt;
  wire [       1:0] in_gnt_idx;

  assign in_init     = (in_state_q == IN_INIT);
  assign fl_wr_valid = in_init || fr_valid;
  assign fl_wr_data  = in_init ? in_init_cnt_q : fr_tag;
  assign fl_rd_ready = in_any_grant;

  bnf_fifo_sync #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_free (
      .clk     (clk),
      .rst_n   (rst_n),
      .wr_valid(fl_wr_valid),
      .wr_ready(fl_wr_ready),
      .wr_data (fl_wr_data),
      .rd_valid(fl_rd_valid),
      .rd_ready(fl_rd_ready),
      .rd_data (fl_rd_data),
      .count   (fl_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_init_cnt_q <= {TAG_W{1'b0}};
    end else if (in_init) begin
      in_init_cnt_q <= in_init_cnt_q + {{(TAG_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Tags held per ring and by the rebuild engine's member reads, and the reserve rule
  // ---------------------------------------------------------------------------------------------
  // The rebuild engine is a fifth holder with a reserve of one tag while a rebuild read is in
  // the intake, the engine or its job register (rs_eng_on), unused while no member read holds a
  // tag. A ring's grant needs the free tags to outnumber the other rings' unused reserves plus
  // the engine's; a rebuild read that brings the engine's reserve (none in the engine yet) needs
  // them to outnumber the other rings' unused reserves by two. A member read's grant needs them
  // to outnumber the rings' unused reserves, or no member read holding a tag. With the rings'
  // reserves adding up to less than NUM_TAGS, the free tags then cover every unused reserve, so
  // each ring and the engine find their reserved tags at once; and since the first member read
  // takes any free tag, the engine also goes on when a raised reserve, or a rebuild read taken
  // within its ring's reserve, leaves fewer free tags: it never waits while only rebuild reads
  // hold the tags. The intake's flag covers a rebuild read from its grant until it reaches the
  // job register, so the next grant already sees the engine's reserve.
  reg  [NR*CNT_W-1:0] rs_used_q;
  reg  [NR*CNT_W-1:0] rs_used_nxt;
  reg  [   CNT_W-1:0] rs_mem_q;  // tags held by member reads
  reg  [   CNT_W-1:0] rs_mem_nxt;
  reg  [    NR*8-1:0] rs_unused_q;
  reg  [    NR*8-1:0] rs_unused_nxt;
  reg                 rs_mem_none_q;  // no member read holds a tag, registered with rs_unused_q
  reg                 rs_eng_on_q;  // the engine's reserve applies, registered with rs_unused_q
  reg  [      NR-1:0] rs_ok_q;
  reg  [      NR-1:0] rs_ok_nxt;
  reg  [      NR-1:0] rs_okrb_q;  // permission for a rebuild read at the ring's head
  reg  [      NR-1:0] rs_okrb_nxt;
  reg                 rs_rb_fly_q;  // a rebuild read granted, not yet in the job register
  reg                 rs_mok_q;
  reg                 rs_mok_nxt;
  reg  [     TAG_W:0] rs_fl_count_q;  // fl_count, registered with rs_unused_q
  reg  [         9:0] rs_total;
  reg  [         9:0] rs_others;
  reg  [         7:0] rs_resv;
  reg  [         7:0] rs_used8;
  wire                rs_eng_on;
  wire                rs_eng_unused;

  always @* begin : p_loop1
    integer r;
    rs_used_nxt = rs_used_q;
    for (r = 0; r < NR; r = r + 1) begin
      if (in_grant && in_gnt_idx == r[1:0]) begin
        rs_used_nxt[r*CNT_W+:CNT_W] = rs_used_nxt[r*CNT_W+:CNT_W] + CNT_ONE;
      end
      if (fr_valid && !fr_member && fr_ring == r[1:0]) begin
        rs_used_nxt[r*CNT_W+:CNT_W] = rs_used_nxt[r*CNT_W+:CNT_W] - CNT_ONE;
      end
    end
  end

  always @* begin
    rs_mem_nxt = rs_mem_q;
    if (in_mgrant) begin
      rs_mem_nxt = rs_mem_nxt + CNT_ONE;
    end
    if (fr_valid && fr_member) begin
      rs_mem_nxt = rs_mem_nxt - CNT_ONE;
    end
  end

  // The engine's reserve applies while a rebuild read is in the intake, the engine or its job
  // register.
  assign rs_eng_on = rs_rb_fly_q || rj_full || (|xr_rb_vec);

  // Stage 1: unused reserve per ring.
  always @* begin : p_loop2
    integer r;
    for (r = 0; r < NR; r = r + 1) begin
      rs_resv = cfg_sq_tag_resv[r*8+:8];
      rs_used8 = {{(8 - CNT_W) {1'b0}}, rs_used_q[r*CNT_W+:CNT_W]};
      rs_unused_nxt[r*8+:8] = (rs_resv > rs_used8) ? rs_resv - rs_used8 : 8'd0;
    end
  end

  // Stage 2: free tags against the sum of the other holders' unused reserves.
  assign rs_eng_unused = rs_eng_on_q && rs_mem_none_q;

  always @* begin : p_loop3
    integer r;
    rs_total = {2'd0, rs_unused_q[7:0]} + {2'd0, rs_unused_q[15:8]} + {2'd0, rs_unused_q[23:16]} +
        {2'd0, rs_unused_q[31:24]};
    for (r = 0; r < NR; r = r + 1) begin
      rs_others = rs_total - {2'd0, rs_unused_q[r*8+:8]};
      rs_ok_nxt[r] = ({{(9 - TAG_W) {1'b0}}, rs_fl_count_q} > rs_others + {9'd0, rs_eng_unused});
      rs_okrb_nxt[r] = ({{(9 - TAG_W) {1'b0}}, rs_fl_count_q} >
          rs_others + {9'd0, rs_eng_unused || !rs_eng_on_q});
    end
    rs_mok_nxt = rs_mem_none_q || ({{(9 - TAG_W) {1'b0}}, rs_fl_count_q} > rs_total);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_used_q     <= {(NR * CNT_W) {1'b0}};
      rs_mem_q      <= {CNT_W{1'b0}};
      rs_unused_q   <= {(NR * 8) {1'b0}};
      rs_mem_none_q <= 1'b1;
      rs_eng_on_q   <= 1'b0;
      rs_ok_q       <= {NR{1'b0}};
      rs_okrb_q     <= {NR{1'b0}};
      rs_mok_q      <= 1'b0;
      rs_fl_count_q <= {(TAG_W + 1) {1'b0}};
    end else begin
      rs_used_q     <= rs_used_nxt;
      rs_mem_q      <= rs_mem_nxt;
      rs_unused_q   <= rs_unused_nxt;
      rs_mem_none_q <= (rs_mem_q == {CNT_W{1'b0}});
      rs_eng_on_q   <= rs_eng_on;
      rs_ok_q       <= rs_ok_nxt;
      rs_okrb_q     <= rs_okrb_nxt;
      rs_mok_q      <= rs_mok_nxt;
      rs_fl_count_q <= fl_count;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Ring grant
  // ---------------------------------------------------------------------------------------------

  // A member read goes first (it holds a rebuild's progress); a ring whose oldest descriptor is
  // a rebuild read waits while the engine's job register is full, and one whose oldest
  // descriptor is a program while the staging window is full. The window drains as the DMA
  // takes jobs, which waits for nothing the intake holds, and the other rings are granted
  // meanwhile: a host read is taken in whatever the programs' staging does.
  assign in_mgrant = (in_state_q == IN_IDLE) && fl_rd_valid && mr_valid && rs_mok_q;
  genvar gr;
  generate
    for (gr = 0; gr < NR; gr = gr + 1) begin : g_rb_block
      assign in_rb_head[gr]  = (pf_x_w8[gr*17+DESC_XMODE_LSB+:2] == XMODE_REBUILD);
      assign in_rb_block[gr] = rj_full && in_rb_head[gr];
      assign in_pg_block[gr] = dp_stg_full && pf_prog[gr];
    end
  endgenerate
  assign in_req   = (in_state_q == IN_IDLE && fl_rd_valid && !in_mgrant) ?
      (pf_avail & ((rs_ok_q & ~in_rb_head) | (rs_okrb_q & in_rb_head)) & ~in_rb_block &
      ~in_pg_block) :
      {NR{1'b0}};
  assign in_grant = |in_gnt;
  assign in_any_grant = in_grant || in_mgrant;
  assign mr_take = in_mgrant;
  assign mr_tag = fl_rd_data;

  bnf_qm_wrr #(
      .N(NR)
  ) u_wrr (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_req),
      .weight (cfg_sq_weight),
      .gnt    (in_gnt),
      .gnt_idx(in_gnt_idx),
      .take   (in_grant),
      .take_n (8'd1)
  );

  // ---------------------------------------------------------------------------------------------
  // State machine
  // ---------------------------------------------------------------------------------------------
  wire in_write_done;

  assign in_write_done = (in_state_q == IN_WRITE) && (!dp_valid || dp_ready);

  // A granted rebuild read (XOR mode 3 at the ring's head) counts for the engine's reserve from
  // its grant, registered with the held counts, until WRITE, whose end is the cycle its job
  // enters the job register (rj_full) or, for an invalid one, ends.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_rb_fly_q <= 1'b0;
    end else if (in_grant) begin
      rs_rb_fly_q <= in_rb_head[in_gnt_idx];
    end else if (in_write_done) begin
      rs_rb_fly_q <= 1'b0;
    end
  end

  always @* begin
    in_state_nxt = in_state_q;
    case (in_state_q)
      IN_INIT: begin
        if (in_init_cnt_q == TAGS_N[TAG_W-1:0] - {{(TAG_W - 1) {1'b0}}, 1'b1}) begin
          in_state_nxt = IN_IDLE;
        end
      end
      IN_IDLE: begin
        if (in_any_grant) begin
          in_state_nxt = (USED_BEATS > 1) ? IN_READ : IN_LAST;
        end
      end
      IN_READ: begin
        if (in_beat_q == UB_LAST) begin
          in_state_nxt = IN_LAST;
        end
      end
      IN_LAST: in_state_nxt = IN_DEC;
      IN_DEC:  in_state_nxt = IN_WRITE;
      IN_WRITE: begin
        if (in_write_done) begin
          in_state_nxt = IN_IDLE;
        end
      end
      default: in_state_nxt = IN_IDLE;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_state_q <= IN_INIT;
      in_beat_q  <= {UB_W{1'b0}};
      in_dvld_q  <= 1'b0;
    end else begin
      in_state_q <= in_state_nxt;
      in_dvld_q  <= pf_rd_en;
      if (in_any_grant) begin
        in_beat_q <= {{(UB_W - 1) {1'b0}}, 1'b1};
      end else if (in_state_q == IN_READ) begin
        in_beat_q <= in_beat_q + {{(UB_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // Prefetch RAM reads: beat 0 with the grant, the others in READ; the entry is released with
  // its last read (its data arrives the cycle after). A member read reads nothing, but passes
  // through READ all the same, so that grants stay at least five cycles apart.
  always @* begin
    pf_rd_en = in_grant || (in_state_q == IN_READ && !in_mem_q);
    pf_rd_ring = in_grant ? in_gnt_idx : in_ring_q;
    pf_rd_beat = in_grant ? {UB_W{1'b0}} : in_beat_q;
    pf_pop     = (in_grant && USED_BEATS == 1) ||
        (in_state_q == IN_READ && in_beat_q == UB_LAST && !in_mem_q);
  end

  assign pf_pop_ring = in_grant ? in_gnt_idx : in_ring_q;

  // Descriptor capture: the granted ring's head flags and slot, the tag, the beats.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_mem_q <= 1'b0;
    end else if (in_any_grant) begin
      in_mem_q <= in_mgrant;
    end
  end

  always @(posedge clk) begin
    if (in_grant) begin
      in_ring_q   <= in_gnt_idx;
      in_err_q    <= pf_err[in_gnt_idx];
      in_rsv_q    <= pf_rsv[in_gnt_idx];
      in_x_w8_q   <= pf_x_w8[in_gnt_idx*17+:17];
      in_x_lnz_q  <= pf_x_lnz[in_gnt_idx];
      in_x_lbad_q <= pf_x_lbad[in_gnt_idx];
      in_x_la_q   <= pf_x_la[in_gnt_idx*(AXI_AW-8)+:(AXI_AW-8)];
      in_slot_q   <= pf_slot[in_gnt_idx*16+:16];
    end else if (in_mgrant) begin
      in_ring_q   <= mr_ring;
      in_err_q    <= 1'b0;
      in_rsv_q    <= 1'b0;
      in_x_w8_q   <= 17'd0;
      in_x_lnz_q  <= 1'b0;
      in_x_lbad_q <= 1'b0;
      in_slot_q   <= 16'd0;
    end
    if (in_mgrant) begin
      in_m_ring_q    <= mr_ring;
      in_m_die_q     <= mr_die;
      in_m_row_q     <= mr_row;
      in_m_cws_q     <= mr_cws;
      in_m_cwc_q     <= mr_cwc;
      in_m_code_q    <= mr_code;
      in_m_nopair_q  <= mr_nopair;
      in_m_nocache_q <= mr_nocache;
    end
    if (in_any_grant) begin
      tw_tag <= fl_rd_data;
    end
    if (pf_rd_en) begin
      in_dbeat_q <= pf_rd_beat;
    end
    if (in_dvld_q) begin
      in_desc_q[in_dbeat_q*AXI_DW+:AXI_DW] <= pf_rd_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Decode (registered in DEC, used in WRITE)
  // ---------------------------------------------------------------------------------------------
  wire [         31:0] dc_w0;
  wire [         31:0] dc_w1;
  wire [         31:0] dc_w2;
  wire [         31:0] dc_w3;
  wire [         63:0] dc_daddr;
  wire [         63:0] dc_maddr;
  wire [         16:0] dc_w8;
  wire [          1:0] dc_xmode;
  wire [          3:0] dc_xctx;
  wire [          4:0] dc_xcnt;
  wire                 dc_x_rsv_ok;
  wire                 dc_x_ctx_ok;
  reg                  dc_x_ok;
  wire [          7:0] dc_opc;
  wire [          7:0] dc_die;
  wire [          2:0] dc_cws;
  wire [          3:0] dc_cwc;
  wire [          1:0] dc_code;
  wire [          4:0] dc_cw_end;
  wire                 dc_is_read;
  wire                 dc_is_prog;
  wire                 dc_is_sweep;
  wire                 dc_sw_ok;
  wire                 dc_opc_ok;
  wire                 dc_die_ok;
  wire                 dc_rsv_ok;
  wire                 dc_rd_cnt_ok;
  wire                 dc_pg_cnt_ok;
  wire                 dc_code_ok;
  wire                 dc_align_ok;
  wire                 dc_valid;
  wire                 dc_rebuild;
  wire [NUM_CODES+3:0] dc_loaded_pad;
  reg  [          3:0] dc_kind;

  assign dc_w0 = in_desc_q[31:0];
  assign dc_w1 = in_desc_q[63:32];
  assign dc_w2 = in_desc_q[95:64];
  assign dc_w3 = in_desc_q[127:96];
  assign dc_daddr = in_desc_q[191:128];
  assign dc_maddr = in_desc_q[255:192];
  assign dc_w8 = in_x_w8_q;
  assign dc_opc = dc_w0[DESC_OPC_LSB+:8];
  assign dc_die = dc_w1[DESC_DIE_LSB+:8];
  assign dc_cws = dc_w2[DESC_CWS_LSB+:3];
  assign dc_cwc = dc_w2[DESC_CWC_LSB+:4];
  assign dc_code = dc_w2[DESC_CODE_LSB+:2];

  assign dc_is_read = (dc_opc == DOP_READ);
  assign dc_rebuild = dc_is_read && (dc_xmode == XMODE_REBUILD);
  assign dc_is_prog = (dc_opc == DOP_PROGRAM);
  assign dc_is_sweep = (dc_opc == DOP_SWEEP);
  assign dc_opc_ok = (dc_opc >= DOP_READ) && (dc_opc <= DOP_SWEEP);
  assign dc_die_ok = (dc_die < NUM_DIES8);
  // Reserved fields: word 0 [15:10], word 1 [23:20], word 2 [3], [15:10], [31:24], word 8
  // [31:17], words 9, 12-15 (the last three flagged by the fetch in pf_rsv).
  assign dc_rsv_ok     = (dc_w0[15:10] == 6'd0) && (dc_w1[23:20] == 4'd0) && !dc_w2[3] &&
      (dc_w2[15:10] == 6'd0) && (dc_w2[31:24] == 8'd0) && !in_rsv_q;
  // Stripe fields (the Cross-die XOR parity page, "Descriptor and completion fields"). Word 8
  // [16] (sweep apply) is allowed on sweeps only.
  assign dc_xmode = dc_w8[DESC_XMODE_LSB+:2];
  assign dc_xctx = dc_w8[DESC_XCTX_LSB+:4];
  assign dc_xcnt = dc_w8[DESC_XCNT_LSB+:5];
  assign dc_x_rsv_ok = (dc_w8[3:2] == 2'd0) && (dc_w8[15:13] == 3'd0) && !dc_w8[16];
  assign dc_x_ctx_ok = ({1'b0, dc_xctx} < XOR_CTX5);
  always @* begin
    case (dc_xmode)
      XMODE_NONE:
      dc_x_ok = ((dc_w8 == 17'd0) || (dc_is_sweep && (dc_w8[15:0] == 16'd0))) && !in_x_lnz_q;
      XMODE_MEMBER:
      dc_x_ok = cfg_xor_en && dc_x_rsv_ok && dc_is_prog && dc_x_ctx_ok && (dc_xcnt == 5'd0) &&
          !in_x_lnz_q;
      XMODE_PARITY:
      dc_x_ok = cfg_xor_en && dc_x_rsv_ok && dc_is_prog && dc_x_ctx_ok && (dc_xcnt != 5'd0) &&
          !in_x_lnz_q;
      default:
      dc_x_ok = cfg_xor_en && dc_x_rsv_ok && dc_is_read && (dc_xctx == 4'd0) &&
          (dc_xcnt != 5'd0) && !in_x_lbad_q;
    endcase
  end
  assign dc_cw_end = {2'd0, dc_cws} + {1'b0, dc_cwc};
  assign dc_rd_cnt_ok = (dc_cwc != 4'd0) && (dc_cw_end <= {1'b0, cfg_cw_per_page});
  assign dc_pg_cnt_ok = (dc_cws == 3'd0) && (dc_cwc == cfg_cw_per_page);
  assign dc_loaded_pad = {4'd0, rg_code_loaded};
  assign dc_code_ok = dc_loaded_pad[{1'b0, dc_code}];
  assign dc_align_ok   = (dc_daddr[ALIGN_W-1:0] == {ALIGN_W{1'b0}}) && (dc_maddr[4:0] == 5'd0) &&
      (dc_daddr[63:AXI_AW] == {(64 - AXI_AW) {1'b0}}) &&
      (dc_maddr[63:AXI_AW] == {(64 - AXI_AW) {1'b0}});
  // Read-level sweep (the Read-level tracking page, "Sweep command"): the erase/maintenance
  // ring, one codeword below cw_per_page, a loaded code, a result address aligned to 32 bytes
  // (or 0) within AXI_AW; the feature address, word 3 and the metadata address are reserved.
  assign dc_sw_ok      = (in_ring_q == RING_MAINT) && (dc_cwc == 4'd1) &&
      ({1'b0, dc_cws} < cfg_cw_per_page) && dc_code_ok && (dc_daddr[4:0] == 5'd0) &&
      (dc_daddr[63:AXI_AW] == {(64 - AXI_AW) {1'b0}}) && (dc_maddr == 64'd0) &&
      (dc_w2[DESC_FADDR_LSB+:8] == 8'd0) && (dc_w3 == 32'd0);
  assign dc_valid      = dc_opc_ok && dc_die_ok && dc_rsv_ok && dc_x_ok &&
      (!(dc_is_read || dc_is_prog) || (dc_code_ok && dc_align_ok)) &&
      (!dc_is_read || dc_rd_cnt_ok) && (!dc_is_prog || dc_pg_cnt_ok) &&
      (!dc_is_sweep || dc_sw_ok);

  always @* begin
    case (dc_opc)
      DOP_READ: dc_kind = OPK_READ;
      DOP_PROGRAM: dc_kind = OPK_PROGRAM;
      DOP_ERASE: dc_kind = OPK_ERASE;
      DOP_RESET: dc_kind = OPK_RESET;
      DOP_READ_ID: dc_kind = OPK_READ_ID;
      DOP_READ_STATUS: dc_kind = OPK_READ_STATUS;
      DOP_GET_FEAT: dc_kind = OPK_GET_FEAT;
      DOP_SWEEP: dc_kind = OPK_SWEEP;
      default: dc_kind = OPK_SET_FEAT;
    endcase
  end

  // Tag-table fields and the dispatch payload, registered at the end of DEC.

  always @(posedge clk) begin
    if (in_state_q == IN_DEC && in_mem_q) begin
      // A member read of the rebuild engine: a read of its ring with the entry's die, row and
      // code; it writes no completion entry, so its slot, head and command id are not used.
      tw_ring <= in_m_ring_q;
      tw_slot <= 16'd0;
      tw_head <= 16'd0;
      tw_cid <= CID_NONE;
      tw_row <= in_m_row_q;
      tw_die <= in_m_die_q;
      tw_cw_start <= in_m_cws_q;
      tw_cw_expect <= in_m_cwc_q;
      tw_daddr <= {AXI_AW{1'b0}};
      tw_maddr <= {AXI_AW{1'b0}};
      tw_status <= ST_OK;
      tw_immediate <= 1'b0;
      dp_kind <= OPK_READ;
      dp_is_prog <= 1'b0;
      dp_cw_cnt <= in_m_cwc_q;
      dp_code <= in_m_code_q;
      dp_faddr <= 8'd0;
      dp_fdata <= 32'd0;
      dp_nopair <= in_m_nopair_q;
      dp_nocache <= in_m_nocache_q;
      dp_xor <= 11'd0;
    end else if (in_state_q == IN_DEC) begin
      tw_ring <= in_ring_q;
      tw_slot <= in_slot_q;
      tw_head <= (in_slot_q + 16'd1 == cfg_sq_size[in_ring_q*16+:16]) ? 16'd0 : in_slot_q + 16'd1;
      tw_cid <= in_err_q ? CID_NONE : dc_w0[DESC_CID_LSB+:16];
      tw_row <= in_err_q ? 20'd0 : dc_w1[DESC_ROW_W-1:0];
      tw_die <= in_err_q ? 8'd0 : dc_die;
      tw_cw_start <= dc_cws;
      tw_cw_expect <= (!in_err_q && dc_valid && dc_is_read) ? dc_cwc : 4'd0;
      tw_daddr <= dc_daddr[AXI_AW-1:0];
      tw_maddr <= dc_maddr[AXI_AW-1:0];
      tw_status <= in_err_q ? ST_FETCH_ERR : (dc_valid ? ST_OK : ST_INVALID);
      tw_immediate <= in_err_q || !dc_valid;
      dp_kind <= dc_kind;
      dp_is_prog <= dc_is_prog;
      dp_cw_cnt <= dc_cwc;
      dp_code <= dc_code;
      dp_faddr <= dc_w2[DESC_FADDR_LSB+:8];
      // A sweep carries its apply flag in the feature-data field (bit 0) to the sequencer.
      dp_fdata <= dc_is_sweep ? {31'd0, dc_w8[DESC_SWP_APPLY]} : dc_w3;
      dp_nopair <= dc_w0[DESC_FLAG_NOPAIR];
      dp_nocache <= dc_w0[DESC_FLAG_NOCACHE];
      dp_xor <= {dc_xmode, dc_xctx, dc_xcnt};
    end
    if (in_state_q == IN_DEC) begin
      rj_len  <= dc_xcnt;
      rj_list <= in_x_la_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_valid <= 1'b0;
      tw_valid <= 1'b0;
      rj_valid <= 1'b0;
    end else begin
      // The tag-table write pulses in the first WRITE cycle, and the dispatch push is offered
      // from that cycle on: the tag's entries (and its cleared abort mark) are in place by the
      // time the command leaves the dispatch queue.
      // A valid rebuild read goes to the rebuild engine, whose job register was free at the
      // grant and is filled by nothing else.
      if (in_state_q == IN_DEC) begin
        dp_valid <= in_mem_q || (!in_err_q && dc_valid && !dc_rebuild);
      end else if (dp_valid && dp_ready) begin
        dp_valid <= 1'b0;
      end
      rj_valid <= (in_state_q == IN_DEC) && !in_mem_q && !in_err_q && dc_valid && dc_rebuild;
      tw_valid <= (in_state_q == IN_DEC);
    end
  end

endmodule
