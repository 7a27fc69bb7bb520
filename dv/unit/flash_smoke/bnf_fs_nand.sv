// bnf_fs_nand: behavioural NAND dies and PHY data return of one channel, for the flash smoke
// test. It decodes the PHY interface every PHY clock (command, address, data-in, data-out
// request per "Interfaces", "PHY interface"), keeps a page register per die and sparse page
// storage, answers reset, read ID, read status (70h, 78h), get and set features, page read,
// page program, block erase, suspend and resume (of a multi-plane program or erase too), drives
// ready/busy, and returns data-out words after a fixed latency. It checks the bus rules (one
// strobe per cycle, one CE low, commands only to a ready die except status, reset and suspend)
// and the timing minimums tADL, tWHR, tRHW and tCCS. Two planes per die (plane = row bit 8):
// multi-plane program (80h-11h, then 80h-10h), erase (60h-D1h, then 60h-D0h) and read
// (00h-32h, then 00h-30h, data-out per plane after 06h-E0h), with a short busy (t_dbsy) after
// each first-plane command, and read status enhanced (78h) with the fail bit of the addressed
// plane. Cache reads: 31h moves the page register to the cache register and starts the array
// on the next page (00h, address, 31h: on that page), 3Fh moves the last page without a new
// array read; status bit 6 is the cache register ready (and ready/busy), bit 5 the array ready;
// data-out then comes from the cache. Faults: stuck busy for the next n array commands or the
// next n feature commands (until a reset), program fail, erase fail (whole die or one plane).
class bnf_fs_nand #(
    int D = 4
);

  localparam int PAGE = 18432;
  localparam int K_NONE = 0, K_READ = 1, K_PROG = 2, K_ERASE = 3, K_RESET = 4;
  localparam int K_FGET = 5, K_FSET = 6, K_SUSP = 7, K_DBSY = 8, K_CACHE = 9;
  localparam int B_WAIT_ARRAY = -2;  // busy: a cache transfer waits for the array
  localparam int M_STATUS = 0, M_DATA = 1, M_ID = 2, M_FEAT = 3;
  localparam int I_NONE = 0, I_PROG = 1, I_FEAT = 2;

  virtual bnf_fs_phy_if #(.D(D)) vif;

  // array times and the PHY latency, PHY cycles
  int t_r = 200;
  int t_prog = 300;
  int t_bers = 300;
  int t_rst = 20;
  int t_feat = 10;
  int t_susp = 5;
  int t_dbsy = 3;
  int t_rcbsy = 4;
  int latency = 4;
  // timing minimums checked, PHY cycles
  int t_adl = 0;
  int t_whr = 0;
  int t_rhw = 0;
  int t_ccs = 0;

  // storage: page contents by {die, row}
  bit [7:0] pages[longint][];
  bit [31:0] feat[int];
  // per die
  bit [7:0] preg[D][PAGE];
  bit [7:0] susp_preg[D][PAGE];  // program data kept while suspended
  int busy[D];  // remaining busy cycles, -1 stuck until reset
  int kind[D];
  bit fail[D];
  bit susp[D];
  int susp_left[D];
  int susp_kind[D];
  int susp_row[D];
  // a suspended multi-plane operation: its pairing, plane one's row and page register
  bit susp_mp[D];
  int susp_mp_row[D];
  bit [7:0] susp_preg1[D][PAGE];
  // multi-plane state: the first plane's command and row, its page register, per-plane fails
  bit [7:0] preg1[D][PAGE];
  int mp_kind[D];
  int mp_row[D];
  bit mp_pair[D];  // the array operation in progress covers both planes
  bit mp_rd[D];  // the page registers hold a multi-plane read
  bit out_p1[D];  // data-out from the first plane's page register
  bit pfail[D][2];
  int st_plane[D];  // plane of a 78h status read, -1 for 70h
  longint last_e0[D];
  bit ccs_pend[D];
  // cache read state: the cache register, the array read in the background, its page
  bit [7:0] creg[D][PAGE];
  int abusy[D];  // remaining array cycles of a cache read-ahead, -1 stuck until reset
  int a_row[D];
  int c_next[D];  // page the array reads after the pending transfer, -1 none (3Fh)
  bit cmode[D];  // data-out from the cache register
  int out_mode[D];
  int out_ret[D];  // output that 00h returns to after a status command (ONFI)
  int out_idx[D];
  int col[D];
  int row[D];
  int in_mode[D];
  bit [7:0] cmd[D];
  bit [7:0] addr[D][$];
  bit [7:0] fparam[D][$];
  bit [7:0] faddr[D];
  longint last_addr[D];
  longint last_ren[D];
  longint last_stcmd[D];
  bit adl_pend[D];
  bit whr_pend[D];
  // fault injection
  int stuck_ops[D];
  int stuck_feat[D];  // get and set features
  bit fail_prog[D];
  bit fail_erase[D];
  bit fail_prog_pl[D][2];
  bit fail_erase_pl[D][2];
  // logs for the test
  int n_cmd[D][256];
  longint t_cmd[D][256];  // PHY cycle of each command byte's latest cycle on the bus, -1 none
  bit [31:0] feat_log[$];  // {die, faddr, ...} of each set features: see feat_log_*
  int feat_log_die[$];
  int feat_log_addr[$];
  string errors[$];
  // data-out return queue
  bit [15:0] dq[$];
  longint dq_t[$];
  longint cyc;
  bit trace;
  bit active;  // set by the test after reset

  function new(virtual bnf_fs_phy_if #(.D(D)) vif);
    this.vif = vif;
    cyc = 0;
    trace = $test$plusargs("nand_trace");
    active = 0;
    for (int d = 0; d < D; d++) begin
      busy[d]       = 0;
      kind[d]       = K_NONE;
      fail[d]       = 0;
      susp[d]       = 0;
      out_mode[d]   = M_STATUS;
      out_ret[d]    = M_DATA;
      in_mode[d]    = I_NONE;
      cmd[d]        = 8'h00;
      last_ren[d]   = -1000;
      last_addr[d]  = 0;
      adl_pend[d]   = 0;
      whr_pend[d]   = 0;
      stuck_ops[d]  = 0;
      stuck_feat[d] = 0;
      fail_prog[d]  = 0;
      fail_erase[d] = 0;
      mp_kind[d]    = K_NONE;
      mp_pair[d]    = 0;
      mp_rd[d]      = 0;
      out_p1[d]     = 0;
      st_plane[d]   = -1;
      ccs_pend[d]   = 0;
      abusy[d]      = 0;
      cmode[d]      = 0;
      for (int p = 0; p < 2; p++) begin
        pfail[d][p]         = 0;
        fail_prog_pl[d][p]  = 0;
        fail_erase_pl[d][p] = 0;
      end
      for (int c = 0; c < 256; c++) begin
        n_cmd[d][c] = 0;
        t_cmd[d][c] = -1;
      end
    end
  endfunction

  function void err(string msg);
    errors.push_back($sformatf("nand cycle %0d: %s", cyc, msg));
  endfunction

  function longint pkey(int d, int r);
    return (longint'(d) << 24) | longint'(r);
  endfunction

  function bit [7:0] status(int d);
    bit [7:0] s;
    s = 8'h80;
    if (busy[d] == 0) s |= 8'h40;
    if (busy[d] == 0 && abusy[d] == 0) s |= 8'h20;
    if (susp[d] && busy[d] == 0) s |= 8'h04;
    if (st_plane[d] >= 0 ? pfail[d][st_plane[d]] : fail[d]) s |= 8'h01;
    return s;
  endfunction

  function bit [7:0] id_byte(int d, int i);
    bit [7:0] id[4];
    id = '{8'h2C, 8'h84, 8'h64 + 8'(d), 8'h3C};
    return id[i%4];
  endfunction

  // Array commands (read, program, erase) honour a pending stuck-busy fault, get and set
  // features a pending stuck-feature fault.
  function void start_busy(int d, int t, int k);
    kind[d] = k;
    if (stuck_ops[d] > 0 && (k == K_READ || k == K_PROG || k == K_ERASE)) begin
      stuck_ops[d]--;
      busy[d] = -1;
    end else if (stuck_feat[d] > 0 && (k == K_FGET || k == K_FSET)) begin
      stuck_feat[d]--;
      busy[d] = -1;
    end else begin
      busy[d] = t;
    end
  endfunction

  // The output an operation selects; a status output in force stays until 00h (poll mode).
  function void set_out(int d, int m);
    out_ret[d] = m;
    if (out_mode[d] != M_STATUS) out_mode[d] = m;
  endfunction

  function void complete(int d);
    longint k;
    case (kind[d])
      K_READ: begin
        k = pkey(d, row[d]);
        for (int i = 0; i < PAGE; i++) preg[d][i] = pages.exists(k) ? pages[k][i] : 8'hFF;
        if (mp_pair[d]) begin
          k = pkey(d, mp_row[d]);
          for (int i = 0; i < PAGE; i++) preg1[d][i] = pages.exists(k) ? pages[k][i] : 8'hFF;
        end
        mp_rd[d]  = mp_pair[d];
        out_p1[d] = 0;
        set_out(d, M_DATA);
      end
      K_PROG: begin
        pfail[d][plane(row[d])] = fail_prog[d] || fail_prog_pl[d][plane(row[d])];
        if (!pfail[d][plane(row[d])]) begin
          k = pkey(d, row[d]);
          pages[k] = new[PAGE];
          for (int i = 0; i < PAGE; i++) pages[k][i] = preg[d][i];
        end
        if (mp_pair[d]) begin
          pfail[d][plane(mp_row[d])] = fail_prog[d] || fail_prog_pl[d][plane(mp_row[d])];
          if (!pfail[d][plane(mp_row[d])]) begin
            k = pkey(d, mp_row[d]);
            pages[k] = new[PAGE];
            for (int i = 0; i < PAGE; i++) pages[k][i] = preg1[d][i];
          end
        end
        fail[d] = pfail[d][0] || pfail[d][1];
        fail_prog[d] = 0;
        for (int p = 0; p < 2; p++) fail_prog_pl[d][p] = 0;
      end
      K_ERASE: begin
        pfail[d][plane(row[d])] = fail_erase[d] || fail_erase_pl[d][plane(row[d])];
        if (!pfail[d][plane(row[d])]) erase_block(d, row[d]);
        if (mp_pair[d]) begin
          pfail[d][plane(mp_row[d])] = fail_erase[d] || fail_erase_pl[d][plane(mp_row[d])];
          if (!pfail[d][plane(mp_row[d])]) erase_block(d, mp_row[d]);
        end
        fail[d] = pfail[d][0] || pfail[d][1];
        fail_erase[d] = 0;
        for (int p = 0; p < 2; p++) fail_erase_pl[d][p] = 0;
      end
      K_FGET: begin
        set_out(d, M_FEAT);
        out_idx[d] = 0;
      end
      default: ;
    endcase
    if (kind[d] != K_DBSY) mp_pair[d] = 0;
    kind[d] = K_NONE;
  endfunction

  function int plane(int r);
    return (r >> 8) & 1;
  endfunction

  function void erase_block(int d, int r);
    longint k;
    for (int p = 0; p < 256; p++) begin
      k = pkey(d, (r & 20'hFFF00) | p);
      if (pages.exists(k)) pages.delete(k);
    end
  endfunction

  // A first-plane command: the die holds the plane's address (and page register) and is busy
  // for t_dbsy; the second plane's command must address the other plane.
  function void first_plane(int d, int k);
    if (mp_kind[d] != K_NONE) err($sformatf("die %0d: two first-plane commands", d));
    mp_kind[d] = k;
    mp_row[d]  = row[d];
    if (k == K_PROG) for (int i = 0; i < PAGE; i++) preg1[d][i] = preg[d][i];
    start_busy(d, t_dbsy, K_DBSY);
  endfunction

  // The second plane's command: pairs with a pending first plane of the same kind.
  function void second_plane(int d, int k);
    mp_pair[d] = 0;
    if (mp_kind[d] != K_NONE) begin
      if (mp_kind[d] != k)
        err($sformatf("die %0d: multi-plane kinds %0d and %0d", d, mp_kind[d], k));
      else if (plane(mp_row[d]) == plane(row[d]))
        err($sformatf("die %0d: both rows on one plane", d));
      else if ((mp_row[d] & 8'hFF) != (row[d] & 8'hFF))
        err($sformatf("die %0d: planes on different pages", d));
      else mp_pair[d] = 1;
    end
    mp_kind[d] = K_NONE;
  endfunction

  function void command(int d, bit [7:0] b);
    n_cmd[d][b]++;
    t_cmd[d][b] = cyc;
    if (trace) $display("nand %0d: die %0d cmd %02h busy %0d", cyc, d, b, busy[d]);
    if (busy[d] != 0 && !(b inside {8'h70, 8'h78, 8'hFF, 8'h84})) begin
      err($sformatf("die %0d: command %02h while busy", d, b));
    end
    if (abusy[d] != 0 && !(b inside {8'h70, 8'h78, 8'hFF, 8'h00, 8'h31, 8'h3F, 8'h05, 8'hE0})) begin
      err($sformatf("die %0d: command %02h while the array reads ahead", d, b));
    end
    if (cyc - last_ren[d] < t_rhw) begin
      err($sformatf(
          "die %0d: command %02h %0d cycles after data-out (tRHW %0d)",
          d,
          b,
          cyc - last_ren[d],
          t_rhw
          ));
    end
    case (b)
      8'hFF: begin
        abusy[d]   = 0;
        cmode[d]   = 0;
        susp[d]    = 0;
        mp_kind[d] = K_NONE;
        mp_pair[d] = 0;
        mp_rd[d]   = 0;
        in_mode[d] = I_NONE;
        out_mode[d] = M_STATUS;
        out_ret[d]  = M_DATA;
        start_busy(d, t_rst, K_RESET);
      end
      8'h90, 8'h78, 8'hEE, 8'h60: begin
        cmd[d] = b;
        addr[d].delete();
        // Get features leaves status output; its bytes are selected when it completes.
        if (b == 8'hEE) out_mode[d] = M_DATA;
      end
      8'h70: begin
        st_plane[d]   = -1;
        out_mode[d]   = M_STATUS;
        last_stcmd[d] = cyc;
        whr_pend[d]   = 1;
      end
      8'hEF: begin
        cmd[d] = b;
        addr[d].delete();
        fparam[d].delete();
      end
      8'h00: begin
        cmd[d] = b;
        addr[d].delete();
        out_mode[d] = out_ret[d];
      end
      8'h30, 8'h32: begin
        if (cmd[d] != 8'h00 || addr[d].size() != 5) err($sformatf("die %0d: bad %02h", d, b));
        else begin
          col[d]   = {addr[d][1], addr[d][0]};
          row[d]   = {addr[d][4][3:0], addr[d][3], addr[d][2]};
          cmode[d] = 0;
          if (abusy[d] != 0) err($sformatf("die %0d: page read while the array reads ahead", d));
          if (b == 8'h32) first_plane(d, K_READ);
          else begin
            second_plane(d, K_READ);
            start_busy(d, t_r, K_READ);
          end
        end
        // A following 31h is the sequential form (no address of its own).
        cmd[d] = b;
      end
      8'h31, 8'h3F: begin
        if (b == 8'h3F) c_next[d] = -1;
        else if (cmd[d] == 8'h00 && addr[d].size() == 5) begin
          c_next[d] = {addr[d][4][3:0], addr[d][3], addr[d][2]};
        end else c_next[d] = row[d] + 1;
        kind[d] = K_CACHE;
        busy[d] = B_WAIT_ARRAY;
        cmd[d]  = b;
      end
      8'h06: begin
        cmd[d] = b;
        addr[d].delete();
      end
      8'h05: begin
        cmd[d] = b;
        addr[d].delete();
      end
      8'hE0: begin
        if (cmd[d] == 8'h05 && addr[d].size() == 2) begin
          col[d]      = {addr[d][1], addr[d][0]};
          out_mode[d] = M_DATA;
          out_ret[d]  = M_DATA;
          last_e0[d]  = cyc;
          ccs_pend[d] = 1;
        end else if (cmd[d] != 8'h06 || addr[d].size() != 5) err($sformatf("die %0d: bad E0h", d));
        else begin
          int r;
          r      = {addr[d][4][3:0], addr[d][3], addr[d][2]};
          col[d] = {addr[d][1], addr[d][0]};
          if (!(r == row[d] || (mp_rd[d] && r == mp_row[d]))) begin
            err($sformatf("die %0d: E0h for row %05h that was not read", d, r));
          end
          out_p1[d]   = mp_rd[d] && (r == mp_row[d]) && (r != row[d]);
          out_mode[d] = M_DATA;
          out_ret[d]  = M_DATA;
          last_e0[d]  = cyc;
          ccs_pend[d] = 1;
        end
        cmd[d] = b;
      end
      8'h80: begin
        cmd[d] = b;
        addr[d].delete();
        in_mode[d] = I_NONE;
        for (int i = 0; i < PAGE; i++) preg[d][i] = 8'hFF;
      end
      8'h10, 8'h11: begin
        if (cmd[d] != 8'h80 || in_mode[d] != I_PROG) err($sformatf("die %0d: bad %02h", d, b));
        else if (b == 8'h11) first_plane(d, K_PROG);
        else begin
          second_plane(d, K_PROG);
          start_busy(d, t_prog, K_PROG);
        end
        in_mode[d] = I_NONE;
        cmd[d] = b;
      end
      8'hD0, 8'hD1: begin
        if (cmd[d] != 8'h60 || addr[d].size() != 3) err($sformatf("die %0d: bad %02h", d, b));
        else begin
          row[d] = {addr[d][2][3:0], addr[d][1], addr[d][0]};
          if (b == 8'hD1) first_plane(d, K_ERASE);
          else begin
            second_plane(d, K_ERASE);
            start_busy(d, t_bers, K_ERASE);
          end
        end
      end
      8'h84: begin
        if (busy[d] > 0 && (kind[d] == K_PROG || kind[d] == K_ERASE) && !susp[d]) begin
          susp[d]        = 1;
          susp_left[d]   = busy[d];
          susp_kind[d]   = kind[d];
          susp_row[d]    = row[d];
          susp_mp[d]     = mp_pair[d];
          susp_mp_row[d] = mp_row[d];
          for (int i = 0; i < PAGE; i++) susp_preg[d][i] = preg[d][i];
          for (int i = 0; i < PAGE; i++) susp_preg1[d][i] = preg1[d][i];
          busy[d] = t_susp;
          kind[d] = K_SUSP;
        end
      end
      8'hD2: begin
        if (susp[d]) begin
          susp[d] = 0;
          busy[d] = susp_left[d];
          kind[d] = susp_kind[d];
          row[d] = susp_row[d];
          mp_pair[d] = susp_mp[d];
          mp_row[d] = susp_mp_row[d];
          for (int i = 0; i < PAGE; i++) preg[d][i] = susp_preg[d][i];
          for (int i = 0; i < PAGE; i++) preg1[d][i] = susp_preg1[d][i];
        end
      end
      default: err($sformatf("die %0d: unknown command %02h", d, b));
    endcase
  endfunction

  function void address(int d, bit [7:0] b);
    addr[d].push_back(b);
    last_addr[d] = cyc;
    if (cmd[d] == 8'h90 && addr[d].size() == 1) begin
      out_mode[d]   = M_ID;
      out_idx[d]    = 0;
      last_stcmd[d] = cyc;
      whr_pend[d]   = 1;
    end else if (cmd[d] == 8'h78 && addr[d].size() == 3) begin
      st_plane[d]   = int'(addr[d][1][0]);
      out_mode[d]   = M_STATUS;
      last_stcmd[d] = cyc;
      whr_pend[d]   = 1;
    end else if (cmd[d] == 8'hEE && addr[d].size() == 1) begin
      faddr[d] = b;
      start_busy(d, t_feat, K_FGET);
    end else if (cmd[d] == 8'hEF && addr[d].size() == 1) begin
      faddr[d]    = b;
      in_mode[d]  = I_FEAT;
      adl_pend[d] = 1;
    end else if (cmd[d] == 8'h80 && addr[d].size() == 5) begin
      col[d]      = {addr[d][1], addr[d][0]};
      row[d]      = {addr[d][4][3:0], addr[d][3], addr[d][2]};
      in_mode[d]  = I_PROG;
      adl_pend[d] = 1;
    end
  endfunction

  function void data_in(int d, bit [15:0] w);
    if (adl_pend[d]) begin
      if (cyc - last_addr[d] <= t_adl) begin
        err($sformatf(
            "die %0d: data-in %0d cycles after the address (tADL %0d)", d, cyc - last_addr[d], t_adl
            ));
      end
      adl_pend[d] = 0;
    end
    case (in_mode[d])
      I_PROG: begin
        if (col[d] + 1 < PAGE) begin
          preg[d][col[d]]   = w[7:0];
          preg[d][col[d]+1] = w[15:8];
        end
        col[d] += 2;
      end
      I_FEAT: begin
        fparam[d].push_back(w[7:0]);
        if (fparam[d].size() == 4) begin
          feat[d*256+faddr[d]] = {fparam[d][3], fparam[d][2], fparam[d][1], fparam[d][0]};
          feat_log.push_back(feat[d*256+faddr[d]]);
          feat_log_die.push_back(d);
          feat_log_addr.push_back(faddr[d]);
          in_mode[d] = I_NONE;
          start_busy(d, t_feat, K_FSET);
        end
      end
      default: err($sformatf("die %0d: unexpected data-in", d));
    endcase
  endfunction

  function void data_out(int d);
    bit [15:0] w;
    if (busy[d] != 0 && out_mode[d] != M_STATUS) begin
      err($sformatf("die %0d: data-out while busy", d));
    end
    if (ccs_pend[d]) begin
      if (cyc - last_e0[d] <= t_ccs) begin
        err($sformatf(
            "die %0d: data-out %0d cycles after E0h (tCCS %0d)", d, cyc - last_e0[d], t_ccs));
      end
      ccs_pend[d] = 0;
    end
    if (whr_pend[d]) begin
      if (cyc - last_stcmd[d] <= t_whr) begin
        err($sformatf(
            "die %0d: data-out %0d cycles after the command (tWHR %0d)",
            d,
            cyc - last_stcmd[d],
            t_whr
            ));
      end
      whr_pend[d] = 0;
    end
    case (out_mode[d])
      M_STATUS: w = {8'h00, status(d)};
      M_ID: begin
        w = {8'h00, id_byte(d, out_idx[d])};
        out_idx[d]++;
      end
      M_FEAT: begin
        w = {
          8'h00, 8'(feat.exists(d * 256 + faddr[d]) ? feat[d*256+faddr[d]] >> (8 * out_idx[d]) : 0)
        };
        out_idx[d]++;
      end
      default: begin
        if (col[d] + 1 >= PAGE) w = 16'hFFFF;
        else if (cmode[d]) w = {creg[d][col[d]+1], creg[d][col[d]]};
        else if (out_p1[d]) w = {preg1[d][col[d]+1], preg1[d][col[d]]};
        else w = {preg[d][col[d]+1], preg[d][col[d]]};
        col[d] += 2;
      end
    endcase
    dq.push_back(w);
    dq_t.push_back(cyc + latency);
    last_ren[d] = cyc;
  endfunction

  function void step();
    int sel;
    int nlow;
    int nstrobe;
    bit [D-1:0] rb;
    // data return after the PHY latency
    if (dq.size() != 0 && dq_t[0] <= cyc) begin
      vif.din       <= dq.pop_front();
      vif.din_valid <= 1'b1;
      void'(dq_t.pop_front());
    end else begin
      vif.din_valid <= 1'b0;
    end
    // array operations; a cache transfer once the array has its page
    for (int d = 0; d < D; d++) begin
      if (abusy[d] > 0) begin
        abusy[d]--;
        if (abusy[d] == 0) begin
          longint k;
          k = pkey(d, a_row[d]);
          for (int i = 0; i < PAGE; i++) preg[d][i] = pages.exists(k) ? pages[k][i] : 8'hFF;
          row[d] = a_row[d];
        end
      end
      if (busy[d] == B_WAIT_ARRAY && abusy[d] == 0) begin
        for (int i = 0; i < PAGE; i++) creg[d][i] = preg[d][i];
        cmode[d]    = 1;
        col[d]      = 0;
        out_mode[d] = M_DATA;
        out_ret[d]  = M_DATA;
        if (c_next[d] >= 0) begin
          a_row[d] = c_next[d];
          if (stuck_ops[d] > 0) begin
            stuck_ops[d]--;
            abusy[d] = -1;
          end else abusy[d] = t_r;
        end
        busy[d] = t_rcbsy;
      end else if (busy[d] > 0) begin
        busy[d]--;
        if (busy[d] == 0) complete(d);
      end
    end
    // bus cycle (decoded once the test has released the PHY reset)
    if (!active) begin
      vif.rb_n <= '1;
      return;
    end
    sel  = -1;
    nlow = 0;
    for (int d = 0; d < D; d++) begin
      if (vif.ce_n[d] === 1'b0) begin
        sel = d;
        nlow++;
      end
    end
    nstrobe = int'(vif.cle) + int'(vif.ale) + int'(vif.wen) + int'(vif.ren);
    if (nlow > 1) err("more than one CE low");
    if (nstrobe > 1) err("more than one strobe in a cycle");
    if (nstrobe != 0 && sel < 0) err("strobe without a CE low");
    if (sel >= 0 && nstrobe == 1) begin
      if (vif.cle) command(sel, vif.dout[7:0]);
      else if (vif.ale) address(sel, vif.dout[7:0]);
      else if (vif.wen) data_in(sel, vif.dout);
      else data_out(sel);
    end
    for (int d = 0; d < D; d++) rb[d] = (busy[d] == 0);
    vif.rb_n <= rb;
    cyc++;
  endfunction

  task run();
    vif.din_valid <= 1'b0;
    vif.din       <= 16'h0000;
    vif.rb_n      <= '1;
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

endclass
