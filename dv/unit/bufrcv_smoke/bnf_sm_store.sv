// bnf_sm_store: state shared by the agents and the test: the interface, the cycle count, the
// failure record, host memory, the test's knowledge of every slot's content and owner, and
// the read codewords under test.
class bnf_sm_store;
  virtual bnf_bufrcv_smoke_if vif;
  longint unsigned cycle;
  int errors;
  string first_error;
  // host memory, byte addressed
  bit [7:0] mem[longint unsigned];
  // slot content as the test expects it, and which codeword and read attempt it holds
  logic [W-1:0] slot_img[int][];
  int slot_case[int];
  int slot_read[int];
  // codewords under test, by id = tag * 8 + cw
  bnf_sm_case cases[int];
  // program sectors: information bytes the DMA must stage (CRC included), by tag * 8 + sector;
  // the sector the encoder model found in each slot
  byte unsigned prog_info[int][];
  int stg_sector[int];
  // code header of code 0
  int n_b;
  int z_log2;
  int n_words;
  // +verbose prints every report
  bit verbose;
  // measurement phase: no backpressure, no gaps, shortest AXI latency; time stamps
  bit perf;
  longint unsigned t_cw[int];
  longint unsigned t_bf_job[int];
  longint unsigned t_bf_res[int];
  longint unsigned t_rpt[int];
  int m_bf_ingest;
  // bit-flip jobs that a decoder model ended by abort (rc_cx_aborted of their context)
  int n_bf_abort_end;
  int m_llr_cols[2];
  int m_llr_cycles[2];
  longint unsigned m_w_first;
  longint unsigned m_w_last;
  int m_w_beats;

  function new(virtual bnf_bufrcv_smoke_if vif);
    this.vif = vif;
    this.cycle = 0;
    this.errors = 0;
    this.first_error = "";
    this.verbose = $test$plusargs("verbose");
    this.perf = 1'b0;
    this.m_bf_ingest = 0;
    this.m_llr_cols = '{0, 0};
    this.m_llr_cycles = '{0, 0};
    this.m_w_beats = 0;
  endfunction

  function void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endfunction

  function bit [7:0] rd_byte(longint unsigned a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  // Words of a codeword from its information bytes and parity words.
  function void cw_words(bnf_sm_case c, output logic [W-1:0] w[]);
    w = new[n_words];
    for (int i = 0; i < n_words; i++) begin
      if (i < INFO_WORDS) begin
        for (int b = 0; b < W / 8; b++) w[i][8*b+:8] = c.info[i*(W/8)+b];
      end else begin
        w[i] = c.parity[i-INFO_WORDS];
      end
    end
  endfunction

  // Raw data of read attempt r (soft read j for r = 1 + retry_steps + j): the true codeword with
  // a few bits of the information part flipped, different per attempt; a clean first read has
  // none.
  function void raw_words(bnf_sm_case c, int r, output logic [W-1:0] w[]);
    int unsigned h;
    cw_words(c, w);
    if (r == 0 && c.clean) return;
    h = 32'h9E3779B9 * (c.id + 1) + 32'h7F4A7C15 * (r + 1);
    for (int e = 0; e < 3 + r; e++) begin
      int bit_idx;
      h = h * 32'd1664525 + 32'd1013904223;
      bit_idx = (h >> 4) % (INFO_WORDS * W);
      w[bit_idx/W][bit_idx%W] = ~w[bit_idx/W][bit_idx%W];
    end
  endfunction
endclass
