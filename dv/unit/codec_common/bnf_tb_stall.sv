// Random stall generator: each cycle, while no stall burst runs, a burst of 1 to max_len cycles
// starts with probability pct percent. pct = 0 never stalls.
class bnf_tb_stall;
  int unsigned pct;
  int unsigned max_len;
  int unsigned left;

  function new(int unsigned pct = 0, int unsigned max_len = 1);
    this.pct = pct;
    this.max_len = (max_len == 0) ? 1 : max_len;
    this.left = 0;
  endfunction

  function void set(int unsigned pct, int unsigned max_len);
    this.pct = pct;
    this.max_len = (max_len == 0) ? 1 : max_len;
    this.left = 0;
  endfunction

  // One call per cycle: 1 means stall this cycle.
  function bit tick();
    if (left == 0 && pct != 0 && $urandom_range(99) < pct) left = $urandom_range(max_len, 1);
    if (left != 0) begin
      left--;
      return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
