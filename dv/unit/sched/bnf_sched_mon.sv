// bnf_sched_mon: samples every port of the scheduler once per cycle (at the falling edge),
// checks the handshake rules of the Interfaces page ("Conventions": a source holds valid and
// payload until the transfer) on sd_op_*, sd_done_*, sd_rd_drop_* and sd_free_*, checks that a
// channel's sequencer done is accepted whenever the done input stage holds fewer than two of
// that channel's dones and that the buffered dones are taken one per cycle in round robin
// (rule 9; the take is observed inside the scheduler), and hands every transfer
// and every new die operation to the ordering model. Its fire flags tell the drivers which
// transfers happened at the rising edge that ends the sampled cycle.
class bnf_sched_mon;
  sched_vif_t vif;
  bnf_sched_model model;
  bnf_sched_tags tags;
  longint cycle;

  // transfers of the sampled cycle
  bit cmd_fire;
  bit rr_fire;
  bit stg_fire;
  bit sd_done_fire;
  bit drop_fire;
  bit cw_fire;
  bit free_fire;
  int free_slot;
  bit [NUM_CH-1:0] op_fire;
  bit [NUM_CH-1:0] done_fire;
  bit [NUM_CH-1:0] dbuf_fire;  // a buffered done taken by the done arbiter
  // A done accepted at the port, held in the done input stage until the arbiter takes it.
  typedef struct packed {
    logic [CE_W-1:0] ce;
    logic [3:0]      kind;
    logic [7:0]      status;
    logic [31:0]     data;
    logic            offline;
    logic            susp_done;
  } done_t;
  done_t dbuf_q[NUM_CH][$];  // dones accepted at the port and not yet taken
  // previous cycle, for the stability checks
  bit [NUM_CH-1:0] op_pend;
  logic [255:0] op_pay[NUM_CH];
  bit sdd_pend;
  logic [63:0] sdd_pay;
  bit drop_pend;
  logic [15:0] drop_pay;
  bit free_pend;
  logic [15:0] free_pay;
  int done_passed[NUM_CH];  // other channels' buffered dones taken while waiting
  int done_wait_max;
  int cmd_wait;  // cycles qm_cmd_valid has waited for ready
  int rr_wait;  // cycles rc_rd_valid has waited with a free entry and no command offered
  int done_drained[NUM_CH];  // cycles a done has waited while the report outputs drained
  // errors of the monitor itself
  int n_err;
  string first_err;

  function new(sched_vif_t vif, bnf_sched_model model, bnf_sched_tags tags);
    this.vif = vif;
    this.model = model;
    this.tags = tags;
    n_err = 0;
    first_err = "";
    done_wait_max = 0;
    reset();
  endfunction

  function void reset();
    op_pend = '0;
    sdd_pend = 1'b0;
    drop_pend = 1'b0;
    free_pend = 1'b0;
    free_fire = 1'b0;
    cmd_fire = 1'b0;
    rr_fire = 1'b0;
    stg_fire = 1'b0;
    sd_done_fire = 1'b0;
    drop_fire = 1'b0;
    cw_fire = 1'b0;
    op_fire = '0;
    done_fire = '0;
    dbuf_fire = '0;
    for (int c = 0; c < NUM_CH; c++) begin
      done_passed[c]  = 0;
      done_drained[c] = 0;
      dbuf_q[c].delete();
    end
    cmd_wait = 0;
    rr_wait  = 0;
  endfunction

  function void fail(string rule, string msg);
    string m;
    m = $sformatf("cycle %0d: %s: %s", cycle, rule, msg);
    if (n_err == 0) first_err = m;
    n_err++;
    $display("sched monitor error: %s", m);
  endfunction

  function logic [255:0] op_payload(int c);
    return {
      vif.sd_op_kind[c*4+:4],
      vif.sd_op_ce[c*CE_W+:CE_W],
      vif.sd_op_tag[c*TAG_W+:TAG_W],
      vif.sd_op_row[c*20+:20],
      vif.sd_op_cw_start[c*3+:3],
      vif.sd_op_cw_cnt[c*4+:4],
      vif.sd_op_code[c*2+:2],
      vif.sd_op_oset[c*4+:4],
      vif.sd_op_nreads[c*2+:2],
      vif.sd_op_rctx[c*CTX_W+:CTX_W],
      vif.sd_op_rctx_vld[c],
      vif.sd_op_faddr[c*8+:8],
      vif.sd_op_fdata[c*32+:32],
      vif.sd_op_cache[c*2+:2],
      vif.sd_op_nrow[c*20+:20],
      vif.sd_op_nrow_vld[c],
      vif.sd_op_mp[c]
    };
  endfunction

  // Payload bits that the sequencer uses for this kind (slots only for programs).
  function logic [63:0] op_slots(int c);
    return 64'(vif.sd_op_slots[c*8*SLOT_W+:8*SLOT_W]);
  endfunction

  // Sample the cycle that ends at the next rising edge.
  function void sample (longint cyc);
    int n_done_acc;
    logic [63:0] sdd_now;
    cycle = cyc;
    model.begin_cycle(cyc, int'(vif.cfg_age_limit));
    // new die operations (an operation register holds one until its transfer)
    for (int c = 0; c < NUM_CH; c++) begin
      logic [255:0] pay;
      pay = op_payload(c);
      if (op_pend[c]) begin
        if (vif.sd_op_valid[c] !== 1'b1) begin
          fail("sd_op handshake", $sformatf("channel %0d dropped valid before ready", c));
        end else if (pay !== op_pay[c]) begin
          fail("sd_op handshake", $sformatf("channel %0d changed its payload before ready", c));
        end
      end else if (vif.sd_op_valid[c] === 1'b1) begin
        model.ev_op(c, int'(vif.sd_op_kind[c*4+:4]), int'(vif.sd_op_ce[c*CE_W+:CE_W]),
                    int'(vif.sd_op_tag[c*TAG_W+:TAG_W]), vif.sd_op_row[c*20+:20],
                    int'(vif.sd_op_cw_start[c*3+:3]), int'(vif.sd_op_cw_cnt[c*4+:4]),
                    int'(vif.sd_op_code[c*2+:2]), int'(vif.sd_op_oset[c*4+:4]),
                    int'(vif.sd_op_nreads[c*2+:2]), int'(vif.sd_op_rctx[c*CTX_W+:CTX_W]),
                    vif.sd_op_rctx_vld[c], vif.sd_op_faddr[c*8+:8], vif.sd_op_fdata[c*32+:32],
                    op_slots(c), SLOT_W, int'(vif.sd_op_cache[c*2+:2]), vif.sd_op_mp[c]);
        if (!vif.sd_op_rctx_vld[c] && vif.sd_op_kind[c*4+:4] != OPK_SUSPEND &&
            vif.sd_op_kind[c*4+:4] != OPK_RESUME)
          tags.issued[vif.sd_op_tag[c*TAG_W+:TAG_W]] = 1'b1;
      end else if ($isunknown(vif.sd_op_valid[c])) begin
        fail("sd_op", $sformatf("channel %0d valid is unknown after reset", c));
      end
      op_fire[c] = vif.sd_op_valid[c] && vif.sd_op_ready[c];
      op_pend[c] = vif.sd_op_valid[c] && !vif.sd_op_ready[c];
      op_pay[c]  = pay;
    end
    // commands, re-reads, staging, abort
    cmd_fire = vif.qm_cmd_valid && vif.qm_cmd_ready;
    if (cmd_fire) begin
      model.ev_cmd(int'(vif.qm_cmd_tag), int'(vif.qm_cmd_ring), int'(vif.qm_cmd_kind),
                   int'(vif.qm_cmd_die), vif.qm_cmd_row, int'(vif.qm_cmd_cw_start),
                   int'(vif.qm_cmd_cw_cnt), int'(vif.qm_cmd_code), vif.qm_cmd_faddr,
                   vif.qm_cmd_fdata);
    end
    // Pipeline and timing: an insertion takes two cycles, so a command waits two cycles at most,
    // and a re-read with a free entry and no command offered waits as long.
    cmd_wait = (vif.qm_cmd_valid && !vif.qm_cmd_ready) ? cmd_wait + 1 : 0;
    if (cmd_wait > 2) fail("Pipeline and timing", $sformatf("command waited %0d cycles", cmd_wait));
    rr_wait = (vif.rc_rd_valid && !vif.rc_rd_ready && !vif.qm_cmd_valid &&
               model.rr_used() < NRR) ? rr_wait + 1 : 0;
    if (rr_wait > 2) begin
      fail("Entries (re-read free list)", $sformatf(
           "re-read held off %0d cycles while a re-read entry was free", rr_wait));
    end
    rr_fire = vif.rc_rd_valid && vif.rc_rd_ready;
    if (rr_fire) begin
      model.ev_rr(int'(vif.rc_rd_tag), int'(vif.rc_rd_ctx), int'(vif.rc_rd_die), vif.rc_rd_row,
                  int'(vif.rc_rd_cw), int'(vif.rc_rd_code), int'(vif.rc_rd_oset), vif.rc_rd_soft);
    end
    if (vif.rc_rd_ready === 1'b1 && vif.qm_cmd_valid === 1'b1) begin
      fail("rule 1", "re-read ready while a command is offered (commands have priority)");
    end
    stg_fire = vif.dh_stg_valid && vif.dh_stg_ready;
    if (stg_fire) begin
      model.ev_stg(int'(vif.dh_stg_tag), int'(vif.dh_stg_cw), int'(vif.dh_stg_slot),
                   vif.dh_stg_err);
    end
    if (vif.qm_abort_valid) model.ev_abort(int'(vif.qm_abort_tag));
    // reports (taken from the output FIFOs before this cycle's dones enter them)
    sdd_now = 64'({vif.sd_done_tag, vif.sd_done_status, vif.sd_done_data});
    if (sdd_pend && (vif.sd_done_valid !== 1'b1 || sdd_now !== sdd_pay)) begin
      fail("sd_done handshake", "valid or payload changed before ready");
    end
    sd_done_fire = vif.sd_done_valid && vif.sd_done_ready;
    if (sd_done_fire) begin
      model.ev_sd_done(int'(vif.sd_done_tag), int'(vif.sd_done_status), vif.sd_done_data);
      tags.done_seen[vif.sd_done_tag] = 1'b1;
      // a read's done with OK hands its codewords to the recovery controller
      if (tags.cmd[vif.sd_done_tag] != null && tags.cmd[vif.sd_done_tag].kind == OPK_READ &&
          vif.sd_done_status == ST_OK)
        tags.cw_left[vif.sd_done_tag] = tags.cmd[vif.sd_done_tag].cwc;
    end
    sdd_pend = vif.sd_done_valid && !vif.sd_done_ready;
    sdd_pay  = sdd_now;
    if (drop_pend && (vif.sd_rd_drop_valid !== 1'b1 || 16'(vif.sd_rd_drop_ctx) !== drop_pay)) begin
      fail("sd_rd_drop handshake", "valid or payload changed before ready");
    end
    drop_fire = vif.sd_rd_drop_valid && vif.sd_rd_drop_ready;
    if (drop_fire) begin
      model.ev_drop(int'(vif.sd_rd_drop_ctx));
      tags.rr_end(int'(vif.sd_rd_drop_ctx));
    end
    drop_pend = vif.sd_rd_drop_valid && !vif.sd_rd_drop_ready;
    drop_pay  = 16'(vif.sd_rd_drop_ctx);
    // codeword reports of the recovery controller (observed by the unit)
    cw_fire   = vif.rc_cw_valid && vif.rc_cw_ready;
    if (cw_fire) begin
      model.ev_cw(int'(vif.rc_cw_tag));
      if (tags.cw_left[vif.rc_cw_tag] > 0) tags.cw_left[vif.rc_cw_tag]--;
    end
    if (free_pend && (vif.sd_free_valid !== 1'b1 || 16'(vif.sd_free_slot) !== free_pay)) begin
      fail("sd_free handshake", "valid or payload changed before ready");
    end
    free_fire = vif.sd_free_valid && vif.sd_free_ready;
    if (free_fire) model.ev_free(int'(vif.sd_free_slot));
    free_slot  = int'(vif.sd_free_slot);
    free_pend  = vif.sd_free_valid && !vif.sd_free_ready;
    free_pay   = 16'(vif.sd_free_slot);
    // sequencer dones (rule 9): each enters its channel's two-word done input stage, whose
    // not-full flag is cs_done_ready; the buffered dones are taken one per cycle, round robin
    // over the channels
    n_done_acc = 0;
    for (int c = 0; c < NUM_CH; c++) begin
      done_fire[c] = vif.cs_done_valid[c] && vif.cs_done_ready[c];
      dbuf_fire[c] = vif.dbuf_valid[c] && vif.dbuf_ready[c];
      if (dbuf_fire[c]) n_done_acc++;
    end
    if (n_done_acc > 1) fail("rule 9", $sformatf("%0d dones taken in one cycle", n_done_acc));
    for (int c = 0; c < NUM_CH; c++) begin
      if (vif.cs_done_ready[c] !== (dbuf_q[c].size() < 2)) begin
        fail("rule 9", $sformatf(
             "channel %0d cs_done_ready %0b with %0d dones held",
             c,
             vif.cs_done_ready[c],
             dbuf_q[c].size()
             ));
      end
      // The model takes a done when the scheduler does: at the arbiter's take from the stage.
      if (dbuf_fire[c] && dbuf_q[c].size() == 0) begin
        fail("rule 9", $sformatf("channel %0d done taken with none accepted at the port", c));
      end else if (dbuf_fire[c]) begin
        done_t dn;
        dn = dbuf_q[c].pop_front();
        // suspend, resume and the reads served while suspended go to the model's suspend rules
        if (!(model.sp_on && model.sp_done(
                c, int'(dn.ce), int'(dn.kind), int'(dn.status), dn.data, dn.offline, dn.susp_done
            )))
          model.ev_done(c, int'(dn.ce), int'(dn.status), dn.data, dn.offline);
      end
      if (done_fire[c]) begin
        done_t dn;
        dn.ce        = vif.cs_done_ce[c*CE_W+:CE_W];
        dn.kind      = vif.cs_done_kind[c*4+:4];
        dn.status    = vif.cs_done_status[c*8+:8];
        dn.data      = vif.cs_done_data[c*32+:32];
        dn.offline   = vif.cs_done_offline[c];
        dn.susp_done = vif.cs_done_susp_done[c];
        dbuf_q[c].push_back(dn);
      end
      if (dbuf_fire[c]) begin
        done_passed[c]  = 0;
        done_drained[c] = 0;
      end else if (vif.dbuf_valid[c] && n_done_acc > 0) begin
        done_passed[c]++;
        if (done_passed[c] > done_wait_max) done_wait_max = done_passed[c];
        if (done_passed[c] > NUM_CH - 1) begin
          fail("rule 9", $sformatf(
               "channel %0d done waited behind %0d dones of other channels", c, done_passed[c]));
        end
      end
      // rule 10: a done waits only while the report outputs are full; when they drain, only the
      // other channels' dones and the leaves (each entry once) go before it
      if (!dbuf_fire[c] && vif.dbuf_valid[c] && vif.sd_done_ready && vif.sd_rd_drop_ready) begin
        done_drained[c]++;
        if (done_drained[c] > 4 * NUM_TAGS + 64) begin
          fail("rule 10", $sformatf(
               "channel %0d done not accepted for %0d drained cycles", c, done_drained[c]));
          done_drained[c] = 0;
        end
      end
    end
  endfunction
endclass
