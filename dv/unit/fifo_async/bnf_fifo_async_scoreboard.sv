// bnf_fifo_async_scoreboard: reference queue of the asynchronous FIFO testbench.
//
// The writer reports every accepted word, the reader every word it takes. A word taken must be
// the oldest one accepted and not yet taken; no word may be accepted while DEPTH words are held
// (the FIFO was written full) and none taken while none is held (read empty). A reset of both
// sides discards the held words.
class bnf_fifo_async_scoreboard #(
    int WIDTH = 8
);
  int unsigned depth;
  logic [WIDTH-1:0] held_q[$];
  longint unsigned accepted;
  longint unsigned taken;
  longint unsigned discarded;
  int unsigned max_held;
  int unsigned errors;
  string first_error;

  function new(int unsigned depth);
    this.depth  = depth;
    accepted    = 0;
    taken       = 0;
    discarded   = 0;
    max_held    = 0;
    errors      = 0;
    first_error = "";
  endfunction

  function void error(string msg);
    if (errors == 0) begin
      first_error = msg;
    end
    errors++;
    $display("[%0t] scoreboard error: %s", $time, msg);
  endfunction

  function void accept(logic [WIDTH-1:0] data);
    if (held_q.size() >= depth) begin
      error($sformatf("word %h accepted while %0d words held (written full)", data, held_q.size()));
    end
    held_q.push_back(data);
    accepted++;
    if (held_q.size() > max_held) begin
      max_held = held_q.size();
    end
  endfunction

  function void take(logic [WIDTH-1:0] data);
    if (held_q.size() == 0) begin
      error($sformatf("word %h taken while none held (read empty)", data));
      return;
    end
    if (data !== held_q[0]) begin
      error($sformatf("word %h taken, expected %h (word %0d)", data, held_q[0], taken));
    end
    void'(held_q.pop_front());
    taken++;
  endfunction

  function void reset_both();
    discarded += held_q.size();
    held_q.delete();
  endfunction

  function int unsigned held();
    return held_q.size();
  endfunction
endclass
