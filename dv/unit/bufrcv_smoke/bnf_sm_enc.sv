// bnf_sm_enc: encoder model. Takes an encoder job, reads the slot's information words, checks
// them against the program sector the DMA had to stage (data, metadata, CRC-32 from the
// reference), writes parity words of a known pattern after them and reports enc_done.
class bnf_sm_enc extends bnf_sm_agent;
  typedef enum int {
    E_IDLE,
    E_RREQ,
    E_RDAT,
    E_WRITE,
    E_DONE
  } phase_e;
  phase_e ph;
  int slot;
  int tag;
  int w;
  logic [W-1:0] rd[$];
  int jobs;
  int hold;

  function new(bnf_sm_store st, int unsigned seed);
    super.new(st, seed);
    ph   = E_IDLE;
    jobs = 0;
    hold = 0;
  endfunction

  virtual function void reset_state();
    rd.delete();
    ph   = E_IDLE;
    hold = 0;
  endfunction

  static function logic [W-1:0] parity_word(int slot, int w);
    logic [W-1:0] p;
    for (int k = 0; k < W / 32; k++) p[32*k+:32] = 32'hA5000000 | (slot << 12) | (w << 2) | k;
    return p;
  endfunction

  // Find the staged sector by its first word, then compare every information word.
  function void check_staged();
    int found;
    found = -1;
    foreach (st.prog_info[key]) begin
      if (key / 8 == tag) begin
        logic [W-1:0] w0;
        for (int b = 0; b < W / 8; b++) w0[8*b+:8] = st.prog_info[key][b];
        if (w0 == rd[0]) found = key;
      end
    end
    if (found < 0) begin
      st.fail($sformatf("encoder: slot %0d of tag %0d holds no expected sector", slot, tag));
      return;
    end
    for (int i = 0; i < INFO_WORDS; i++) begin
      logic [W-1:0] e;
      for (int b = 0; b < W / 8; b++) e[8*b+:8] = st.prog_info[found][i*(W/8)+b];
      if (e != rd[i]) begin
        st.fail($sformatf("encoder: slot %0d word %0d is %h, expected %h", slot, i, rd[i], e));
        return;
      end
    end
    st.stg_sector[slot] = found % 8;
    st.slot_img[slot]   = new[st.n_words];
    foreach (rd[i]) st.slot_img[slot][i] = rd[i];
    for (int i = INFO_WORDS; i < st.n_words; i++) st.slot_img[slot][i] = parity_word(slot, i);
  endfunction

  virtual function void drive();
    st.vif.enc_job_ready  = (ph == E_IDLE) && chance(70);
    st.vif.enc_rreq_valid = (ph == E_RREQ);
    st.vif.enc_rreq_slot  = SLOT_W'(slot);
    st.vif.enc_rreq_word  = '0;
    st.vif.enc_rreq_len   = WORD_W'(INFO_WORDS - 1);
    st.vif.enc_rdat_ready = (ph == E_RDAT) && chance(80);
    st.vif.enc_wr_valid   = (ph == E_WRITE);
    st.vif.enc_wr_slot    = SLOT_W'(slot);
    st.vif.enc_wr_word    = WORD_W'(w);
    st.vif.enc_wr_data    = parity_word(slot, w);
    st.vif.enc_done_valid = (ph == E_DONE) && (hold == 0);
    st.vif.enc_done_slot  = SLOT_W'(slot);
    st.vif.enc_done_tag   = TAG_W'(tag);
  endfunction

  virtual function void sample ();
    case (ph)
      E_IDLE: begin
        if (st.vif.enc_job_valid && st.vif.enc_job_ready) begin
          slot = int'(st.vif.enc_job_slot);
          tag  = int'(st.vif.enc_job_tag);
          rd.delete();
          ph = E_RREQ;
        end
      end
      E_RREQ:  if (st.vif.enc_rreq_ready) ph = E_RDAT;
      E_RDAT: begin
        if (st.vif.enc_rdat_valid && st.vif.enc_rdat_ready) begin
          rd.push_back(st.vif.enc_rdat_data);
          if (st.vif.enc_rdat_last != (rd.size() == INFO_WORDS))
            st.fail("encoder: rdat_last misplaced");
          if (rd.size() == INFO_WORDS) begin
            check_staged();
            w  = INFO_WORDS;
            ph = E_WRITE;
          end
        end
      end
      E_WRITE: begin
        if (st.vif.enc_wr_ready) begin
          w++;
          if (w == st.n_words) ph = E_DONE;
        end
      end
      E_DONE: begin
        if (hold > 0) hold--;
        else if (st.vif.enc_done_ready) begin
          jobs++;
          ph = E_IDLE;
        end
      end
      default: ;
    endcase
  endfunction
endclass
