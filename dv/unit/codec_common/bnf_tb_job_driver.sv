// Job driver: sends queued payloads on a valid/ready handshake with random gaps before each job
// (valid low for a random burst); valid and payload stay stable until ready. Records the cycle
// of every accepted job. With a partner driver, job k is presented only once the partner has
// sent its jobs 0 .. k - 1 (the recovery controller's pairing of combiner and min-sum jobs).
class bnf_tb_job_driver;
  string name;
  virtual bnf_tb_hs_if vif;
  bnf_tb_stall gap;
  bit [63:0] q[$];
  longint unsigned accept_cycle[$];
  int unsigned n_sent;
  bit on;
  bnf_tb_job_driver partner;

  function new(string name, virtual bnf_tb_hs_if vif);
    this.name = name;
    this.vif = vif;
    gap = new(0, 1);
  endfunction

  function void push(bit [63:0] payload);
    q.push_back(payload);
  endfunction

  function int unsigned pending();
    return q.size();
  endfunction

  function void flush();
    q.delete();
    on = 0;
  endfunction

  function void drive();
    if (!on && q.size() != 0 && vif.rst_n && (partner == null || partner.n_sent >= n_sent) &&
        !gap.tick())
      on = 1;
    vif.valid   = on;
    vif.payload = on ? q[0] : {$urandom(), $urandom()};
  endfunction

  function void sample ();
    if (on && vif.valid && vif.ready && vif.rst_n) begin
      accept_cycle.push_back(vif.cycle);
      void'(q.pop_front());
      n_sent++;
      on = 0;
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      drive();
      #(SAMPLE_DLY);
      sample ();
    end
  endtask
endclass
