// bnf_fifo_async_reader: read-side driver of the asynchronous FIFO testbench.
//
// Drives rd_ready low with probability stall_pct percent per cycle and passes every word taken
// (rd_valid && rd_ready) to the scoreboard. While the read domain is in reset rd_ready is low.
// Counts the cycles with rd_valid low (the FIFO looked empty).
class bnf_fifo_async_reader #(
    int WIDTH = 8
);
  virtual bnf_fifo_async_rd_if #(WIDTH) vif;
  bnf_fifo_async_scoreboard #(WIDTH) sb;
  int unsigned stall_pct;
  longint unsigned empty_cycles;
  longint unsigned taken;

  function new(virtual bnf_fifo_async_rd_if #(WIDTH) vif, bnf_fifo_async_scoreboard#(WIDTH) sb);
    this.vif     = vif;
    this.sb      = sb;
    stall_pct    = 0;
    empty_cycles = 0;
    taken        = 0;
  endfunction

  task run();
    vif.ready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.ready <= 1'b0;
      end else begin
        if (vif.valid && vif.ready) begin
          sb.take(vif.data);
          taken++;
        end
        if (!vif.valid) begin
          empty_cycles++;
        end
        vif.ready <= ($urandom_range(99) >= stall_pct);
      end
    end
  endtask
endclass
