// ms_smoke_job: one decode job with its expected outcome from the reference model: random
// information bits, encoded, nerr random bit errors; a hard job streams {bit, 2'b00}, a soft job
// {sign, mag} with low magnitudes on most flipped bits and on a few correct ones.
class ms_smoke_job;

  // Model workspaces used by prepare().
  localparam int WS_INFO = 0;
  localparam int WS_CW = 1;
  localparam int WS_RX = 2;
  localparam int WS_OUT = 3;
  localparam int LW_IN = 0;

  ms_smoke_code code;
  bit is_soft;
  int slot;
  int ctx;
  int nerr;
  int seed;
  int llr[];
  bit exp_ok;
  int exp_iter;
  bit clean_ok;
  logic [AXI_DW-1:0] exp_words[];

  function new(ms_smoke_code code, bit is_soft, int slot, int ctx, int nerr, int seed);
    this.code = code;
    this.is_soft = is_soft;
    this.slot = slot;
    this.ctx = ctx;
    this.nerr = nerr;
    this.seed = seed;
  endfunction

  function automatic bit ws_bit(int ws, int n);
    int unsigned w;
    w = bnf_model_pkg::bnf_m_ws_get(ws, n / 32);
    return w[n%32];
  endfunction

  // Builds the LLRs and the model's result; the model's settings must be those of the decoder.
  function void prepare();
    int nbits;
    int kbits;
    int iter;
    int nw;
    int unsigned rnd;
    nbits = code.n_b * code.z;
    kbits = code.k_b * code.z;
    void'($urandom(seed));
    bnf_model_pkg::bnf_m_ws_clear(WS_INFO);
    for (int i = 0; i < (kbits + 31) / 32; i++) begin
      bnf_model_pkg::bnf_m_ws_set(WS_INFO, i, $urandom());
    end
    bnf_model_pkg::bnf_m_encode(code.index, WS_INFO, WS_CW);
    for (int i = 0; i < (nbits + 31) / 32; i++) begin
      bnf_model_pkg::bnf_m_ws_set(WS_RX, i, bnf_model_pkg::bnf_m_ws_get(WS_CW, i));
    end
    bnf_model_pkg::bnf_m_rand_errors(WS_RX, nbits, nerr, seed);
    llr = new[nbits];
    for (int n = 0; n < nbits; n++) begin
      bit b;
      bit flipped;
      int mag;
      b = ws_bit(WS_RX, n);
      flipped = (b != ws_bit(WS_CW, n));
      rnd = $urandom();
      if (!is_soft) mag = 0;
      else if (flipped) mag = (rnd % 8 < 6) ? int'(rnd % 2) : 3;
      else mag = (rnd % 64 == 0) ? int'(rnd % 3) : 3;
      llr[n] = (int'(b) << 2) | mag;
      bnf_model_pkg::bnf_m_lw_set(LW_IN, n, llr[n]);
    end
    exp_ok   = bnf_model_pkg::bnf_m_ms_decode(code.index, int'(is_soft), LW_IN, WS_OUT, iter) == 1;
    exp_iter = iter;
    clean_ok = 1'b1;
    for (int i = 0; i < kbits / 32; i++) begin
      if (bnf_model_pkg::bnf_m_ws_get(WS_OUT, i) != bnf_model_pkg::bnf_m_ws_get(WS_INFO, i)) begin
        clean_ok = 1'b0;
      end
    end
    nw = (kbits + AXI_DW - 1) / AXI_DW;
    exp_words = new[nw];
    for (int w = 0; w < nw; w++) begin
      for (int k = 0; k < AXI_DW; k++) begin
        int n = w * AXI_DW + k;
        exp_words[w][k] = (n < kbits) ? ws_bit(WS_OUT, n) : 1'b0;
      end
    end
  endfunction

  // One block column of the LLR stream: bit k in bits 3k+2:3k.
  function logic [Z_MAX*3-1:0] beat(int col);
    logic [Z_MAX*3-1:0] d;
    d = '0;
    for (int k = 0; k < code.z; k++) d[3*k+:3] = llr[col*code.z+k][2:0];
    return d;
  endfunction
endclass
