// bnf_regs_glob: global, ring, interrupt, scheduler and flash-global registers of the register
// file (0x0000 .. 0x040C and PERF_CTRL at 0x0900; map in the Registers page).
//
// Function: storage of ID .. POOL, the four submission rings, the completion ring, ABORT,
//   CMPL_COAL, ERR_MASK, SCHED_CTRL, AGE_LIMIT, SUSP_LIMIT, TO_*, RETRY and VENDOR_OPC, with
//   byte-strobed writes; the read decode of those offsets and of the status words that live
//   elsewhere (IRQ_STATUS and ERR_STATUS from bnf_regs_irq, ring heads and tails from the queue
//   manager); the doorbell, abort and perf_clear pulses.
// Read port: rd_addr is the APB address of the setup phase; rd_hit, rd_ro and rd_data are
//   combinational (registered by bnf_regs). Write port: wr with wr_addr (the registered address
//   of the access phase), pwdata and pstrb.
// Latency: a field changes the cycle after the write; rg_sq_db, rg_cq_db, rg_abort_valid and
//   rg_perf_clear are registered pulses in the cycle after the write.
`include "bnf_assert.vh"

module bnf_regs_glob #(
    parameter integer NUM_CH      = 8,
    parameter integer DIES_PER_CH = 4,
    parameter integer NUM_TAGS    = 64,
    parameter integer AXI_DW      = 128,
    parameter integer NUM_BF      = 2,
    parameter integer CPC         = 2,
    parameter integer Z_MAX       = 128,
    parameter integer BC_MAX      = 144,
    parameter integer NUM_CODES   = 4,
    parameter integer BUF_SLOTS   = 128,
    parameter integer ERR_BITS    = 12
) (
    // clock and reset
    input  wire                clk,
    input  wire                rst_n,
    // register access
    input  wire                wr,
    input  wire [        15:0] wr_addr,
    input  wire [        31:0] pwdata,
    input  wire [         3:0] pstrb,
    input  wire [        15:0] rd_addr,
    output reg                 rd_hit,
    output reg                 rd_ro,
    output reg  [        31:0] rd_data,
    // status words read here
    input  wire [         7:0] sts_pool_free,
    input  wire [    4*16-1:0] sts_sq_head,
    input  wire [        15:0] sts_cq_tail,
    input  wire                sts_cq_phase,
    input  wire [        14:0] sts_cq_lost,
    input  wire                sts_abort_busy,
    input  wire                sts_abort_found,
    input  wire                sts_irq_pending,
    input  wire [ERR_BITS-1:0] sts_err_status,
    // global control
    output wire                cfg_enable,
    output wire                cfg_rand_en,
    output wire [        22:0] cfg_rand_seed,
    output wire [         3:0] cfg_cw_per_page,
    output wire [         7:0] cfg_pool_read_min,
    // submission rings (ring r in [r*W +: W]) and doorbells
    output wire [    4*64-1:0] cfg_sq_base,
    output wire [    4*16-1:0] cfg_sq_size,
    output wire [    4*16-1:0] cfg_sq_tail,
    output wire [         3:0] rg_sq_db,
    output wire [     4*8-1:0] cfg_sq_weight,
    output wire [     4*8-1:0] cfg_sq_tag_resv,
    // completion ring and abort
    output wire [        63:0] cfg_cq_base,
    output wire [        15:0] cfg_cq_size,
    output wire [        15:0] cfg_cq_head,
    output reg                 rg_cq_db,
    output wire [        15:0] cfg_abort_cid,
    output reg                 rg_abort_valid,
    // interrupt configuration
    output wire [         7:0] cfg_coal_count,
    output wire [        15:0] cfg_coal_timeout,
    output wire [ERR_BITS-1:0] cfg_err_mask,
    // scheduler
    output wire                cfg_mp_en,
    output wire                cfg_cache_en,
    output wire                cfg_susp_en,
    output wire [        15:0] cfg_pair_hold,
    output wire [        15:0] cfg_age_limit,
    output wire [         7:0] cfg_susp_reads,
    output wire [        15:0] cfg_susp_time,
    // flash global
    output wire [        15:0] cfg_to_read,
    output wire [        15:0] cfg_to_prog,
    output wire [        15:0] cfg_to_erase,
    output wire [        15:0] cfg_to_other,
    output wire [         3:0] cfg_retry_max,
    output wire [         7:0] cfg_opc_suspend,
    output wire [         7:0] cfg_opc_resume,
    output wire [         7:0] cfg_feat_read_offset,
    output wire [         2:0] cfg_stat_susp_bit,
    // counter clear
    output reg                 rg_perf_clear
);

  // Register byte offsets (the Registers page)
  localparam [15:0] A_ID = 16'h0000;
  localparam [15:0] A_VERSION = 16'h0004;
  localparam [15:0] A_CONFIG0 = 16'h0008;
  localparam [15:0] A_CONFIG1 = 16'h000C;
  localparam [15:0] A_CTRL = 16'h0010;
  localparam [15:0] A_RAND_SEED = 16'h0014;
  localparam [15:0] A_PAGE_CFG = 16'h0018;
  localparam [15:0] A_POOL = 16'h001C;
  localparam [15:0] A_SQ_BASE = 16'h0100;  // ring r at A_SQ_BASE + A_SQ_STRIDE * r
  localparam [15:0] A_SQ_STRIDE = 16'h0020;
  localparam [15:0] A_SQ_BASE_LO = 16'h0000;  // offsets within a ring
  localparam [15:0] A_SQ_BASE_HI = 16'h0004;
  localparam [15:0] A_SQ_SIZE = 16'h0008;
  localparam [15:0] A_SQ_TAIL = 16'h000C;
  localparam [15:0] A_SQ_HEAD = 16'h0010;
  localparam [15:0] A_SQ_ARB = 16'h0014;
  localparam [15:0] A_CQ_BASE_LO = 16'h0180;
  localparam [15:0] A_CQ_BASE_HI = 16'h0184;
  localparam [15:0] A_CQ_SIZE = 16'h0188;
  localparam [15:0] A_CQ_HEAD = 16'h018C;
  localparam [15:0] A_CQ_TAIL = 16'h0190;
  localparam [15:0] A_ABORT = 16'h01A0;
  localparam [15:0] A_ABORT_STATUS = 16'h01A4;
  localparam [15:0] A_IRQ_STATUS = 16'h0200;
  localparam [15:0] A_CMPL_COAL = 16'h0204;
  localparam [15:0] A_ERR_STATUS = 16'h0208;
  localparam [15:0] A_ERR_MASK = 16'h020C;
  localparam [15:0] A_SCHED_CTRL = 16'h0300;
  localparam [15:0] A_AGE_LIMIT = 16'h0304;
  localparam [15:0] A_SUSP_LIMIT = 16'h0308;
  localparam [15:0] A_TO_READ_PROG = 16'h0400;
  localparam [15:0] A_TO_ERASE_OTHER = 16'h0404;
  localparam [15:0] A_RETRY = 16'h0408;
  localparam [15:0] A_VENDOR_OPC = 16'h040C;
  localparam [15:0] A_PERF_CTRL = 16'h0900;
  localparam integer NUM_RINGS = 4;
  localparam [31:0] ID_VALUE = 32'h424E_4643;
  localparam [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam [31:0] CONFIG0_VALUE = {
    CPC[3:0], NUM_BF[3:0], AXI_DW[10:3], NUM_TAGS[7:0], DIES_PER_CH[3:0], NUM_CH[3:0]
  };
  localparam [31:0] CONFIG1_VALUE = {BUF_SLOTS[9:2], BC_MAX[11:0], NUM_CODES[3:0], Z_MAX[7:0]};
  // Reset values (the Registers page)
  localparam [7:0] RST_POOL_MIN = BUF_SLOTS[9:2];
  localparam [7:0] RST_TAG_RESV0 = NUM_TAGS[10:3];

  `BNF_ELAB_CHECK(g_chk_err_bits, ERR_BITS >= 1 && ERR_BITS <= 32)
  `BNF_ELAB_CHECK(g_chk_slots, BUF_SLOTS >= 4 && BUF_SLOTS <= 1023)

  // ---------------------------------------------------------------------------------------------
  // Register storage
  // ---------------------------------------------------------------------------------------------
  reg                     rg_enable_q;
  reg                     rg_rand_en_q;
  reg  [            22:0] rg_rand_seed_q;
  reg  [             3:0] rg_cw_per_page_q;
  reg  [             7:0] rg_pool_min_q;
  wire [NUM_RINGS*64-1:0] rg_sq_base_q;
  wire [NUM_RINGS*16-1:0] rg_sq_size_q;
  wire [NUM_RINGS*16-1:0] rg_sq_tail_q;
  wire [ NUM_RINGS*8-1:0] rg_sq_weight_q;
  wire [ NUM_RINGS*8-1:0] rg_sq_resv_q;
  reg  [            63:0] rg_cq_base_q;
  reg  [            15:0] rg_cq_size_q;
  reg  [            15:0] rg_cq_head_q;
  reg  [            15:0] rg_abort_cid_q;
  reg  [             7:0] rg_coal_count_q;
  reg  [            15:0] rg_coal_timeout_q;
  reg  [    ERR_BITS-1:0] rg_err_mask_q;
  reg                     rg_mp_en_q;
  reg                     rg_cache_en_q;
  reg                     rg_susp_en_q;
  reg  [            15:0] rg_pair_hold_q;
  reg  [            15:0] rg_age_limit_q;
  reg  [             7:0] rg_susp_reads_q;
  reg  [            15:0] rg_susp_time_q;
  reg  [            15:0] rg_to_read_q;
  reg  [            15:0] rg_to_prog_q;
  reg  [            15:0] rg_to_erase_q;
  reg  [            15:0] rg_to_other_q;
  reg  [             3:0] rg_retry_max_q;
  reg  [             7:0] rg_opc_susp_q;
  reg  [             7:0] rg_opc_resume_q;
  reg  [             7:0] rg_feat_roff_q;
  reg  [             2:0] rg_stat_susp_q;
  wire [            31:0] gl_wmask;

  assign gl_wmask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  // Byte-strobed merge of the written word into the current value of a register.
  function automatic [31:0] f_merge(input [31:0] cur, input [31:0] wdata, input [31:0] wmask);
    begin
      f_merge = (cur & ~wmask) | (wdata & wmask);
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read decode (setup phase)
  // ---------------------------------------------------------------------------------------------
  // Global, completion-ring, interrupt, scheduler and flash-global words.
  always @* begin : p_rd_glob
    integer i;
    rd_hit  = 1'b1;
    rd_ro   = 1'b0;
    rd_data = 32'd0;
    case (rd_addr)
      A_ID: begin
        rd_ro   = 1'b1;
        rd_data = ID_VALUE;
      end
      A_VERSION: begin
        rd_ro   = 1'b1;
        rd_data = VERSION_VALUE;
      end
      A_CONFIG0: begin
        rd_ro   = 1'b1;
        rd_data = CONFIG0_VALUE;
      end
      A_CONFIG1: begin
        rd_ro   = 1'b1;
        rd_data = CONFIG1_VALUE;
      end
      A_CTRL: rd_data = {30'd0, rg_rand_en_q, rg_enable_q};
      A_RAND_SEED: rd_data = {9'd0, rg_rand_seed_q};
      A_PAGE_CFG: rd_data = {28'd0, rg_cw_per_page_q};
      A_POOL: rd_data = {8'd0, sts_pool_free, 8'd0, rg_pool_min_q};
      A_CQ_BASE_LO: rd_data = rg_cq_base_q[31:0];
      A_CQ_BASE_HI: rd_data = rg_cq_base_q[63:32];
      A_CQ_SIZE: rd_data = {16'd0, rg_cq_size_q};
      A_CQ_HEAD: rd_data = {16'd0, rg_cq_head_q};
      A_CQ_TAIL: begin
        rd_ro   = 1'b1;
        rd_data = {sts_cq_lost, sts_cq_phase, sts_cq_tail};
      end
      A_ABORT: rd_data = 32'd0;
      A_ABORT_STATUS: begin
        rd_ro   = 1'b1;
        rd_data = {30'd0, sts_abort_found, sts_abort_busy};
      end
      A_IRQ_STATUS: rd_data = {31'd0, sts_irq_pending};
      A_CMPL_COAL: rd_data = {rg_coal_timeout_q, 8'd0, rg_coal_count_q};
      A_ERR_STATUS: rd_data = {{(32 - ERR_BITS) {1'b0}}, sts_err_status};
      A_ERR_MASK: rd_data = {{(32 - ERR_BITS) {1'b0}}, rg_err_mask_q};
      A_SCHED_CTRL: rd_data = {rg_pair_hold_q, 13'd0, rg_susp_en_q, rg_cache_en_q, rg_mp_en_q};
      A_AGE_LIMIT: rd_data = {16'd0, rg_age_limit_q};
      A_SUSP_LIMIT: rd_data = {rg_susp_time_q, 8'd0, rg_susp_reads_q};
      A_TO_READ_PROG: rd_data = {rg_to_prog_q, rg_to_read_q};
      A_TO_ERASE_OTHER: rd_data = {rg_to_other_q, rg_to_erase_q};
      A_RETRY: rd_data = {28'd0, rg_retry_max_q};
      A_VENDOR_OPC:
      rd_data = {5'd0, rg_stat_susp_q, rg_feat_roff_q, rg_opc_resume_q, rg_opc_susp_q};
      A_PERF_CTRL: rd_data = 32'd0;
      default: begin
        rd_hit  = 1'b0;
        rd_data = 32'd0;
      end
    endcase
    // Submission rings: a ring word replaces the (missed) default above.
    for (i = 0; i < NUM_RINGS; i = i + 1) begin
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_BASE_LO) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_data = rg_sq_base_q[i*64+:32];
      end
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_BASE_HI) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_data = rg_sq_base_q[i*64+32+:32];
      end
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_SIZE) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_data = {16'd0, rg_sq_size_q[i*16+:16]};
      end
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_TAIL) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_data = {16'd0, rg_sq_tail_q[i*16+:16]};
      end
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_HEAD) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b1;
        rd_data = {16'd0, sts_sq_head[i*16+:16]};
      end
      if (rd_addr == A_SQ_BASE + A_SQ_STRIDE * i[15:0] + A_SQ_ARB) begin
        rd_hit  = 1'b1;
        rd_ro   = 1'b0;
        rd_data = {8'd0, rg_sq_resv_q[i*8+:8], 8'd0, rg_sq_weight_q[i*8+:8]};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Writes (access phase)
  // ---------------------------------------------------------------------------------------------
  // Merged words are whole register images; only their field bits are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] wm_ctrl;
  wire [31:0] wm_seed;
  wire [31:0] wm_page;
  wire [31:0] wm_pool;
  wire [31:0] wm_cq_lo;
  wire [31:0] wm_cq_hi;
  wire [31:0] wm_cq_size;
  wire [31:0] wm_cq_head;
  wire [31:0] wm_abort;
  wire [31:0] wm_coal;
  wire [31:0] wm_err_mask;
  wire [31:0] wm_sched;
  wire [31:0] wm_age;
  wire [31:0] wm_susp;
  wire [31:0] wm_to_rp;
  wire [31:0] wm_to_eo;
  wire [31:0] wm_retry;
  wire [31:0] wm_vendor;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wm_ctrl = f_merge({30'd0, rg_rand_en_q, rg_enable_q}, pwdata, gl_wmask);
  assign wm_seed = f_merge({9'd0, rg_rand_seed_q}, pwdata, gl_wmask);
  assign wm_page = f_merge({28'd0, rg_cw_per_page_q}, pwdata, gl_wmask);
  assign wm_pool = f_merge({24'd0, rg_pool_min_q}, pwdata, gl_wmask);
  assign wm_cq_lo = f_merge(rg_cq_base_q[31:0], pwdata, gl_wmask);
  assign wm_cq_hi = f_merge(rg_cq_base_q[63:32], pwdata, gl_wmask);
  assign wm_cq_size = f_merge({16'd0, rg_cq_size_q}, pwdata, gl_wmask);
  assign wm_cq_head = f_merge({16'd0, rg_cq_head_q}, pwdata, gl_wmask);
  assign wm_abort = f_merge({16'd0, rg_abort_cid_q}, pwdata, gl_wmask);
  assign wm_coal = f_merge({rg_coal_timeout_q, 8'd0, rg_coal_count_q}, pwdata, gl_wmask);
  assign wm_err_mask = f_merge({{(32 - ERR_BITS) {1'b0}}, rg_err_mask_q}, pwdata, gl_wmask);
  assign wm_sched = f_merge(
      {rg_pair_hold_q, 13'd0, rg_susp_en_q, rg_cache_en_q, rg_mp_en_q}, pwdata, gl_wmask
  );
  assign wm_age = f_merge({16'd0, rg_age_limit_q}, pwdata, gl_wmask);
  assign wm_susp = f_merge({rg_susp_time_q, 8'd0, rg_susp_reads_q}, pwdata, gl_wmask);
  assign wm_to_rp = f_merge({rg_to_prog_q, rg_to_read_q}, pwdata, gl_wmask);
  assign wm_to_eo = f_merge({rg_to_other_q, rg_to_erase_q}, pwdata, gl_wmask);
  assign wm_retry = f_merge({28'd0, rg_retry_max_q}, pwdata, gl_wmask);
  assign wm_vendor = f_merge(
      {5'd0, rg_stat_susp_q, rg_feat_roff_q, rg_opc_resume_q, rg_opc_susp_q}, pwdata, gl_wmask
  );

  // Global and completion-ring registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_enable_q      <= 1'b0;
      rg_rand_en_q     <= 1'b1;
      rg_rand_seed_q   <= 23'h5A5A5A;
      rg_cw_per_page_q <= 4'd8;
      rg_pool_min_q    <= RST_POOL_MIN;
      rg_cq_base_q     <= 64'd0;
      rg_cq_size_q     <= 16'd0;
      rg_cq_head_q     <= 16'd0;
      rg_abort_cid_q   <= 16'd0;
    end else if (wr) begin
      case (wr_addr)
        A_CTRL: begin
          rg_enable_q  <= wm_ctrl[0];
          rg_rand_en_q <= wm_ctrl[1];
        end
        A_RAND_SEED: rg_rand_seed_q <= wm_seed[22:0];
        A_PAGE_CFG: rg_cw_per_page_q <= wm_page[3:0];
        A_POOL: rg_pool_min_q <= wm_pool[7:0];
        A_CQ_BASE_LO: rg_cq_base_q[31:0] <= wm_cq_lo;
        A_CQ_BASE_HI: rg_cq_base_q[63:32] <= wm_cq_hi;
        A_CQ_SIZE: rg_cq_size_q <= wm_cq_size[15:0];
        A_CQ_HEAD: rg_cq_head_q <= wm_cq_head[15:0];
        A_ABORT: rg_abort_cid_q <= wm_abort[15:0];
        default: begin
        end
      endcase
    end
  end

  // Submission ring registers, one set per ring.
  genvar gr;
  generate
    for (gr = 0; gr < NUM_RINGS; gr = gr + 1) begin : g_ring
      localparam [15:0] RING_A = A_SQ_BASE + A_SQ_STRIDE * gr;
      localparam [7:0] RST_WEIGHT = (gr == 0) ? 8'd8 : 8'd2;
      localparam [7:0] RST_RESV = (gr == 0) ? RST_TAG_RESV0 : 8'd0;
      reg  [63:0] base_q;
      reg  [15:0] size_q;
      reg  [15:0] tail_q;
      reg  [ 7:0] weight_q;
      reg  [ 7:0] resv_q;
      reg         db_q;
      // Merged register images; only their field bits are stored.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [31:0] size_m;
      wire [31:0] tail_m;
      wire [31:0] arb_m;
      /* verilator lint_on UNUSEDSIGNAL */

      assign size_m = f_merge({16'd0, size_q}, pwdata, gl_wmask);
      assign tail_m = f_merge({16'd0, tail_q}, pwdata, gl_wmask);
      assign arb_m  = f_merge({8'd0, resv_q, 8'd0, weight_q}, pwdata, gl_wmask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          base_q   <= 64'd0;
          size_q   <= 16'd0;
          tail_q   <= 16'd0;
          weight_q <= RST_WEIGHT;
          resv_q   <= RST_RESV;
        end else if (wr) begin
          case (wr_addr)
            RING_A + A_SQ_BASE_LO: base_q[31:0] <= f_merge(base_q[31:0], pwdata, gl_wmask);
            RING_A + A_SQ_BASE_HI: base_q[63:32] <= f_merge(base_q[63:32], pwdata, gl_wmask);
            RING_A + A_SQ_SIZE: size_q <= size_m[15:0];
            RING_A + A_SQ_TAIL: tail_q <= tail_m[15:0];
            RING_A + A_SQ_ARB: begin
              weight_q <= arb_m[7:0];
              resv_q   <= arb_m[23:16];
            end
            default: begin
            end
          endcase
        end
      end

      // Doorbell pulse the cycle after the tail write.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          db_q <= 1'b0;
        end else begin
          db_q <= wr && (wr_addr == RING_A + A_SQ_TAIL);
        end
      end

      assign rg_sq_base_q[gr*64+:64] = base_q;
      assign rg_sq_size_q[gr*16+:16] = size_q;
      assign rg_sq_tail_q[gr*16+:16] = tail_q;
      assign rg_sq_weight_q[gr*8+:8] = weight_q;
      assign rg_sq_resv_q[gr*8+:8]   = resv_q;
      assign rg_sq_db[gr]            = db_q;
    end
  endgenerate

  // Interrupt, scheduler and flash global registers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_coal_count_q   <= 8'd1;
      rg_coal_timeout_q <= 16'd0;
      rg_err_mask_q     <= {ERR_BITS{1'b0}};
      rg_mp_en_q        <= 1'b1;
      rg_cache_en_q     <= 1'b1;
      rg_susp_en_q      <= 1'b1;
      rg_pair_hold_q    <= 16'd16384;
      rg_age_limit_q    <= 16'd2048;
      rg_susp_reads_q   <= 8'd8;
      rg_susp_time_q    <= 16'd1024;
      rg_to_read_q      <= 16'd64;
      rg_to_prog_q      <= 16'd1024;
      rg_to_erase_q     <= 16'd4096;
      rg_to_other_q     <= 16'd64;
      rg_retry_max_q    <= 4'd2;
      rg_opc_susp_q     <= 8'h84;
      rg_opc_resume_q   <= 8'hD2;
      rg_feat_roff_q    <= 8'h89;
      rg_stat_susp_q    <= 3'd2;
    end else if (wr) begin
      case (wr_addr)
        A_CMPL_COAL: begin
          rg_coal_count_q   <= wm_coal[7:0];
          rg_coal_timeout_q <= wm_coal[31:16];
        end
        A_ERR_MASK: rg_err_mask_q <= wm_err_mask[ERR_BITS-1:0];
        A_SCHED_CTRL: begin
          rg_mp_en_q    <= wm_sched[0];
          rg_cache_en_q <= wm_sched[1];
          rg_susp_en_q  <= wm_sched[2];
          rg_pair_hold_q <= wm_sched[31:16];
        end
        A_AGE_LIMIT: rg_age_limit_q <= wm_age[15:0];
        A_SUSP_LIMIT: begin
          rg_susp_reads_q <= wm_susp[7:0];
          rg_susp_time_q  <= wm_susp[31:16];
        end
        A_TO_READ_PROG: begin
          rg_to_read_q <= wm_to_rp[15:0];
          rg_to_prog_q <= wm_to_rp[31:16];
        end
        A_TO_ERASE_OTHER: begin
          rg_to_erase_q <= wm_to_eo[15:0];
          rg_to_other_q <= wm_to_eo[31:16];
        end
        A_RETRY: rg_retry_max_q <= wm_retry[3:0];
        A_VENDOR_OPC: begin
          rg_opc_susp_q   <= wm_vendor[7:0];
          rg_opc_resume_q <= wm_vendor[15:8];
          rg_feat_roff_q  <= wm_vendor[23:16];
          rg_stat_susp_q  <= wm_vendor[26:24];
        end
        default: begin
        end
      endcase
    end
  end

  // Registered pulses: completion doorbell, abort, perf_clear (ring doorbells in g_ring).
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_cq_db       <= 1'b0;
      rg_abort_valid <= 1'b0;
      rg_perf_clear  <= 1'b0;
    end else begin
      rg_cq_db       <= wr && (wr_addr == A_CQ_HEAD);
      rg_abort_valid <= wr && (wr_addr == A_ABORT);
      rg_perf_clear  <= wr && (wr_addr == A_PERF_CTRL) && pstrb[0] && pwdata[0];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration outputs
  // ---------------------------------------------------------------------------------------------
  assign cfg_enable           = rg_enable_q;
  assign cfg_rand_en          = rg_rand_en_q;
  assign cfg_rand_seed        = rg_rand_seed_q;
  assign cfg_cw_per_page      = rg_cw_per_page_q;
  assign cfg_pool_read_min    = rg_pool_min_q;
  assign cfg_sq_base          = rg_sq_base_q;
  assign cfg_sq_size          = rg_sq_size_q;
  assign cfg_sq_tail          = rg_sq_tail_q;
  assign cfg_sq_weight        = rg_sq_weight_q;
  assign cfg_sq_tag_resv      = rg_sq_resv_q;
  assign cfg_cq_base          = rg_cq_base_q;
  assign cfg_cq_size          = rg_cq_size_q;
  assign cfg_cq_head          = rg_cq_head_q;
  assign cfg_abort_cid        = rg_abort_cid_q;
  assign cfg_coal_count       = rg_coal_count_q;
  assign cfg_coal_timeout     = rg_coal_timeout_q;
  assign cfg_err_mask         = rg_err_mask_q;
  assign cfg_mp_en            = rg_mp_en_q;
  assign cfg_cache_en         = rg_cache_en_q;
  assign cfg_susp_en          = rg_susp_en_q;
  assign cfg_pair_hold        = rg_pair_hold_q;
  assign cfg_age_limit        = rg_age_limit_q;
  assign cfg_susp_reads       = rg_susp_reads_q;
  assign cfg_susp_time        = rg_susp_time_q;
  assign cfg_to_read          = rg_to_read_q;
  assign cfg_to_prog          = rg_to_prog_q;
  assign cfg_to_erase         = rg_to_erase_q;
  assign cfg_to_other         = rg_to_other_q;
  assign cfg_retry_max        = rg_retry_max_q;
  assign cfg_opc_suspend      = rg_opc_susp_q;
  assign cfg_opc_resume       = rg_opc_resume_q;
  assign cfg_feat_read_offset = rg_feat_roff_q;
  assign cfg_stat_susp_bit    = rg_stat_susp_q;

endmodule
