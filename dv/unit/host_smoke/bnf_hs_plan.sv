// bnf_hs_plan: what the smoke test's unit stubs answer for one command (keyed by row address),
// and what the test expects the queue manager to have sent for it.
class bnf_hs_plan;

  // answers
  logic        [ 7:0] op_status;
  logic        [31:0] op_data;
  logic        [ 7:0] cw_status                                      [8];
  logic        [ 2:0] cw_tier                                        [8];
  logic        [ 5:0] cw_iter                                        [8];
  logic        [15:0] cw_flips                                       [8];
  logic        [ 3:0] cw_retry                                       [8];
  bit                 cw_crc                                         [8];
  int unsigned        delay;
  bit                 hold;  // answer only after an abort of the tag
  // expectations on the command
  logic        [ 3:0] kind;
  int unsigned        die;
  logic        [ 2:0] cw_start;
  logic        [ 3:0] cw_cnt;
  logic        [47:0] daddr;
  logic        [47:0] maddr;
  // observed
  bit                 seen;
  int                 tag;
  bit                 aborted;

  function new();
    op_status = 8'h00;
    op_data   = 32'h0;
    for (int i = 0; i < 8; i++) begin
      cw_status[i] = 8'h00;
      cw_tier[i]   = 3'd0;
      cw_iter[i]   = 6'd0;
      cw_flips[i]  = 16'd0;
      cw_retry[i]  = 4'd0;
      cw_crc[i]    = 1'b0;
    end
    delay   = 20;
    hold    = 1'b0;
    seen    = 1'b0;
    tag     = -1;
    aborted = 1'b0;
  endfunction

endclass
