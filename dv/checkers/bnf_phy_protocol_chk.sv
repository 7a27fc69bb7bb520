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
module bnf_phy_protocol_chk #(
    parameter int NUM_CH      = 8,
    parameter int DIES_PER_CH = 4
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
    input logic [NUM_CH*DIES_PER_CH-1:0] phy_rb_n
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
          if (dq inside {8'h30, 8'h31, 8'h3F, 8'h32, 8'h10, 8'h11, 8'hD0, 8'hFF} ||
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

endmodule

bind bnf_top bnf_phy_protocol_chk #(
    .NUM_CH     (NUM_CH),
    .DIES_PER_CH(DIES_PER_CH)
) u_bnf_phy_protocol_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .paddr    (paddr),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pready   (pready),
    .pslverr  (pslverr),
    .phy_clk  (phy_clk),
    .phy_rst_n(phy_rst_n),
    .phy_cle  (phy_cle),
    .phy_ale  (phy_ale),
    .phy_wen  (phy_wen),
    .phy_ren  (phy_ren),
    .phy_dout (phy_dout),
    .phy_din  (phy_din),
    .phy_dvld (phy_din_valid),
    .phy_ce_n (phy_ce_n),
    .phy_rb_n (phy_rb_n)
);
