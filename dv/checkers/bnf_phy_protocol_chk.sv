// bnf_phy_protocol_chk: PHY interface checker bound to bnf_top, one set of checks per channel.
//
// Per PHY clock: at most one strobe (cle, ale, wen, ren), at most one chip enable low, exactly
// one low with a strobe and unchanged from the previous cycle; address and data-in cycles
// follow their command under the same chip enable, without it rising in between. Timing, in PHY
// cycles against the channel timing registers (the Registers page; taken from the APB writes the
// test makes, reset values otherwise): tWB from a busy-making cycle (30h, 31h, 3Fh, 32h, 10h,
// 11h, D0h, FFh, resume, the address of EEh, the fourth data byte of EFh) to the die's next
// strobe; tWHR from 70h, the last address of 78h or 90h to the die's first data-out; tADL from
// the last address of 80h or EFh to the first data-in; tRR from ready/busy rising to the die's
// first data-out (unless its last command was a status or ID read); tRHW from a data-out to the
// channel's next command, address or data-in cycle. Suspend and resume (the vendor opcodes
// and status bit of VENDOR_OPC): at most one suspend per program or erase (from its confirm
// to the next one or a reset); no suspend without a program or erase in progress; no program
// or erase set-up (80h, 60h) on a die whose suspend is unresolved or that is suspended (its
// status after the suspend showed the suspend bit); a resume only for a suspended die. The
// status bytes come back on phy_din. Checking stops while the channel's phy_rst_n is low and
// restarts with the sequence state cleared.
//
// Multi-plane commands (Channel sequencer, "Multi-plane commands"): after a first-plane confirm
// (11h, D1h, 32h) the die takes only status polls (70h, 78h) and the matching second-plane
// sequence (80h ... 10h, 60h ... D0h, 00h ... 30h), on the other plane and, for a program or a
// read, the same page; no first-plane confirm while one is pending. After the second plane of a
// multi-plane program or erase, each plane's status is read by 78h at the end of the operation
// (a 78h byte of that plane's row with the die ready and the suspend bit clear) before the die's
// next program, erase or read; while the operation is suspended (from a status byte with the
// suspend bit after the suspend to the resume) the die serves reads and feature commands, and
// the rule holds again from the resume. No data-out of a multi-plane read comes without a column
// change (06h-address-E0h with one of its two rows); once its data-out has begun, both planes
// are selected before the next array command. A multi-plane read that gives its die back ends
// without data-out (Channel sequencer, "Arbitration and interleaving"): its pages are lost to
// the next command, which may be any. Cache reads (Channel sequencer, "Cache reads"): 31h only
// after a page read (00h-30h) or 31h of the die, 00h-address-31h and 3Fh only with the chain
// open (after a 31h), the random form's row on the chain's plane; with the chain open, no
// program, erase, page read, feature or ID command until a 3Fh, a reset or a status byte with
// the array ready (bit 5); data-out after a 31h or 3Fh comes after 05h-E0h. Slots (core clock):
// every slot write of a channel's PHY adapter (read data) goes to a slot granted to that
// channel's sequencer (cs_agnt, on either of its allocation lanes) and not freed or granted
// elsewhere since: the slot was reserved before the die's data reached it.
module bnf_phy_protocol_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4,
    parameter int BUF_SLOTS   = 128,
    parameter int SLOT_W      = $clog2(BUF_SLOTS)
) (
    // core clock domain: the APB writes that set the timing registers
    input logic                          clk,
    input logic                          rst_n,
    input logic [                  15:0] paddr,
    input logic                          psel,
    input logic                          penable,
    input logic                          pwrite,
    input logic [                  31:0] pwdata,
    input logic [                   3:0] pstrb,
    input logic                          pready,
    input logic                          pslverr,
    // PHY interface
    input logic [            NUM_CH-1:0] phy_clk,
    input logic [            NUM_CH-1:0] phy_rst_n,
    input logic [            NUM_CH-1:0] phy_cle,
    input logic [            NUM_CH-1:0] phy_ale,
    input logic [            NUM_CH-1:0] phy_wen,
    input logic [            NUM_CH-1:0] phy_ren,
    input logic [         NUM_CH*16-1:0] phy_dout,
    input logic [         NUM_CH*16-1:0] phy_din,
    input logic [            NUM_CH-1:0] phy_dvld,
    input logic [NUM_CH*DIES_PER_CH-1:0] phy_ce_n,
    input logic [NUM_CH*DIES_PER_CH-1:0] phy_rb_n,
    // slot grants and writes (core clock): the sequencers' grants, the PHY adapters' slot writes
    // and frees, the host-to-slot DMA's grants, the slot-to-host DMA's and recovery frees
    input logic [            NUM_CH-1:0] cs_agnt_valid,
    input logic [     NUM_CH*SLOT_W-1:0] cs_agnt_slot,
    input logic [            NUM_CH-1:0] ph_wr_valid,
    input logic [            NUM_CH-1:0] ph_wr_ready,
    input logic [     NUM_CH*SLOT_W-1:0] ph_wr_slot,
    input logic [            NUM_CH-1:0] ph_free_valid,
    input logic [            NUM_CH-1:0] ph_free_ready,
    input logic [     NUM_CH*SLOT_W-1:0] ph_free_slot,
    input logic                          dh_agnt_valid,
    input logic [            SLOT_W-1:0] dh_agnt_slot,
    input logic                          ds_free_valid,
    input logic                          ds_free_ready,
    input logic [            SLOT_W-1:0] ds_free_slot,
    input logic                          rc_free_valid,
    input logic                          rc_free_ready,
    input logic [            SLOT_W-1:0] rc_free_slot
);

  import bnf_chk_pkg::chk_fail;

  // ------------------------------------------------------------------------------------------
  // Timing registers as programmed (reset values from the Registers page)
  // ------------------------------------------------------------------------------------------
  logic [31:0] timing0   [NUM_CH];
  logic [31:0] timing1   [NUM_CH];
  logic [ 7:0] opc_resume;

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wd, logic [3:0] st);
    logic [31:0] v;
    v = old;
    for (int b = 0; b < 4; b++) if (st[b]) v[8*b+:8] = wd[8*b+:8];
    return v;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        timing0[c] <= {8'd60, 8'd60, 8'd24, 8'd20};
        timing1[c] <= {16'd200, 8'd8, 8'd40};
      end
      opc_resume <= 8'hD2;
    end else if (psel && penable && pready && pwrite && !pslverr) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (paddr == 16'h1000 + 16'(c * 16'h40)) timing0[c] <= merge(timing0[c], pwdata, pstrb);
        if (paddr == 16'h1004 + 16'(c * 16'h40)) timing1[c] <= merge(timing1[c], pwdata, pstrb);
      end
      if (paddr == 16'h040C && pstrb[1]) opc_resume <= pwdata[15:8];
    end
  end

  // Vendor suspend settings as programmed (VENDOR_OPC; reset values from the Registers page)
  logic [7:0] opc_suspend;
  logic [2:0] stat_susp_bit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opc_suspend   <= 8'h84;
      stat_susp_bit <= 3'd2;
    end else if (psel && penable && pready && pwrite && !pslverr && paddr == 16'h040C) begin
      if (pstrb[0]) opc_suspend <= pwdata[7:0];
      if (pstrb[3]) stat_susp_bit <= pwdata[26:24];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per channel
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    logic                   cle;
    logic                   ale;
    logic                   wen;
    logic                   ren;
    logic [            7:0] dq;
    logic [DIES_PER_CH-1:0] ce_n;
    logic [DIES_PER_CH-1:0] rb_n;
    logic                   prst_n;
    logic                   strobe;
    logic                   seen_reset;

    assign cle    = phy_cle[c];
    assign ale    = phy_ale[c];
    assign wen    = phy_wen[c];
    assign ren    = phy_ren[c];
    assign dq     = phy_dout[c*16+:8];
    assign ce_n   = phy_ce_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign rb_n   = phy_rb_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign prst_n = phy_rst_n[c];
    assign strobe = cle || ale || wen || ren;

    initial seen_reset = 1'b0;
    always @(posedge phy_clk[c] or negedge prst_n) begin
      if (!prst_n) seen_reset <= 1'b1;
    end

    logic chk_off;
    assign chk_off = !prst_n || !seen_reset;

    a_no_x :
    assert property (@(posedge phy_clk[c]) disable iff (chk_off) !$isunknown(
        {cle, ale, wen, ren, ce_n}
    ))
    else chk_fail($sformatf("%m: unknown strobe or chip enable"));

    a_one_strobe :
    assert property (@(posedge phy_clk[c]) disable iff (chk_off) $onehot0({cle, ale, wen, ren}))
    else chk_fail($sformatf("%m: more than one strobe in a cycle"));

    a_one_ce :
    assert property (@(posedge phy_clk[c]) disable iff (chk_off) $onehot0(~ce_n))
    else chk_fail($sformatf("%m: more than one chip enable low (ce_n %b)", ce_n));

    a_strobe_ce :
    assert property (@(posedge phy_clk[c]) disable iff (chk_off) strobe |-> $onehot(~ce_n))
    else chk_fail($sformatf("%m: strobe without a chip enable low"));

    a_ce_setup :
    assert property (@(posedge phy_clk[c]) disable iff (chk_off) strobe |-> $stable(ce_n))
    else chk_fail($sformatf("%m: chip enable changed in a strobe cycle"));

    // Sequence and timing state, per die: cycle numbers of the events the rules start from
    // (-1: none pending).
    longint cyc;
    int open_die;  // die whose command sequence is open (its CE low since the command)
    logic [7:0] last_cmd[DIES_PER_CH];
    int n_addr[DIES_PER_CH];
    int n_din[DIES_PER_CH];
    longint busy_at[DIES_PER_CH];  // busy-making cycle, until the die's next strobe
    longint whr_at[DIES_PER_CH];  // status or ID command, until the die's first data-out
    longint adl_at[DIES_PER_CH];  // last address of 80h or EFh, until the first data-in
    longint rr_at[DIES_PER_CH];  // ready/busy rise, until the die's first data-out
    longint rhw_at;  // last data-out on the channel, until the next other strobe
    logic [DIES_PER_CH-1:0] rb_q;

    function automatic int sel_die(logic [DIES_PER_CH-1:0] ce);
      for (int d = 0; d < DIES_PER_CH; d++) if (ce[d] === 1'b0) return d;
      return -1;
    endfunction

    always @(posedge phy_clk[c] or negedge prst_n) begin
      if (!prst_n) begin
        cyc = 0;
        open_die = -1;
        rhw_at = -1;
        for (int d = 0; d < DIES_PER_CH; d++) begin
          last_cmd[d] = 8'h00;
          n_addr[d] = 0;
          n_din[d] = 0;
          busy_at[d] = -1;
          whr_at[d] = -1;
          adl_at[d] = -1;
          rr_at[d] = -1;
        end
        rb_q = '1;
      end else if (seen_reset) begin
        int d;
        int twb;
        int twhr;
        int tadl;
        int trr;
        int trhw;
        twb  = int'(timing0[c][7:0]);
        twhr = int'(timing0[c][15:8]);
        tadl = int'(timing0[c][23:16]);
        trhw = int'(timing1[c][7:0]);
        trr  = int'(timing1[c][15:8]);
        cyc++;
        // Ready/busy rises
        for (int k = 0; k < DIES_PER_CH; k++) begin
          if (rb_n[k] === 1'b1 && rb_q[k] === 1'b0) rr_at[k] = cyc;
        end
        rb_q = rb_n;
        // A sequence closes when its chip enable rises.
        if (open_die >= 0 && ce_n[open_die] !== 1'b0) open_die = -1;
        d = sel_die(ce_n);
        if (strobe === 1'b1 && d >= 0) begin
          if (busy_at[d] >= 0) begin
            if (cyc - busy_at[d] < longint'(twb) + 1)
              chk_fail($sformatf(
                       "%m: die %0d strobed %0d cycles after a busy-making cycle, tWB %0d",
                       d,
                       cyc - busy_at[d],
                       twb
                       ));
            busy_at[d] = -1;
          end
          if (!ren && rhw_at >= 0) begin
            if (cyc - rhw_at < longint'(trhw) + 1)
              chk_fail($sformatf("%m: cycle %0d after data-out, tRHW %0d", cyc - rhw_at, trhw));
            rhw_at = -1;
          end
        end
        if (cle === 1'b1 && d >= 0) begin
          last_cmd[d] = dq;
          n_addr[d] = 0;
          n_din[d] = 0;
          open_die = d;
          whr_at[d] = -1;
          adl_at[d] = -1;
          if (dq inside {8'h30, 8'h31, 8'h3F, 8'h32, 8'h10, 8'h11, 8'hD0, 8'hD1, 8'hFF} ||
              dq == opc_resume)
            busy_at[d] = cyc;
          if (dq == 8'h70) whr_at[d] = cyc;
        end
        if (ale === 1'b1 && d >= 0) begin
          if (open_die != d)
            chk_fail($sformatf("%m: address cycle for die %0d outside its command sequence", d));
          n_addr[d]++;
          if (last_cmd[d] == 8'h78 && n_addr[d] == 3) whr_at[d] = cyc;
          if (last_cmd[d] == 8'h90 && n_addr[d] == 1) whr_at[d] = cyc;
          if (last_cmd[d] == 8'h80 && n_addr[d] == 5) adl_at[d] = cyc;
          if (last_cmd[d] == 8'hEF && n_addr[d] == 1) adl_at[d] = cyc;
          if (last_cmd[d] == 8'hEE && n_addr[d] == 1) busy_at[d] = cyc;
        end
        if (wen === 1'b1 && d >= 0) begin
          if (open_die != d)
            chk_fail($sformatf("%m: data-in cycle for die %0d outside its command sequence", d));
          if (n_din[d] == 0 && adl_at[d] >= 0 && cyc - adl_at[d] < longint'(tadl) + 1)
            chk_fail($sformatf(
                     "%m: die %0d data-in %0d cycles after the address, tADL %0d",
                     d,
                     cyc - adl_at[d],
                     tadl
                     ));
          n_din[d]++;
          if (last_cmd[d] == 8'hEF && n_din[d] == 4) busy_at[d] = cyc;
        end
        if (ren === 1'b1 && d >= 0) begin
          if (whr_at[d] >= 0) begin
            if (cyc - whr_at[d] < longint'(twhr) + 1)
              chk_fail($sformatf(
                       "%m: die %0d data-out %0d cycles after %02hh, tWHR %0d",
                       d,
                       cyc - whr_at[d],
                       last_cmd[d],
                       twhr
                       ));
            whr_at[d] = -1;
          end
          if (rr_at[d] >= 0) begin
            if (!(last_cmd[d] inside {8'h70, 8'h78, 8'h90}) && cyc - rr_at[d] < longint'(trr) + 1)
              chk_fail(
                  $sformatf(
                  "%m: die %0d data-out %0d cycles after ready, tRR %0d", d, cyc - rr_at[d], trr));
            rr_at[d] = -1;
          end
          rhw_at = cyc;
        end
      end
    end
  end


  // ------------------------------------------------------------------------------------------
  // Suspend and resume, per channel and die
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_susp
    logic                   s_prst_n;
    logic                   s_seen_reset;
    logic [DIES_PER_CH-1:0] s_ce_n;
    logic [            7:0] s_dq;
    logic                   s_cle;
    logic                   s_ren;
    logic                   s_dvld;
    logic [            7:0] s_din;

    assign s_prst_n = phy_rst_n[c];
    assign s_ce_n   = phy_ce_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign s_dq     = phy_dout[c*16+:8];
    assign s_cle    = phy_cle[c];
    assign s_ren    = phy_ren[c];
    assign s_dvld   = phy_dvld[c];
    assign s_din    = phy_din[c*16+:8];

    initial s_seen_reset = 1'b0;
    always @(posedge phy_clk[c] or negedge s_prst_n) begin
      if (!s_prst_n) s_seen_reset <= 1'b1;
    end

    logic [7:0] s_last_cmd[DIES_PER_CH];
    logic [7:0] s_setup[DIES_PER_CH];  // 80h or 60h of the sequence in progress
    bit s_pe_open[DIES_PER_CH];  // a program or erase confirmed and not seen to end
    int s_susp_cnt[DIES_PER_CH];  // suspends since its confirm
    bit s_unres[DIES_PER_CH];  // suspend sent, no ready status since
    bit s_held[DIES_PER_CH];  // status showed the suspend bit, no resume or reset since
    int s_ret_q[$];  // die of each outstanding data-out, -1 when not a status byte

    function automatic int s_sel(logic [DIES_PER_CH-1:0] ce);
      for (int d = 0; d < DIES_PER_CH; d++) if (ce[d] === 1'b0) return d;
      return -1;
    endfunction

    always @(posedge phy_clk[c] or negedge s_prst_n) begin
      if (!s_prst_n) begin
        for (int d = 0; d < DIES_PER_CH; d++) begin
          s_last_cmd[d] = 8'h00;
          s_setup[d] = 8'h00;
          s_pe_open[d] = 1'b0;
          s_susp_cnt[d] = 0;
          s_unres[d] = 1'b0;
          s_held[d] = 1'b0;
        end
        s_ret_q.delete();
      end else if (s_seen_reset) begin
        int d;
        d = s_sel(s_ce_n);
        // Status bytes of earlier data-out cycles (returned in order)
        if (s_dvld === 1'b1 && s_ret_q.size() != 0) begin
          int sd;
          sd = s_ret_q.pop_front();
          if (sd >= 0 && s_din[6] === 1'b1) begin
            if (s_din[stat_susp_bit] === 1'b1) begin
              if (!s_pe_open[sd])
                chk_fail($sformatf("%m: die %0d reads suspended with no program or erase", sd));
              s_held[sd] = 1'b1;
            end else begin
              // ready and not suspended: the program or erase has ended
              s_pe_open[sd] = 1'b0;
              s_held[sd] = 1'b0;
            end
            s_unres[sd] = 1'b0;
          end
        end
        if (s_cle === 1'b1 && d >= 0) begin
          logic [7:0] b;
          b = s_dq;
          if (b == opc_suspend) begin
            if (!s_pe_open[d])
              chk_fail($sformatf("%m: suspend %02hh to die %0d with no program or erase", b, d));
            s_susp_cnt[d]++;
            if (s_susp_cnt[d] > 1)
              chk_fail($sformatf(
                       "%m: die %0d: suspend number %0d of one program or erase", d, s_susp_cnt[d]
                       ));
            s_unres[d] = 1'b1;
          end else if (b == opc_resume) begin
            if (!s_held[d])
              chk_fail($sformatf(
                       "%m: resume %02hh to die %0d, which is not suspended (%s)",
                       b,
                       d,
                       s_unres[d] ? "suspend unresolved" : "no suspended operation"
                       ));
            s_held[d]  = 1'b0;
            s_unres[d] = 1'b0;
          end else if (b == 8'h80 || b == 8'h60) begin
            if (s_held[d] || s_unres[d])
              chk_fail($sformatf(
                       "%m: %02hh on die %0d while a program or erase is %s",
                       b,
                       d,
                       s_held[d] ? "suspended" : "being suspended"
                       ));
            s_setup[d] = b;
          end else if ((b == 8'h10 && s_setup[d] == 8'h80) ||
                       (b == 8'hD0 && s_setup[d] == 8'h60)) begin
            s_pe_open[d]  = 1'b1;
            s_susp_cnt[d] = 0;
            s_setup[d]    = 8'h00;
          end else if (b == 8'hFF) begin
            s_pe_open[d]  = 1'b0;
            s_susp_cnt[d] = 0;
            s_unres[d]    = 1'b0;
            s_held[d]     = 1'b0;
            s_setup[d]    = 8'h00;
          end
          if (b != opc_suspend) s_last_cmd[d] = b;
          else s_last_cmd[d] = 8'h00;
        end
        if (s_ren === 1'b1 && d >= 0) begin
          s_ret_q.push_back((s_last_cmd[d] == 8'h70 || s_last_cmd[d] == 8'h78) ? d : -1);
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Multi-plane commands and cache reads, per channel and die
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_mpc
    logic                   m_prst_n;
    logic                   m_seen_reset;
    logic [DIES_PER_CH-1:0] m_ce_n;
    logic [DIES_PER_CH-1:0] m_rb_n;
    logic [            7:0] m_dq;
    logic                   m_cle;
    logic                   m_ale;
    logic                   m_ren;
    logic                   m_dvld;
    logic [            7:0] m_din;

    assign m_prst_n = phy_rst_n[c];
    assign m_ce_n   = phy_ce_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign m_rb_n   = phy_rb_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign m_dq     = phy_dout[c*16+:8];
    assign m_cle    = phy_cle[c];
    assign m_ale    = phy_ale[c];
    assign m_ren    = phy_ren[c];
    assign m_dvld   = phy_dvld[c];
    assign m_din    = phy_din[c*16+:8];

    initial m_seen_reset = 1'b0;
    always @(posedge phy_clk[c] or negedge m_prst_n) begin
      if (!m_prst_n) m_seen_reset <= 1'b1;
    end

    logic [7:0] m_cmd[DIES_PER_CH];  // last command byte
    logic [7:0] m_setup[DIES_PER_CH];  // 00h, 80h, 60h, 06h, 05h, 78h of the open sequence
    logic [7:0] m_ab[DIES_PER_CH][5];  // its address cycles
    int m_na[DIES_PER_CH];
    logic [7:0] m_first[DIES_PER_CH];  // pending first-plane confirm (11h, D1h, 32h) or 00h
    int m_row1[DIES_PER_CH];  // and its row
    int m_mprow[DIES_PER_CH][2];  // rows of the last multi-plane operation by plane
    logic [1:0] m_stat_due[DIES_PER_CH];  // planes whose 78h is due (program, erase)
    logic [1:0] m_stat_held[DIES_PER_CH];  // and while the operation is suspended
    bit m_susp_sent[DIES_PER_CH];  // suspend sent with a 78h due, not yet resolved
    logic [1:0] m_sel_due[DIES_PER_CH];  // planes whose 06h-E0h is due (read)
    bit m_mprd[DIES_PER_CH];  // a multi-plane read's data is being output
    bit m_mp_out[DIES_PER_CH];  // and its data-out has begun (a column change)
    bit m_sel_ok[DIES_PER_CH];  // a column change selected the output since the last confirm
    bit m_pg[DIES_PER_CH];  // a page read (00h-30h) was the die's last array command
    bit m_chain[DIES_PER_CH];  // chain open (31h, no 3Fh, reset or other array command since)
    bit m_abusy[DIES_PER_CH];  // array reading ahead (31h, no array-ready status since)
    int m_chain_pl[DIES_PER_CH];
    bit m_cache_out[DIES_PER_CH];  // output from the cache register (after 31h or 3Fh)
    int m_ret_q[$];  // die of each outstanding status data-out, -1 otherwise
    int m_ret_pl[$];  // and the plane of a 78h, -1 for 70h or no status

    function automatic int m_sel(logic [DIES_PER_CH-1:0] ce);
      for (int d = 0; d < DIES_PER_CH; d++) if (ce[d] === 1'b0) return d;
      return -1;
    endfunction

    // Row of the open sequence: after two column cycles (00h, 80h, 06h) or alone (60h, 78h)
    function automatic int m_row(int d);
      if (m_setup[d] == 8'h60 || m_setup[d] == 8'h78)
        return int'({m_ab[d][2][3:0], m_ab[d][1], m_ab[d][0]});
      return int'({m_ab[d][4][3:0], m_ab[d][3], m_ab[d][2]});
    endfunction

    function automatic int m_plane(int row);
      return (row >> 8) & 1;
    endfunction

    // A program, erase, page read, feature or ID command starts on die d.
    function automatic void m_array_start(int d, string what);
      if (m_chain[d] && m_abusy[d])
        chk_fail(
            $sformatf(
            "%m: die %0d: %s in an open cache-read chain (no 3Fh, array not seen ready)", d, what));
      m_chain[d] = 1'b0;
      m_abusy[d] = 1'b0;
      if (m_stat_due[d] != 2'b00)
        chk_fail($sformatf(
                 "%m: die %0d: %s before the 78h status of plane(s) %b of a multi-plane operation",
                 d,
                 what,
                 m_stat_due[d]
                 ));
      // A multi-plane read that gives its die back ends without any data-out: its pages are
      // lost to this command. Once its data-out has begun, both planes are output first.
      if (m_sel_due[d] != 2'b00 && m_mp_out[d])
        chk_fail($sformatf(
                 "%m: die %0d: %s before the 06h-E0h data-out of plane(s) %b of a multi-plane read",
                 d,
                 what,
                 m_sel_due[d]
                 ));
      m_stat_due[d] = 2'b00;
      m_sel_due[d] = 2'b00;
      m_mprd[d] = 1'b0;
      m_mp_out[d] = 1'b0;
      m_pg[d] = 1'b0;
      m_cache_out[d] = 1'b0;
    endfunction

    // Second-plane confirm b of die d against the first plane's f.
    function automatic void m_second(int d, logic [7:0] f, logic [7:0] b, bit same_page);
      int r;
      r = m_row(d);
      if (m_first[d] != f)
        chk_fail(
            $sformatf(
            "%m: die %0d: %02hh after first-plane %02hh (expected %02hh first)", d, b, m_first[d], f
            ));
      if (m_plane(r) == m_plane(m_row1[d]))
        chk_fail($sformatf(
                 "%m: die %0d: multi-plane %02hh/%02hh on one plane (rows %05h, %05h)",
                 d,
                 f,
                 b,
                 m_row1[d],
                 r
                 ));
      if (same_page && (r & 'hFF) != (m_row1[d] & 'hFF))
        chk_fail($sformatf(
                 "%m: die %0d: multi-plane %02hh/%02hh of different pages (rows %05h, %05h)",
                 d,
                 f,
                 b,
                 m_row1[d],
                 r
                 ));
      m_mprow[d][m_plane(m_row1[d])] = m_row1[d];
      m_mprow[d][m_plane(r)] = r;
      m_first[d] = 8'h00;
    endfunction

    always @(posedge phy_clk[c] or negedge m_prst_n) begin
      if (!m_prst_n) begin
        for (int d = 0; d < DIES_PER_CH; d++) begin
          m_cmd[d] = 8'h00;
          m_setup[d] = 8'h00;
          m_na[d] = 0;
          m_first[d] = 8'h00;
          m_row1[d] = 0;
          m_mprow[d][0] = -1;
          m_mprow[d][1] = -1;
          m_stat_due[d] = 2'b00;
          m_stat_held[d] = 2'b00;
          m_susp_sent[d] = 1'b0;
          m_sel_due[d] = 2'b00;
          m_mprd[d] = 1'b0;
          m_mp_out[d] = 1'b0;
          m_sel_ok[d] = 1'b0;
          m_pg[d] = 1'b0;
          m_chain[d] = 1'b0;
          m_abusy[d] = 1'b0;
          m_chain_pl[d] = 0;
          m_cache_out[d] = 1'b0;
        end
        m_ret_q.delete();
        m_ret_pl.delete();
      end else if (m_seen_reset) begin
        int d;
        d = m_sel(m_ce_n);
        // Status bytes come back in order: the array ready bit ends a read-ahead. A ready status
        // without the suspend bit ends a program or erase: its 78h byte is that plane's status.
        // A suspend's status with the suspend bit holds the 78h rule until the resume (the die
        // serves reads meanwhile); one without it found the operation ended.
        if (m_dvld === 1'b1 && m_ret_q.size() != 0) begin
          int sd;
          int sp;
          sd = m_ret_q.pop_front();
          sp = m_ret_pl.pop_front();
          if (sd >= 0 && m_din[5] === 1'b1 && m_din[6] === 1'b1) m_abusy[sd] = 1'b0;
          if (sd >= 0 && m_din[6] === 1'b1 && m_din[stat_susp_bit] === 1'b1 && m_susp_sent[sd])
          begin
            m_stat_held[sd] = m_stat_due[sd];
            m_stat_due[sd]  = 2'b00;
            m_susp_sent[sd] = 1'b0;
          end else if (sd >= 0 && m_din[6] === 1'b1 && m_din[stat_susp_bit] !== 1'b1) begin
            m_susp_sent[sd] = 1'b0;
            if (sp >= 0) m_stat_due[sd][sp] = 1'b0;
          end
        end
        if (m_cle === 1'b1 && d >= 0) begin
          logic [7:0] b;
          b = m_dq;
          if (m_first[d] != 8'h00 &&
              !(b inside {8'h70, 8'h78, 8'hFF}) &&
              !(b == 8'h80 && m_first[d] == 8'h11) && !(b == 8'h60 && m_first[d] == 8'hD1) &&
              !(b == 8'h00 && m_first[d] == 8'h32) &&
              !(m_setup[d] == 8'h80 && m_first[d] == 8'h11 && b == 8'h10) &&
              !(m_setup[d] == 8'h60 && m_first[d] == 8'hD1 && b == 8'hD0) &&
              !(m_setup[d] == 8'h00 && m_first[d] == 8'h32 && b == 8'h30))
            chk_fail($sformatf(
                     "%m: die %0d: %02hh while the first plane of a multi-plane %02hh waits",
                     d,
                     b,
                     m_first[d]
                     ));
          if (b == opc_suspend && m_stat_due[d] != 2'b00) m_susp_sent[d] = 1'b1;
          if (b == opc_resume) begin
            m_stat_due[d]  = m_stat_due[d] | m_stat_held[d];
            m_stat_held[d] = 2'b00;
          end
          case (b)
            8'hFF: begin
              m_first[d] = 8'h00;
              m_stat_due[d] = 2'b00;
              m_stat_held[d] = 2'b00;
              m_susp_sent[d] = 1'b0;
              m_sel_due[d] = 2'b00;
              m_mprd[d] = 1'b0;
              m_mp_out[d] = 1'b0;
              m_pg[d] = 1'b0;
              m_chain[d] = 1'b0;
              m_abusy[d] = 1'b0;
              m_cache_out[d] = 1'b0;
            end
            8'h00, 8'h80, 8'h60, 8'h06, 8'h05, 8'h78, 8'h90, 8'hEE, 8'hEF: begin
              m_setup[d] = b;
              m_na[d] = 0;
              if (b == 8'h80) m_array_start(d, "program (80h)");
              if (b == 8'h60) m_array_start(d, "erase (60h)");
              if (b inside {8'h90, 8'hEE, 8'hEF}) m_array_start(d, "ID or feature command");
            end
            8'h11, 8'h10: begin
              if (m_setup[d] != 8'h80)
                chk_fail($sformatf("%m: die %0d: %02hh without 80h and address", d, b));
              if (b == 8'h11) begin
                if (m_first[d] != 8'h00)
                  chk_fail($sformatf("%m: die %0d: 11h with a first plane pending", d));
                m_first[d] = 8'h11;
                m_row1[d]  = m_row(d);
              end else if (m_first[d] == 8'h11) begin
                m_second(d, 8'h11, b, 1'b1);
                m_stat_due[d] = 2'b11;
              end
              m_setup[d] = 8'h00;
            end
            8'hD1, 8'hD0: begin
              if (m_setup[d] != 8'h60)
                chk_fail($sformatf("%m: die %0d: %02hh without 60h and address", d, b));
              if (b == 8'hD1) begin
                if (m_first[d] != 8'h00)
                  chk_fail($sformatf("%m: die %0d: D1h with a first plane pending", d));
                m_first[d] = 8'hD1;
                m_row1[d]  = m_row(d);
              end else if (m_first[d] == 8'hD1) begin
                m_second(d, 8'hD1, b, 1'b0);
                m_stat_due[d] = 2'b11;
              end
              m_setup[d] = 8'h00;
            end
            8'h32, 8'h30: begin
              if (m_setup[d] != 8'h00 || m_na[d] != 5)
                chk_fail($sformatf("%m: die %0d: %02hh without 00h and five address cycles", d, b));
              if (m_first[d] == 8'h00 || b == 8'h32) m_array_start(d, "page read");
              if (b == 8'h32) begin
                if (m_first[d] != 8'h00)
                  chk_fail($sformatf("%m: die %0d: 32h with a first plane pending", d));
                m_first[d] = 8'h32;
                m_row1[d]  = m_row(d);
              end else if (m_first[d] == 8'h32) begin
                m_second(d, 8'h32, b, 1'b1);
                m_sel_due[d] = 2'b11;
                m_mprd[d] = 1'b1;
                m_mp_out[d] = 1'b0;
              end else begin
                m_pg[d] = 1'b1;
                m_chain_pl[d] = m_plane(m_row(d));
              end
              m_sel_ok[d] = 1'b0;
              m_setup[d]  = 8'h00;
            end
            8'h31: begin
              if (m_setup[d] == 8'h00 && m_na[d] == 5) begin
                // random form
                if (!m_chain[d] && !m_pg[d])
                  chk_fail($sformatf("%m: die %0d: 00h-address-31h without a page read", d));
                if (m_plane(m_row(d)) != m_chain_pl[d])
                  chk_fail($sformatf(
                           "%m: die %0d: random cache read of row %05h off the chain's plane %0d",
                           d,
                           m_row(
                               d
                           ),
                           m_chain_pl[d]
                           ));
              end else if (!m_chain[d] && !m_pg[d]) begin
                chk_fail($sformatf("%m: die %0d: 31h without a page read or an open chain", d));
              end
              m_chain[d] = 1'b1;
              m_abusy[d] = 1'b1;
              m_pg[d] = 1'b0;
              m_cache_out[d] = 1'b1;
              m_sel_ok[d] = 1'b0;
              m_setup[d] = 8'h00;
            end
            8'h3F: begin
              if (!m_chain[d]) chk_fail($sformatf("%m: die %0d: 3Fh without an open chain", d));
              m_chain[d] = 1'b0;
              m_abusy[d] = 1'b0;
              m_pg[d] = 1'b0;
              m_cache_out[d] = 1'b1;
              m_sel_ok[d] = 1'b0;
              m_setup[d] = 8'h00;
            end
            8'hE0: begin
              if (m_setup[d] == 8'h06 && m_na[d] == 5) begin
                int r;
                int p;
                r = m_row(d);
                p = m_plane(r);
                if (m_mprd[d]) begin
                  if (m_mprow[d][p] != r)
                    chk_fail(
                        $sformatf(
                        "%m: die %0d: 06h selects row %05h, not a row of its multi-plane read", d, r
                        ));
                  m_sel_due[d][p] = 1'b0;
                  m_mp_out[d] = 1'b1;
                end
                m_sel_ok[d] = 1'b1;
              end else if (m_setup[d] == 8'h05 && m_na[d] == 2) begin
                m_sel_ok[d] = 1'b1;
              end else begin
                chk_fail($sformatf("%m: die %0d: E0h without 05h or 06h and its address", d));
              end
              m_setup[d] = 8'h00;
            end
            default: ;
          endcase
          m_cmd[d] = b;
        end
        if (m_ale === 1'b1 && d >= 0) begin
          if (m_na[d] < 5) m_ab[d][m_na[d]] = m_dq;
          m_na[d]++;
        end
        if (m_ren === 1'b1 && d >= 0) begin
          bit st;
          st = m_cmd[d] == 8'h70 || (m_cmd[d] == 8'h78);
          m_ret_q.push_back(st ? d : -1);
          m_ret_pl.push_back((m_cmd[d] == 8'h78 && m_setup[d] == 8'h78) ? m_plane(m_row(d)) : -1);
          if (!st && !(m_cmd[d] inside {8'h90, 8'hEE})) begin
            if (m_mprd[d] && !m_sel_ok[d])
              chk_fail($sformatf("%m: die %0d: multi-plane read data-out without 06h-E0h", d));
            if (m_cache_out[d] && !m_sel_ok[d])
              chk_fail($sformatf("%m: die %0d: cache-register data-out without 05h-E0h", d));
          end
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Slots written by the PHY adapters (core clock)
  // ------------------------------------------------------------------------------------------
  int slot_owner[BUF_SLOTS];  // channel whose sequencer holds the slot's grant, -1 none

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < BUF_SLOTS; i++) slot_owner[i] = -1;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (ph_wr_valid[ch] === 1'b1 && ph_wr_ready[ch] === 1'b1) begin
          int sl;
          sl = int'(ph_wr_slot[ch*SLOT_W+:SLOT_W]);
          if (slot_owner[sl] != ch)
            chk_fail($sformatf(
                     "%m: channel %0d writes read data to slot %0d, %s",
                     ch,
                     sl,
                     (slot_owner[sl] < 0) ? "which its sequencer has not reserved" : $sformatf(
                         "reserved by channel %0d", slot_owner[sl]
                     )
                     ));
        end
      end
      for (int ch = 0; ch < NUM_CH; ch++)
      if (ph_free_valid[ch] === 1'b1 && ph_free_ready[ch] === 1'b1)
        slot_owner[int'(ph_free_slot[ch*SLOT_W+:SLOT_W])] = -1;
      if (ds_free_valid === 1'b1 && ds_free_ready === 1'b1) slot_owner[int'(ds_free_slot)] = -1;
      if (rc_free_valid === 1'b1 && rc_free_ready === 1'b1) slot_owner[int'(rc_free_slot)] = -1;
      if (dh_agnt_valid === 1'b1) slot_owner[int'(dh_agnt_slot)] = -1;
      for (int ch = 0; ch < NUM_CH; ch++)
      if (cs_agnt_valid[ch] === 1'b1) slot_owner[int'(cs_agnt_slot[ch*SLOT_W+:SLOT_W])] = ch;
    end
  end

endmodule

bind bnf_top bnf_phy_protocol_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH),
    .BUF_SLOTS  (BUF_SLOTS)
) u_bnf_phy_protocol_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .pready       (pready),
    .pslverr      (pslverr),
    .phy_clk      (phy_clk),
    .phy_rst_n    (phy_rst_n),
    .phy_cle      (phy_cle),
    .phy_ale      (phy_ale),
    .phy_wen      (phy_wen),
    .phy_ren      (phy_ren),
    .phy_dout     (phy_dout),
    .phy_din      (phy_din),
    .phy_dvld     (phy_din_valid),
    .phy_ce_n     (phy_ce_n),
    .phy_rb_n     (phy_rb_n),
    .cs_agnt_valid(cs_agnt_valid | cs_rc_agnt_valid),
    .cs_agnt_slot (cs_agnt_slot),
    .ph_wr_valid  (ph_wr_valid),
    .ph_wr_ready  (ph_wr_ready),
    .ph_wr_slot   (ph_wr_slot),
    .ph_free_valid(ph_free_valid),
    .ph_free_ready(ph_free_ready),
    .ph_free_slot (ph_free_slot),
    .dh_agnt_valid(dh_agnt_valid),
    .dh_agnt_slot (dh_agnt_slot),
    .ds_free_valid(ds_free_valid),
    .ds_free_ready(ds_free_ready),
    .ds_free_slot (ds_free_slot),
    .rc_free_valid(rc_free_valid),
    .rc_free_ready(rc_free_ready),
    .rc_free_slot (rc_free_slot)
);
