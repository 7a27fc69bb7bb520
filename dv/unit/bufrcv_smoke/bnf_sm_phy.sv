// bnf_sm_phy: model of one channel's PHY adapter and its sequencer's slot allocation: reserves
// slots (cs_alloc; a re-read on the recovery lane cs_rc_alloc), writes a codeword's raw read
// into each (ph_wr, with random gaps), reports it (ph_cw), reads whole slots back
// (ph_rreq/ph_rdat) and frees slots (ph_free).
class bnf_sm_phy extends bnf_sm_agent;
  typedef enum int {
    P_IDLE,
    P_ALLOC,
    P_GRANT,
    P_WRITE,
    P_CW,
    P_RREQ,
    P_RDAT,
    P_FREE
  } phase_e;
  int ch;
  bnf_sm_phy_job jobs[$];
  bnf_sm_phy_job job;
  phase_e ph;
  int j;
  int w;
  bit wr_shown;
  logic [W-1:0] img[];
  int gap_pct;

  function new(bnf_sm_store st, int unsigned seed, int ch);
    super.new(st, seed);
    this.ch = ch;
    this.ph = P_IDLE;
    this.gap_pct = 30;
    this.wr_shown = 1'b0;
  endfunction

  virtual function void reset_state();
    jobs.delete();
    ph = P_IDLE;
    wr_shown = 1'b0;
  endfunction

  function bit idle();
    return ph == P_IDLE && jobs.size() == 0;
  endfunction

  // Start writing slot j of the current read job: the test's shadow holds the raw read.
  function void start_slot();
    int s;
    bnf_sm_case c;
    s = job.got_slots[j];
    c = st.cases[job.case_id];
    st.raw_words(c, job.reads[j], img);
    st.slot_img[s] = img;
    st.slot_case[s] = job.case_id;
    st.slot_read[s] = job.reads[j];
    w = 0;
    ph = P_WRITE;
  endfunction

  virtual function void drive();
    bnf_sm_case c;
    st.vif.cs_alloc_valid[ch] = 1'b0;
    st.vif.cs_rc_alloc_valid[ch] = 1'b0;
    st.vif.ph_wr_valid[ch]    = 1'b0;
    st.vif.ph_cw_valid[ch]    = 1'b0;
    st.vif.ph_rreq_valid[ch]  = 1'b0;
    st.vif.ph_rdat_ready[ch]  = 1'b0;
    st.vif.ph_free_valid[ch]  = 1'b0;
    if (ph == P_IDLE && jobs.size() != 0) begin
      job = jobs.pop_front();
      case (job.kind)
        bnf_sm_phy_job::PJ_READ: ph = P_ALLOC;
        bnf_sm_phy_job::PJ_SLOT_READ: ph = P_RREQ;
        default: ph = P_FREE;
      endcase
    end
    case (ph)
      P_ALLOC: begin
        // a re-read of a live recovery context on the recovery lane, a first read on cs_alloc
        if (job.rctx_vld) begin
          st.vif.cs_rc_alloc_valid[ch]  = 1'b1;
          st.vif.cs_rc_alloc_n[ch*4+:4] = 4'(job.reads.size());
        end else begin
          st.vif.cs_alloc_valid[ch]  = 1'b1;
          st.vif.cs_alloc_pool[ch]   = 1'b0;
          st.vif.cs_alloc_n[ch*4+:4] = 4'(job.reads.size());
        end
      end
      P_WRITE: begin
        if (wr_shown || chance(100 - gap_pct)) begin
          st.vif.ph_wr_valid[ch]               = 1'b1;
          st.vif.ph_wr_slot[ch*SLOT_W+:SLOT_W] = SLOT_W'(job.got_slots[j]);
          st.vif.ph_wr_word[ch*WORD_W+:WORD_W] = WORD_W'(w);
          st.vif.ph_wr_data[ch*W+:W]           = img[w];
          wr_shown                             = 1'b1;
        end
      end
      P_CW: begin
        c                                    = st.cases[job.case_id];
        st.vif.ph_cw_valid[ch]               = 1'b1;
        st.vif.ph_cw_tag[ch*TAG_W+:TAG_W]    = TAG_W'(c.tag);
        st.vif.ph_cw_slot[ch*SLOT_W+:SLOT_W] = SLOT_W'(job.got_slots[j]);
        st.vif.ph_cw_cw[ch*3+:3]             = 3'(c.cw);
        st.vif.ph_cw_code[ch*2+:2]           = 2'(c.code);
        st.vif.ph_cw_rctx[ch*SLOT_W+:SLOT_W] = SLOT_W'(job.rctx);
        st.vif.ph_cw_rctx_vld[ch]            = job.rctx_vld;
        st.vif.ph_cw_row[ch*20+:20]          = 20'(c.row);
        st.vif.ph_cw_ce[ch*CE_W+:CE_W]       = CE_W'(c.ce);
      end
      P_RREQ: begin
        st.vif.ph_rreq_valid[ch]               = 1'b1;
        st.vif.ph_rreq_slot[ch*SLOT_W+:SLOT_W] = SLOT_W'(job.slot);
        st.vif.ph_rreq_word[ch*WORD_W+:WORD_W] = '0;
        st.vif.ph_rreq_len[ch*WORD_W+:WORD_W]  = WORD_W'(st.n_words - 1);
      end
      P_RDAT:  st.vif.ph_rdat_ready[ch] = chance(100 - gap_pct);
      P_FREE: begin
        st.vif.ph_free_valid[ch]               = 1'b1;
        st.vif.ph_free_slot[ch*SLOT_W+:SLOT_W] = SLOT_W'(job.slot);
      end
      default: ;
    endcase
  endfunction

  virtual function void sample ();
    case (ph)
      P_ALLOC:
      if (job.rctx_vld ? st.vif.cs_rc_alloc_ready[ch] : st.vif.cs_alloc_ready[ch]) ph = P_GRANT;
      P_GRANT: begin
        if (job.rctx_vld ? st.vif.cs_rc_agnt_valid[ch] : st.vif.cs_agnt_valid[ch]) begin
          job.got_slots.push_back(int'(st.vif.cs_agnt_slot[ch*SLOT_W+:SLOT_W]));
          if (job.got_slots.size() == job.reads.size()) begin
            j = 0;
            start_slot();
          end
        end
      end
      P_WRITE: begin
        if (st.vif.ph_wr_valid[ch] && st.vif.ph_wr_ready[ch]) begin
          wr_shown = 1'b0;
          w++;
          if (w == st.n_words) ph = P_CW;
        end
      end
      P_CW: begin
        if (st.vif.ph_cw_ready[ch]) begin
          st.t_cw[job.case_id] = st.cycle;
          j++;
          if (j == job.reads.size()) begin
            job.done = 1'b1;
            ph = P_IDLE;
          end else begin
            start_slot();
          end
        end
      end
      P_RREQ: if (st.vif.ph_rreq_ready[ch]) ph = P_RDAT;
      P_RDAT: begin
        if (st.vif.ph_rdat_valid[ch] && st.vif.ph_rdat_ready[ch]) begin
          job.rd_data.push_back(st.vif.ph_rdat_data[ch*W+:W]);
          if (st.vif.ph_rdat_last[ch] != (job.rd_data.size() == st.n_words))
            st.fail($sformatf(
                    "ph%0d rdat_last %0b at word %0d",
                    ch,
                    st.vif.ph_rdat_last[ch],
                    job.rd_data.size() - 1
                    ));
          if (job.rd_data.size() == st.n_words) begin
            job.done = 1'b1;
            ph = P_IDLE;
          end
        end
      end
      P_FREE: begin
        if (st.vif.ph_free_ready[ch]) begin
          job.done = 1'b1;
          ph = P_IDLE;
        end
      end
      default: ;
    endcase
  endfunction
endclass
