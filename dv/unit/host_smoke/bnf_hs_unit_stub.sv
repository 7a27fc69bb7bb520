// bnf_hs_unit_stub: die scheduler, DMA staging and recovery-controller stand-ins for the
// queue manager's unit ports.
//
// It accepts commands and staging jobs with random ready, checks each command's fields and the
// DMA tag-table lookup against the command's plan, and after the plan's delay answers with the
// planned array result (sd_done_*) and, for a read whose array result is OK, one codeword
// report per codeword (rc_cw_*); a read that fails at the die delivers no codeword, so it has
// no reports. A held read is answered only after the tag's abort broadcast, as a read that was
// on the die: its array result as planned, its codeword reports with ABORTED.
class bnf_hs_unit_stub;


  typedef struct {
    longint unsigned due;
    int              tag;
    bit              is_cw;
    int              cw;
    bnf_hs_plan      plan;
  } action_t;

  virtual bnf_hs_unit_if        vif;
  bnf_hs_plan                   plans[int];  // by row address
  bnf_hs_plan                   by_tag[int];
  action_t                      sd_q                          [$];
  action_t                      cw_q                          [$];
  int                           h2s_tags                      [$];
  logic                  [47:0] h2s_daddr                     [$];
  logic                  [47:0] h2s_maddr                     [$];
  int                           aborts                        [$];
  longint unsigned              cycle;
  int unsigned                  errors;
  string                        first_error;
  int unsigned                  n_cmds;
  realtime                      last_sd_time;

  function new(virtual bnf_hs_unit_if vif);
    this.vif    = vif;
    this.cycle  = 0;
    this.errors = 0;
    this.n_cmds = 0;
  endfunction

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("stub error: %s", msg);
  endfunction

  task automatic run();
    vif.qm_cmd_ready  <= 1'b0;
    vif.sd_done_valid <= 1'b0;
    vif.qm_h2s_ready  <= 1'b0;
    vif.rc_cw_valid   <= 1'b0;
    vif.ds_tt_tag     <= '0;
    fork
      run_clock();
      run_cmd();
      run_h2s();
      run_sd_done();
      run_rc_cw();
      run_abort();
    join_none
  endtask

  task automatic run_clock();
    forever begin
      @(negedge vif.clk);
      cycle++;
    end
  endtask

  function automatic void schedule(bnf_hs_plan p, int tag);
    action_t a;
    a.due = cycle + p.delay;
    a.tag = tag;
    a.plan = p;
    a.is_cw = 1'b0;
    a.cw = 0;
    sd_q.push_back(a);
    if (p.kind == 4'd0 && p.op_status == 8'h00) begin
      for (int i = 0; i < p.cw_cnt; i++) begin
        a.is_cw = 1'b1;
        a.cw    = p.cw_start + i;
        a.due   = cycle + p.delay / 2 + i;
        cw_q.push_back(a);
      end
    end
  endfunction

  // Commands: check against the plan, look up the tag table, schedule the answers.
  task automatic run_cmd();
    bnf_hs_plan p;
    int         tag;
    int         row;
    forever begin
      @(negedge vif.clk);
      vif.qm_cmd_ready <= ($urandom_range(99) < 60);
      #0.2;
      if (!(vif.qm_cmd_valid && vif.qm_cmd_ready)) continue;
      tag = vif.qm_cmd_tag;
      row = vif.qm_cmd_row;
      n_cmds++;
      if (!plans.exists(row)) begin
        fail($sformatf("command for row %h without a plan", row));
        continue;
      end
      p = plans[row];
      if (p.seen) fail($sformatf("row %h sent twice", row));
      if (vif.qm_cmd_kind !== p.kind) fail($sformatf("row %h kind %0d", row, vif.qm_cmd_kind));
      if (vif.qm_cmd_die !== p.die[DIE_W-1:0]) fail($sformatf("row %h die", row));
      if (by_tag.exists(tag)) fail($sformatf("tag %0d in use twice", tag));
      if (p.kind == 4'd0 && (vif.qm_cmd_cw_start !== p.cw_start ||
                             vif.qm_cmd_cw_cnt !== p.cw_cnt)) begin
        fail($sformatf("row %h codeword range", row));
      end
      p.seen = 1'b1;
      p.tag = tag;
      by_tag[tag] = p;
      // Tag-table lookup, as the DMA does it: request now, data one cycle later.
      vif.ds_tt_tag <= tag[TAG_W-1:0];
      @(negedge vif.clk);
      vif.qm_cmd_ready <= 1'b0;
      @(negedge vif.clk);
      #0.2;
      if (p.kind == 4'd0 || p.kind == 4'd1) begin
        if (vif.qm_tt_daddr !== p.daddr[AXI_AW-1:0] || vif.qm_tt_maddr !== p.maddr[AXI_AW-1:0] ||
            vif.qm_tt_cw_start !== p.cw_start) begin
          fail($sformatf(
               "tag %0d lookup %h %h %0d", tag, vif.qm_tt_daddr, vif.qm_tt_maddr, vif.qm_tt_cw_start
               ));
        end
      end
      if (!p.hold) schedule(p, tag);
    end
  endtask

  task automatic run_h2s();
    forever begin
      @(negedge vif.clk);
      vif.qm_h2s_ready <= ($urandom_range(99) < 50);
      #0.2;
      if (vif.qm_h2s_valid && vif.qm_h2s_ready) begin
        h2s_tags.push_back(vif.qm_h2s_tag);
        h2s_daddr.push_back(48'(vif.qm_h2s_daddr));
        h2s_maddr.push_back(48'(vif.qm_h2s_maddr));
      end
    end
  endtask

  task automatic run_abort();
    forever begin
      @(negedge vif.clk);
      #0.2;
      if (vif.qm_abort_valid) begin
        aborts.push_back(vif.qm_abort_tag);
        if (by_tag.exists(vif.qm_abort_tag)) begin
          bnf_hs_plan p;
          p = by_tag[vif.qm_abort_tag];
          p.aborted = 1'b1;
          if (p.hold) begin
            // The operation on the die is not affected; the recovery controller drops the
            // codewords and still reports each, with ABORTED.
            for (int i = 0; i < 8; i++) p.cw_status[i] = 8'h0A;
            p.delay = 5;
            schedule(p, vif.qm_abort_tag);
          end
        end
      end
    end
  endtask

  task automatic run_sd_done();
    action_t a;
    forever begin
      @(negedge vif.clk);
      vif.sd_done_valid <= 1'b0;
      if (sd_q.size() == 0 || sd_q[0].due > cycle) continue;
      a = sd_q.pop_front();
      vif.sd_done_valid  <= 1'b1;
      vif.sd_done_tag    <= a.tag[TAG_W-1:0];
      vif.sd_done_status <= a.plan.op_status;
      vif.sd_done_data   <= a.plan.op_data;
      #0.2;
      while (!vif.sd_done_ready) begin
        @(negedge vif.clk);
        #0.2;
      end
      by_tag.delete(a.tag);
      last_sd_time = $realtime;
    end
  endtask

  task automatic run_rc_cw();
    action_t a;
    int      i;
    forever begin
      @(negedge vif.clk);
      vif.rc_cw_valid <= 1'b0;
      if (cw_q.size() == 0 || cw_q[0].due > cycle) continue;
      a = cw_q.pop_front();
      i = a.cw - a.plan.cw_start;
      vif.rc_cw_valid   <= 1'b1;
      vif.rc_cw_tag     <= a.tag[TAG_W-1:0];
      vif.rc_cw_cw      <= a.cw[2:0];
      vif.rc_cw_status  <= a.plan.cw_status[i];
      vif.rc_cw_tier    <= a.plan.cw_tier[i];
      vif.rc_cw_iter    <= a.plan.cw_iter[i];
      vif.rc_cw_flips   <= a.plan.cw_flips[i];
      vif.rc_cw_retry   <= a.plan.cw_retry[i];
      vif.rc_cw_crc_err <= a.plan.cw_crc[i];
      #0.2;
      while (!vif.rc_cw_ready) begin
        @(negedge vif.clk);
        #0.2;
      end
    end
  endtask

endclass
