// bnf_sync_pulse_chk: bound checker of bnf_sync_pulse.
//
// Checks the spacing rule (source toggles at least STAGES + 2 destination cycles apart, as seen
// at the destination clock), that the destination never gives more pulses than the source sent,
// that a sent pulse arrives within STAGES + 2 destination cycles, that each destination pulse
// lasts one cycle, and known values after reset.
module bnf_sync_pulse_chk #(
    parameter int STAGES = 2
) (
    input logic src_clk,
    input logic src_rst_n,
    input logic src_pulse,
    input logic src_tgl_q,
    input logic dst_clk,
    input logic dst_rst_n,
    input logic dst_pulse
);

  import bnf_chk_pkg::chk_fail;

  localparam int SPACING = STAGES + 2;
  localparam int ARRIVAL = STAGES + 2;

  logic            both_active;
  logic            tgl_seen_q;
  int unsigned     since_change;
  longint unsigned src_count;
  longint unsigned dst_count;
  int unsigned     pending_cycles;

  // Checking starts once both sides have been reset: before that the state is random.
  logic            src_seen_reset;
  logic            dst_seen_reset;

  initial begin
    src_seen_reset = 1'b0;
    dst_seen_reset = 1'b0;
  end

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_seen_reset <= 1'b1;
    end
  end

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_seen_reset <= 1'b1;
    end
  end

  assign both_active = src_rst_n && dst_rst_n && src_seen_reset && dst_seen_reset;

  always @(posedge src_clk or negedge src_rst_n or negedge dst_rst_n) begin
    if (!both_active) begin
      src_count <= 0;
    end else if (src_pulse) begin
      src_count <= src_count + 1;
    end
  end

  // Destination view of the source toggle: spacing, pulse count and arrival time.
  always @(posedge dst_clk or negedge src_rst_n or negedge dst_rst_n) begin
    if (!both_active) begin
      tgl_seen_q     <= 1'b0;
      since_change   <= SPACING;
      dst_count      <= 0;
      pending_cycles <= 0;
    end else begin
      tgl_seen_q <= src_tgl_q;
      if (src_tgl_q != tgl_seen_q) begin
        if (since_change + 1 < SPACING) begin
          chk_fail($sformatf(
                   "%m: source pulses %0d destination cycles apart, minimum %0d",
                   since_change + 1,
                   SPACING
                   ));
        end
        since_change <= 0;
      end else if (since_change < SPACING) begin
        since_change <= since_change + 1;
      end
      if (dst_pulse) begin
        dst_count <= dst_count + 1;
        if (dst_count + 1 > src_count) begin
          chk_fail($sformatf("%m: destination pulse without a source pulse"));
        end
      end
      if (src_count > dst_count + (dst_pulse ? 1 : 0)) begin
        pending_cycles <= pending_cycles + 1;
        if (pending_cycles >= ARRIVAL) begin
          chk_fail($sformatf("%m: source pulse not delivered within %0d cycles", ARRIVAL));
        end
      end else begin
        pending_cycles <= 0;
      end
    end
  end

  a_dst_one_cycle :
  assert property (@(posedge dst_clk) disable iff (!both_active) dst_pulse |=> !dst_pulse)
  else chk_fail($sformatf("%m: destination pulse longer than one cycle"));

  a_no_x :
  assert property (@(posedge dst_clk) disable iff (!both_active) !$isunknown(dst_pulse))
  else chk_fail($sformatf("%m: unknown dst_pulse"));

endmodule

bind bnf_sync_pulse bnf_sync_pulse_chk #(
    .STAGES(STAGES)
) u_bnf_sync_pulse_chk (
    .src_clk  (src_clk),
    .src_rst_n(src_rst_n),
    .src_pulse(src_pulse),
    .src_tgl_q(src_tgl_q),
    .dst_clk  (dst_clk),
    .dst_rst_n(dst_rst_n),
    .dst_pulse(dst_pulse)
);
