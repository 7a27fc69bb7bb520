// bnf_sm_qm: model of the queue manager's side: the tag table lookup of the DMA (fields one
// cycle after ds_tt_tag), program staging jobs, abort pulses, and the checks of every dh_stg and
// rc_cw report against the test's expectations.
class bnf_sm_qm extends bnf_sm_agent;
  typedef struct {
    int tag;
    longint unsigned daddr;
    longint unsigned maddr;
    int cw_cnt;
  } h2s_t;
  typedef struct {
    int tag;
    int cw;
    int slot;
    bit err;
  } stg_t;
  longint unsigned tt_daddr[int];
  longint unsigned tt_maddr[int];
  int tt_cw_start[int];
  bit tt_aborted[int];
  int tt_tag_q;
  h2s_t h2s[$];
  stg_t stg[$];
  int aborts[$];
  int reports;

  function new(bnf_sm_store st, int unsigned seed);
    super.new(st, seed);
    tt_tag_q = 0;
    reports  = 0;
  endfunction

  virtual function void reset_state();
    h2s.delete();
    stg.delete();
    aborts.delete();
  endfunction

  function void check_report();
    bnf_sm_case c;
    int id;
    id = int'(st.vif.rc_cw_tag) * 8 + int'(st.vif.rc_cw_cw);
    reports++;
    if (st.verbose)
      $display(
          "[%0d] rc_cw tag %0d cw %0d status %h tier %0d retry %0d iter %0d flips %0d crc %0b",
          st.cycle,
          st.vif.rc_cw_tag,
          st.vif.rc_cw_cw,
          st.vif.rc_cw_status,
          st.vif.rc_cw_tier,
          st.vif.rc_cw_retry,
          st.vif.rc_cw_iter,
          st.vif.rc_cw_flips,
          st.vif.rc_cw_crc_err
      );
    if (!st.cases.exists(id)) begin
      st.fail($sformatf(
              "rc_cw for unknown codeword tag %0d cw %0d", st.vif.rc_cw_tag, st.vif.rc_cw_cw));
      return;
    end
    c = st.cases[id];
    st.t_rpt[id] = st.cycle;
    if (c.reported) st.fail($sformatf("codeword %0d reported twice", id));
    c.reported = 1'b1;
    if (st.vif.rc_cw_status != c.exp_status) begin
      st.fail($sformatf(
              "codeword %0d: status %h, expected %h", id, st.vif.rc_cw_status, c.exp_status));
    end else if (!c.aborted && !c.status_only) begin
      if (int'(st.vif.rc_cw_tier) != c.exp_tier || int'(st.vif.rc_cw_retry) != c.exp_retry
          || int'(st.vif.rc_cw_iter) != c.exp_iter || int'(st.vif.rc_cw_flips) != c.exp_flips
          || st.vif.rc_cw_crc_err != c.exp_crc)
        st.fail($sformatf(
                {
                  "codeword %0d: tier %0d retry %0d iter %0d flips %0d crc %0b, ",
                  "expected %0d %0d %0d %0d %0b"
                },
                id,
                st.vif.rc_cw_tier,
                st.vif.rc_cw_retry,
                st.vif.rc_cw_iter,
                st.vif.rc_cw_flips,
                st.vif.rc_cw_crc_err,
                c.exp_tier,
                c.exp_retry,
                c.exp_iter,
                c.exp_flips,
                c.exp_crc
                ));
    end
  endfunction

  virtual function void drive();
    st.vif.qm_tt_daddr    = tt_daddr.exists(tt_tag_q) ? AXI_AW'(tt_daddr[tt_tag_q]) : '0;
    st.vif.qm_tt_maddr    = tt_maddr.exists(tt_tag_q) ? AXI_AW'(tt_maddr[tt_tag_q]) : '0;
    st.vif.qm_tt_cw_start = tt_cw_start.exists(tt_tag_q) ? 3'(tt_cw_start[tt_tag_q]) : 3'd0;
    st.vif.qm_tt_aborted  = tt_aborted.exists(tt_tag_q) ? tt_aborted[tt_tag_q] : 1'b0;
    st.vif.qm_h2s_valid   = (h2s.size() != 0);
    if (h2s.size() != 0) begin
      st.vif.qm_h2s_tag    = TAG_W'(h2s[0].tag);
      st.vif.qm_h2s_daddr  = AXI_AW'(h2s[0].daddr);
      st.vif.qm_h2s_maddr  = AXI_AW'(h2s[0].maddr);
      st.vif.qm_h2s_cw_cnt = 4'(h2s[0].cw_cnt);
      st.vif.qm_h2s_code   = 2'd0;
    end
    st.vif.dh_stg_ready   = chance(70);
    st.vif.rc_cw_ready    = chance(70);
    st.vif.qm_abort_valid = (aborts.size() != 0);
    st.vif.qm_abort_tag   = (aborts.size() != 0) ? TAG_W'(aborts[0]) : '0;
  endfunction

  virtual function void sample ();
    tt_tag_q = int'(st.vif.ds_tt_tag);
    if (st.vif.qm_h2s_valid && st.vif.qm_h2s_ready) void'(h2s.pop_front());
    if (st.vif.dh_stg_valid && st.vif.dh_stg_ready) begin
      stg_t s;
      s.tag  = int'(st.vif.dh_stg_tag);
      s.cw   = int'(st.vif.dh_stg_cw);
      s.slot = int'(st.vif.dh_stg_slot);
      s.err  = st.vif.dh_stg_err;
      stg.push_back(s);
    end
    if (st.vif.rc_cw_valid && st.vif.rc_cw_ready) check_report();
    if (aborts.size() != 0) begin
      tt_aborted[aborts[0]] = 1'b1;
      void'(aborts.pop_front());
    end
  endfunction
endclass
