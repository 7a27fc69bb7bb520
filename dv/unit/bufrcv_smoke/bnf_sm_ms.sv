// bnf_sm_ms: model of the min-sum decoder. Pairs each ms_job with the combiner job seen on the
// interface (same order), checks every LLR beat against the mapping computed here from the
// slots' expected content (hard {bit, 00}; is_soft SOFT_LLR[{b2, b1, b0}]), answers from the
// decode plan and on success writes the true information part to the write-back slot. As the
// decoder, it takes a job only while the combiner holds the pair's record, and checks that the
// record's column count is the code's n_b.
class bnf_sm_ms extends bnf_sm_agent;
  typedef enum int {
    M_IDLE,
    M_WAIT_SC,
    M_LLR,
    M_WB,
    M_RES
  } phase_e;
  typedef struct {
    bit is_soft;
    int slot[3];
    int code;
  } sc_t;
  sc_t scq[$];
  sc_t sc;
  phase_e ph;
  bit is_soft;
  int wb;
  int ctx;
  int col;
  int w;
  bit ok;
  int iter;
  int jobs;
  int soft_jobs;
  longint unsigned t_first;

  function new(bnf_sm_store st, int unsigned seed);
    super.new(st, seed);
    ph = M_IDLE;
    jobs = 0;
    soft_jobs = 0;
  endfunction

  virtual function void reset_state();
    scq.delete();
    ph = M_IDLE;
  endfunction

  function logic [Z_MAX*3-1:0] expected_beat(int j);
    logic [Z_MAX*3-1:0] e;
    int z;
    z = 1 << st.z_log2;
    e = '0;
    for (int k = 0; k < z; k++) begin
      int n;
      bit b [3];
      n = j * z + k;
      for (int p = 0; p < 3; p++) b[p] = st.slot_img[sc.slot[p]][n/W][n%W];
      if (sc.is_soft) e[3*k+:3] = st.vif.cfg_soft_llr[3*{b[2], b[1], b[0]}+:3];
      else e[3*k+:3] = {b[0], 2'b00};
    end
    return e;
  endfunction

  function void decide();
    bnf_sm_case c;
    int s;
    c = st.cases[st.slot_case[wb]];
    s = c.step;
    if (c.is_bf_step(s) || (is_soft != (s == c.soft_step())))
      st.fail($sformatf(
              "ms: codeword %0d at step %0d got a %s job", c.id, s, is_soft ? "soft" : "hard"));
    ok   = (s == c.succeed);
    iter = c.ms_iter(s);
    c.step++;
    if (ok) begin
      logic [W-1:0] t[];
      st.cw_words(c, t);
      for (int i = 0; i < INFO_WORDS; i++) st.slot_img[wb][i] = t[i];
    end
  endfunction

  virtual function void drive();
    st.vif.ms_job_ready = (ph == M_IDLE) && st.vif.sc_pair_valid && chance(70);
    st.vif.sc_llr_ready = (ph == M_LLR) && chance(85);
    st.vif.ms_wr_valid  = (ph == M_WB);
    st.vif.ms_wr_slot   = SLOT_W'(wb);
    st.vif.ms_wr_word   = WORD_W'(w);
    if (ph == M_WB) st.vif.ms_wr_data = st.slot_img[wb][w];
    st.vif.ms_res_valid = (ph == M_RES);
    st.vif.ms_res_ctx   = SLOT_W'(ctx);
    st.vif.ms_res_ok    = ok;
    st.vif.ms_res_abort = 1'b0;
    st.vif.ms_res_iter  = 6'(iter);
  endfunction

  virtual function void sample ();
    if (st.vif.sc_job_valid && st.vif.sc_job_ready) begin
      sc_t s;
      s.is_soft    = st.vif.sc_job_soft;
      s.slot[0] = int'(st.vif.sc_job_slot0);
      s.slot[1] = int'(st.vif.sc_job_slot1);
      s.slot[2] = int'(st.vif.sc_job_slot2);
      s.code    = int'(st.vif.sc_job_code);
      if (!s.is_soft) begin
        s.slot[1] = s.slot[0];
        s.slot[2] = s.slot[0];
      end
      scq.push_back(s);
    end
    case (ph)
      M_IDLE: begin
        if (st.vif.ms_job_valid && st.vif.ms_job_ready) begin
          is_soft = st.vif.ms_job_soft;
          wb = int'(st.vif.ms_job_wb_slot);
          ctx = int'(st.vif.ms_job_ctx);
          if (int'(st.vif.sc_pair_n_b) != st.n_b)
            st.fail($sformatf(
                    "ms: pair record of %0d columns, code has %0d", st.vif.sc_pair_n_b, st.n_b));
          ph = M_WAIT_SC;
        end
      end
      M_WAIT_SC: begin
        if (scq.size() != 0) begin
          sc = scq.pop_front();
          if (sc.slot[0] != wb || sc.is_soft != is_soft)
            st.fail($sformatf(
                    "ms: job wb %0d is_soft %0b, combiner job slot0 %0d is_soft %0b",
                    wb,
                    is_soft,
                    sc.slot[0],
                    sc.is_soft
                    ));
          col = 0;
          ph  = M_LLR;
        end
      end
      M_LLR: begin
        if (st.vif.sc_llr_valid && st.vif.sc_llr_ready) begin
          if (col == 0) t_first = st.cycle;
          if (st.perf && col == st.n_b - 1) begin
            st.m_llr_cols[is_soft]   = st.n_b;
            st.m_llr_cycles[is_soft] = int'(st.cycle - t_first) + 1;
          end
          if (st.vif.sc_llr_data !== expected_beat(col)) begin
            st.fail($sformatf("ms: LLR column %0d of slot %0d (soft %0b) differs", col, wb, is_soft
                    ));
          end
          if (st.vif.sc_llr_last != (col == st.n_b - 1))
            st.fail($sformatf("ms: sc_llr_last %0b at column %0d", st.vif.sc_llr_last, col));
          col++;
          if (col == st.n_b) begin
            decide();
            w  = 0;
            ph = ok ? M_WB : M_RES;
          end
        end
      end
      M_WB: begin
        if (st.vif.ms_wr_ready) begin
          w++;
          if (w == INFO_WORDS) ph = M_RES;
        end
      end
      M_RES: begin
        if (st.vif.ms_res_ready) begin
          jobs++;
          if (is_soft) soft_jobs++;
          ph = M_IDLE;
        end
      end
      default: ;
    endcase
  endfunction
endclass
