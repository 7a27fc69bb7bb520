// bnf_fifo_async_writer: write-side driver of the asynchronous FIFO testbench.
//
// Offers random words; a cycle without an offer happens with probability stall_pct percent. An
// offered word and wr_valid are held until wr_ready (the source rule). Each accepted word goes
// to the scoreboard. While the write domain is in reset nothing is offered. Counts the cycles
// with wr_valid && !wr_ready (the FIFO was full).
class bnf_fifo_async_writer #(
    int WIDTH = 8
);
  virtual bnf_fifo_async_wr_if #(WIDTH) vif;
  bnf_fifo_async_scoreboard #(WIDTH) sb;
  int unsigned stall_pct;
  longint unsigned to_send;
  longint unsigned full_cycles;
  longint unsigned accepted;

  function new(virtual bnf_fifo_async_wr_if #(WIDTH) vif, bnf_fifo_async_scoreboard#(WIDTH) sb);
    this.vif    = vif;
    this.sb     = sb;
    stall_pct   = 0;
    to_send     = 0;
    full_cycles = 0;
    accepted    = 0;
  endfunction

  function logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] w;
    for (int i = 0; i < WIDTH; i++) begin
      w[i] = 1'($urandom());
    end
    return w;
  endfunction

  task run();
    vif.valid <= 1'b0;
    vif.data  <= '0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        vif.valid <= 1'b0;
      end else begin
        if (vif.valid && vif.ready) begin
          sb.accept(vif.data);
          accepted++;
        end
        if (vif.valid && !vif.ready) begin
          full_cycles++;
        end else if (to_send != 0 && $urandom_range(99) >= stall_pct) begin
          vif.valid <= 1'b1;
          vif.data  <= random_word();
          to_send--;
        end else begin
          vif.valid <= 1'b0;
        end
      end
    end
  endtask
endclass
