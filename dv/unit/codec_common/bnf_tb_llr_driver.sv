// LLR stream driver of the min-sum decoder: streams the queued codewords one block column per beat,
// last on the final column, with random valid gaps; valid and data stay stable until ready.
// Codeword k streams only after its job has been accepted (the job driver's count), as the LLR
// stream follows the job handshake ("LDPC codec: formats and algorithms", "Codec unit ports").
class bnf_tb_llr_driver;
  typedef bit [Z_MAX*LLR_W-1:0] beat_t;

  virtual bnf_tb_llr_if vif;
  bnf_tb_job_driver job;
  bnf_tb_stall gap;
  beat_t beats[$];
  bit lasts[$];
  int unsigned cw_of[$];
  int unsigned n_queued;  // codewords queued so far
  int unsigned n_done;  // codewords whose last beat was accepted
  longint unsigned last_cycle[$];  // cycle of each codeword's last beat
  bit on;

  function new(virtual bnf_tb_llr_if vif, bnf_tb_job_driver job);
    this.vif = vif;
    this.job = job;
    gap = new(0, 1);
  endfunction

  // Queues one codeword from LLR workspace lw: n_b block columns of z entries. With
  // random_mag the magnitude bits are random (hard jobs, whose magnitudes the decoder ignores).
  function void push_cw(int lw, int n_b, int z, bit random_mag);
    for (int j = 0; j < n_b; j++) begin
      beat_t b = '0;
      for (int k = 0; k < z; k++) begin
        bit [2:0] v = 3'(bnf_m_lw_get(lw, j * z + k));
        if (random_mag) v[1:0] = 2'($urandom());
        b[LLR_W*k+:LLR_W] = v;
      end
      beats.push_back(b);
      lasts.push_back(j == n_b - 1);
      cw_of.push_back(n_queued);
    end
    n_queued++;
  endfunction

  // Drops every queued beat (the unit was reset); call after the job driver's flush, so that
  // the next queued codeword belongs to the next accepted job.
  function void flush();
    beats.delete();
    lasts.delete();
    cw_of.delete();
    on = 0;
    n_queued = job.n_sent;
  endfunction

  function void drive();
    if (!on && beats.size() != 0 && cw_of[0] < job.n_sent && vif.rst_n && !gap.tick()) on = 1;
    vif.valid = on;
    if (on) begin
      vif.data = beats[0];
      vif.last = lasts[0];
    end else begin
      beat_t r;
      for (int i = 0; i < Z_MAX * LLR_W; i += 32) r[i+:32] = $urandom();
      vif.data = r;
      vif.last = 1'($urandom_range(1));
    end
  endfunction

  function void sample ();
    if (on && vif.valid && vif.ready && vif.rst_n) begin
      if (lasts[0]) begin
        n_done++;
        last_cycle.push_back(vif.cycle);
      end
      void'(beats.pop_front());
      void'(lasts.pop_front());
      void'(cw_of.pop_front());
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
