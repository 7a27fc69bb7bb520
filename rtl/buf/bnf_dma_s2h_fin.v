// bnf_dma_s2h_fin: finish step of the slot-to-host DMA: free the slot, then report the sector.
//
// Function: takes the lowest-numbered context whose transfer has ended (fn_req), frees its slot
//   (ds_free), then reports ds_done with its recovery context and status: ABORTED, else
//   HOST_WR_ERR after a write error response, else UNCORR after a CRC mismatch, else OK. One
//   context at a time.
// Latency: ds_free one cycle after a request is taken, ds_done the cycle after the free.
// Handshakes: ds_free and ds_done valid/ready, driven from the step register (payload stable
//   while valid); fn_done is the ds_done handshake of context fn_ctx.
`include "bnf_assert.vh"
module bnf_dma_s2h_fin #(
    parameter integer NC     = 5,
    parameter integer CXW    = 3,
    parameter integer SLOT_W = 7
) (
    // clock and reset
    input  wire                 clk,
    input  wire                 rst_n,
    // contexts (context k in bit k or [k*SLOT_W +: SLOT_W])
    input  wire [       NC-1:0] fn_req,
    input  wire [       NC-1:0] cx_abort,
    input  wire [       NC-1:0] cx_werr,
    input  wire [       NC-1:0] cx_crcerr,
    input  wire [NC*SLOT_W-1:0] cx_slot,
    input  wire [NC*SLOT_W-1:0] cx_ctx,
    // slot free
    output wire                 ds_free_valid,
    input  wire                 ds_free_ready,
    output wire [   SLOT_W-1:0] ds_free_slot,
    // sector report
    output wire                 ds_done_valid,
    input  wire                 ds_done_ready,
    output wire [   SLOT_W-1:0] ds_done_ctx,
    output wire [          7:0] ds_done_status,
    // the context whose report was taken
    output wire                 fn_done,
    output wire [      CXW-1:0] fn_ctx
);
  // The shared encodings are included whole; this module uses a few of them.
  /* verilator lint_off UNUSEDPARAM */
  `include "bnf_defs.vh"
  /* verilator lint_on UNUSEDPARAM */
  // Finish steps
  localparam [1:0] FN_IDLE = 2'd0;
  localparam [1:0] FN_FREE = 2'd1;  // ds_free of the slot
  localparam [1:0] FN_DONE = 2'd2;  // ds_done to the recovery controller
  `BNF_ELAB_CHECK(g_chk_nc, NC >= 1 && NC <= (1 << CXW))

  reg     [    1:0] fn_st_q;
  reg     [    1:0] fn_st_nxt;
  reg     [CXW-1:0] fn_ctx_q;
  reg     [CXW-1:0] fn_pick;
  wire              fn_start;
  wire              fn_free_fire;
  wire              fn_done_fire;
  reg     [    7:0] fn_status;

  // Lowest-numbered finished context.
  integer           p;
  always @* begin
    fn_pick = {CXW{1'b0}};
    for (p = NC - 1; p >= 0; p = p - 1) begin
      if (fn_req[p]) begin
        fn_pick = p[CXW-1:0];
      end
    end
  end

  assign fn_start     = (fn_st_q == FN_IDLE) && (|fn_req);
  assign fn_free_fire = (fn_st_q == FN_FREE) && ds_free_ready;
  assign fn_done_fire = (fn_st_q == FN_DONE) && ds_done_ready;

  always @* begin
    fn_st_nxt = fn_st_q;
    case (fn_st_q)
      FN_IDLE: begin
        if (fn_start) begin
          fn_st_nxt = FN_FREE;
        end
      end
      FN_FREE: begin
        if (fn_free_fire) begin
          fn_st_nxt = FN_DONE;
        end
      end
      default: begin
        if (fn_done_fire) begin
          fn_st_nxt = FN_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_st_q <= FN_IDLE;
    end else begin
      fn_st_q <= fn_st_nxt;
    end
  end

  always @(posedge clk) begin
    if (fn_start) begin
      fn_ctx_q <= fn_pick;
    end
  end

  // Status precedence: ABORTED, HOST_WR_ERR, UNCORR (CRC mismatch), OK.
  always @* begin
    if (cx_abort[fn_ctx_q]) begin
      fn_status = ST_ABORTED;
    end else if (cx_werr[fn_ctx_q]) begin
      fn_status = ST_HOST_WR_ERR;
    end else if (cx_crcerr[fn_ctx_q]) begin
      fn_status = ST_UNCORR;
    end else begin
      fn_status = ST_OK;
    end
  end

  assign ds_free_valid  = (fn_st_q == FN_FREE);
  assign ds_free_slot   = cx_slot[fn_ctx_q*SLOT_W+:SLOT_W];
  assign ds_done_valid  = (fn_st_q == FN_DONE);
  assign ds_done_ctx    = cx_ctx[fn_ctx_q*SLOT_W+:SLOT_W];
  assign ds_done_status = fn_status;
  assign fn_done        = fn_done_fire;
  assign fn_ctx         = fn_ctx_q;

endmodule
