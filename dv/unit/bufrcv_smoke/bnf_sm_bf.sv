// bnf_sm_bf: model of one bit-flip decoder. Accepts up to two jobs, reads the whole codeword,
// checks it against the slot content the test expects, answers from the codeword's decode plan
// and, on success with flips, writes the true information part back before the result. A decode
// held by the test ends at once, with bf_res_abort and ok = 0, when rc_cx_aborted marks its
// context (the decoder's abort at a pass boundary).
class bnf_sm_bf extends bnf_sm_agent;
  typedef enum int {
    B_IDLE,
    B_RREQ,
    B_RDAT,
    B_HOLD,
    B_WB,
    B_RES
  } phase_e;
  typedef struct {
    int slot;
    int ctx;
  } job_t;
  int idx;
  job_t q[$];
  job_t cur;
  phase_e ph;
  logic [W-1:0] rd[$];
  int w;
  bit ok;
  bit ab;
  int iter;
  int flips;
  int cid;
  int jobs;
  longint unsigned t_rreq;

  function new(bnf_sm_store st, int unsigned seed, int idx);
    super.new(st, seed);
    this.idx = idx;
    ph = B_IDLE;
    jobs = 0;
  endfunction

  virtual function void reset_state();
    q.delete();
    rd.delete();
    ph = B_IDLE;
  endfunction

  function void decide();
    bnf_sm_case c;
    int s;
    foreach (rd[i]) begin
      if (rd[i] !== st.slot_img[cur.slot][i]) begin
        st.fail($sformatf(
                "bf%0d: slot %0d word %0d is %h, expected %h",
                idx,
                cur.slot,
                i,
                rd[i],
                st.slot_img[cur.slot][i]
                ));
        break;
      end
    end
    cid = st.slot_case[cur.slot];
    c   = st.cases[cid];
    s   = c.step;
    if (!c.is_bf_step(s) || c.step_read(s) != st.slot_read[cur.slot])
      st.fail($sformatf(
              "bf%0d: codeword %0d at step %0d got read %0d", idx, cid, s, st.slot_read[cur.slot]));
    ok    = (s == c.succeed);
    ab    = 1'b0;
    iter  = c.bf_iter(s);
    flips = c.bf_flips(s);
    c.step++;
  endfunction

  virtual function void drive();
    st.vif.bf_job_ready[idx] = (q.size() + ((ph != B_IDLE) ? 1 : 0) < 2) && chance(80);
    st.vif.bf_rreq_valid[idx] = (ph == B_RREQ);
    st.vif.bf_rreq_slot[idx*SLOT_W+:SLOT_W] = SLOT_W'(cur.slot);
    st.vif.bf_rreq_word[idx*WORD_W+:WORD_W] = '0;
    st.vif.bf_rreq_len[idx*WORD_W+:WORD_W] = WORD_W'(st.n_words - 1);
    st.vif.bf_rdat_ready[idx] = (ph == B_RDAT) && chance(85);
    st.vif.bf_wr_valid[idx] = (ph == B_WB);
    st.vif.bf_wr_slot[idx*SLOT_W+:SLOT_W] = SLOT_W'(cur.slot);
    st.vif.bf_wr_word[idx*WORD_W+:WORD_W] = WORD_W'(w);
    if (ph == B_WB) st.vif.bf_wr_data[idx*W+:W] = st.slot_img[cur.slot][w];
    st.vif.bf_res_valid[idx]              = (ph == B_RES);
    st.vif.bf_res_ctx[idx*SLOT_W+:SLOT_W] = SLOT_W'(cur.ctx);
    st.vif.bf_res_ok[idx]                 = ok;
    st.vif.bf_res_abort[idx]              = ab;
    st.vif.bf_res_iter[idx*6+:6]          = 6'(iter);
    st.vif.bf_res_flips[idx*16+:16]       = 16'(flips);
  endfunction

  virtual function void sample ();
    if (st.vif.bf_job_valid[idx] && st.vif.bf_job_ready[idx]) begin
      job_t j;
      j.slot = int'(st.vif.bf_job_slot[idx*SLOT_W+:SLOT_W]);
      j.ctx  = int'(st.vif.bf_job_ctx[idx*SLOT_W+:SLOT_W]);
      if (st.slot_case.exists(j.slot)) st.t_bf_job[st.slot_case[j.slot]] = st.cycle;
      q.push_back(j);
    end
    case (ph)
      B_IDLE: begin
        if (q.size() != 0) begin
          cur = q.pop_front();
          rd.delete();
          ph = B_RREQ;
        end
      end
      B_RREQ: begin
        if (st.vif.bf_rreq_ready[idx]) begin
          t_rreq = st.cycle;
          ph = B_RDAT;
        end
      end
      B_RDAT: begin
        if (st.vif.bf_rdat_valid[idx] && st.vif.bf_rdat_ready[idx]) begin
          rd.push_back(st.vif.bf_rdat_data[idx*W+:W]);
          if (rd.size() == st.n_words) begin
            if (st.perf) st.m_bf_ingest = int'(st.cycle - t_rreq);
            decide();
            ph = st.cases[cid].hold_bf ? B_HOLD : B_RES;
            if (ph == B_RES && ok && flips > 0) begin
              // The decoder corrected the read: the slot's information part becomes true.
              logic [W-1:0] t[];
              st.cw_words(st.cases[cid], t);
              for (int i = 0; i < INFO_WORDS; i++) st.slot_img[cur.slot][i] = t[i];
              w  = 0;
              ph = B_WB;
            end
          end
        end
      end
      B_HOLD: begin
        if (st.vif.rc_cx_aborted[cur.ctx]) begin
          ok = 1'b0;
          ab = 1'b1;
          st.n_bf_abort_end++;
          ph = B_RES;
        end else if (!st.cases[cid].hold_bf) begin
          ph = B_RES;
        end
      end
      B_WB: begin
        if (st.vif.bf_wr_ready[idx]) begin
          w++;
          if (w == INFO_WORDS) ph = B_RES;
        end
      end
      B_RES: begin
        if (st.vif.bf_res_ready[idx]) begin
          st.t_bf_res[cid] = st.cycle;
          jobs++;
          ph = B_IDLE;
        end
      end
      default: ;
    endcase
  endfunction
endclass
