// bnf_nand_die: behavioural model of one NAND die (one chip enable), driven by the PHY model.
//
// ONFI subset of the Interfaces and architecture pages: reset (FFh), read ID (90h),
// read status (70h) and read status enhanced (78h + row), get and set features (EEh, EFh;
// 4 bytes, the read offset at feat_read_offset), page read (00h-30h), cache read (31h
// sequential or 00h-addr-31h random, 3Fh last), multi-plane read (00h-32h, 00h-30h, then
// 06h-E0h or 05h-E0h column changes), page program (80h-10h) and multi-plane program
// (80h-11h, 80h-10h), block erase (60h-D0h), vendor suspend and resume (opc_suspend,
// opc_resume; status bit stat_susp_bit reads 1 while suspended; a suspend after the operation
// has finished leaves it finished; the knob susp_cross_at ends the operation inside the
// suspend window instead; suspends, resumes, reads while suspended and program or erase ends
// are recorded with their times). A page and a cache register per plane, a program buffer
// per plane, programmable array times in PHY cycles, ready/busy falling t_rb cycles after the
// busy-making cycle (within tWB), status bits FAIL (0), ARDY (5), RDY (6), WP# (7, always 1).
// Pages of PAGE_BYTES are stored sparsely (an associative array by row); erased pages read all
// 0xFF. Each array read applies the read-error pattern (bnf_nand_err) at the current offset.
// Faults: stuck busy (the next n array operations hold R/B low until a reset), program fail,
// erase fail (the next n), and per plane a program fail of given rows and an erase fail of
// given blocks (the FAIL bit of 78h for that plane only). Multi-plane erase (60h-D1h, 60h-D0h).
// Failed-die mode (bnf_nand_err::set_die_fail, read by the die through err): DF_UNCORR makes
// every read of the die noise (the error model's pattern), DF_STUCK holds ready/busy low on
// every array operation (page, multi-plane and cache reads, programs, erases) until a die
// reset, which the die still answers, so the controller's time-out retries end in TIMEOUT.
// Protocol violations are reported as errors (bnf_report).
class bnf_nand_die;

  typedef enum int {
    SQ_IDLE,       // waiting for a command
    SQ_ADDR,       // collecting address cycles of cmd
    SQ_CONFIRM,    // waiting for the confirm command of cmd
    SQ_PROG_DATA,  // program data-in, then 10h or 11h
    SQ_FEAT_DATA   // set-features parameter bytes
  } seq_e;

  typedef enum int {
    OM_NONE,
    OM_STATUS,
    OM_DATA,
    OM_ID,
    OM_FEAT
  } out_e;

  typedef enum int {
    BK_NONE,
    BK_READ,        // page or multi-plane read
    BK_CACHE_COPY,  // cache read: page register to cache register
    BK_PROG,
    BK_ERASE,
    BK_RESET,
    BK_FEAT_GET,
    BK_FEAT_SET,
    BK_DBSY         // first plane of a multi-plane command accepted
  } busy_e;

  typedef struct {
    int              row;
    int              offset;
    longint unsigned cycle;
    logic [31:0]     feat;    // the four read-offset feature bytes in force at the read
  } read_rec_t;

  typedef struct {
    logic [7:0]      addr;
    logic [31:0]     data;
    longint unsigned cycle;
  } feat_rec_t;

  // Identity
  int die;
  string name;
  bnf_nand_err err;
  bnf_cov cov;

  // Array times and vendor settings (PHY cycles)
  int unsigned t_r;
  int unsigned t_prog;
  int unsigned t_bers;
  int unsigned t_feat;
  int unsigned t_rst;
  int unsigned t_dbsy;
  int unsigned t_cbsy;
  int unsigned t_susp;  // suspend latency
  int unsigned t_resume;  // added to the remaining time at resume
  int unsigned t_rb;  // busy-making cycle to R/B low
  logic [7:0] opc_suspend;
  logic [7:0] opc_resume;
  logic [7:0] feat_read_offset;
  int stat_susp_bit;

  // Fault injection
  int stuck_busy_n;
  int prog_fail_n;
  int erase_fail_n;
  // Per-plane faults: the program of a row in prog_fail_row (or the erase of a block in
  // erase_fail_block) fails on its plane only, once; 78h with that plane's row shows the FAIL
  // bit, 70h shows the FAIL bit of either plane.
  bit prog_fail_row[int];
  bit erase_fail_block[int];
  // The next n cache commands (31h, 3Fh) copy the page to the cache register, then hold R/B
  // low until a reset (a ready/busy time-out during a cache read, the next page already in the
  // cache register).
  int cache_stuck_n;

  // Storage
  byte unsigned pages[int][];  // row -> page, programmed since the last erase
  logic [31:0] features[int];

  // Plane registers
  byte unsigned page_reg[2][];
  byte unsigned cache_reg[2][];
  byte unsigned prog_reg[2][];
  int page_row[2];
  int page_col[2];
  int page_offset[2];  // read offset of the page register's array read
  bit region_done[2][int];  // codeword regions with their errors applied
  bit cache_out[2];
  bit mp_read_pend[2];
  int mp_read_row[2];
  int mp_read_col[2];
  bit mp_prog_pend[2];
  int mp_prog_row[2];
  bit mp_erase_pend[2];
  int mp_erase_row[2];
  bit fail_plane[2];  // FAIL bit of each plane's last program or erase
  int stat_plane;  // plane addressed by the last 78h, -1 after 70h
  int unsigned n_mp_prog;
  int unsigned n_mp_erase;
  int unsigned n_mp_read;
  int unsigned n_plane_fail;
  // Cache reads: chain open since a 31h (no 3Fh, page read, program, erase or reset since)
  bit chain_open;
  bit cache_stick;
  bit stuck_in_cache;  // held busy by cache_stuck_n
  int unsigned n_cache_first;  // 31h or 00h-address-31h after a page read (chain opened)
  int unsigned n_cache_next;  // 31h with the chain open
  int unsigned n_cache_rand;  // 00h-address-31h with the chain open
  int unsigned n_cache_last;  // 3Fh
  int unsigned n_cache_stuck;
  int unsigned n_fail_stuck;  // array operations held busy by the failed-die mode DF_STUCK
  int unsigned n_cache_reset;  // die resets with a chain open
  int plane_rd_row[$];  // every page read (30h), per plane read: its row
  bit plane_rd_mp[$];  // and whether it was part of a multi-plane read

  // Command decoder
  seq_e seq;
  logic [7:0] cmd;
  int addr_need;
  int addr_cnt;
  logic [7:0] ab[5];
  int prog_plane;
  int prog_row;
  int feat_cnt;
  logic [7:0] feat_addr;
  logic [31:0] feat_in;

  // Output
  out_e out_mode;
  out_e out_mode_prev;  // the output mode before a status command, restored by 00h
  int out_plane;
  int col;
  logic [31:0] out_bytes;
  int out_idx;

  // Internal operation
  busy_e busy_kind;
  int unsigned busy_left;
  bit stuck;
  int busy_row[2];
  bit busy_plane[2];
  int busy_col;
  int busy_plane_out;
  bit cache_next;  // BK_CACHE_COPY starts a background read of cache_row
  int cache_row;
  int cache_col;
  int unsigned bg_left;  // cache read: array read running behind the cache register
  int bg_row;
  int bg_plane;
  int bg_col;
  bit fail_bit;
  bit failc_bit;
  bit rb_pin;
  int unsigned rb_hold;
  // Suspend
  bit susp_req;
  int unsigned susp_wait;
  bit suspended;
  busy_e susp_kind;
  int unsigned susp_left;
  int susp_row[2];  // rows and planes of the suspended operation (reads reuse busy_row)
  bit susp_plane[2];
  int op_susp_count;
  // Suspend records and knobs (the suspend tests and the coverage): times are simulation
  // times; susp_cross_at >= 0 makes a suspended program or erase end that many PHY cycles
  // after the suspend command instead of suspending (the suspend crosses its completion).
  int susp_cross_at;
  int susp_reads_cfg;  // SUSP_LIMIT as programmed: reads and time (units of 64 core cycles)
  int susp_time_cfg;
  realtime susp_cmd_t[$];  // every suspend command
  int susp_cmd_kind[$];  // DS_PROGRAM, DS_ERASE, or DS_IDLE (nothing to suspend)
  realtime susp_held_t[$];  // the die reached the suspended state
  realtime resume_t[$];
  realtime pe_end_t[$];  // every program or erase that ended (success or fail)
  int pe_end_kind[$];
  int unsigned n_susp_reads;  // array reads while suspended
  int unsigned n_susp_feat;  // set features while suspended
  int unsigned n_susp_reset;  // die resets that ended a suspended program or erase
  int unsigned n_cross_forced;
  int susp_rd_offset[$];  // read offset of each array read while suspended
  int susp_rd_row[$];
  int cur_susp_reads;
  longint unsigned cur_susp_cycle;
  realtime read_cmd_t[$];  // every array read command (30h), with its row
  int read_cmd_row[$];
  // Every array operation started, one record per plane it covers, in start order: a page or
  // multi-plane read (30h, DS_READ), a cache read's read-ahead (31h, DS_CACHE, the row it reads
  // ahead), a program (10h, DS_PROGRAM), an erase (D0h, DS_ERASE); with the row and the time.
  realtime op_start_t[$];
  int op_start_kind[$];
  int op_start_row[$];

  // Log and statistics
  longint unsigned cycle;
  read_rec_t read_log[$];
  feat_rec_t feat_log[$];  // every set features, when it took effect
  int unsigned n_reads;
  int unsigned n_progs;
  int unsigned n_erases;
  int unsigned n_resets;
  int unsigned n_suspends;
  int unsigned n_resumes;
  int unsigned n_susp_late;
  int unsigned n_cache;
  int unsigned n_mp;
  int prog_first_row[$];  // row of every first-plane program confirm (11h)
  int prog_reset_row[$];  // row of every program whose data-in a reset (FFh) ended, unconfirmed
  int unsigned n_errors;
  int last_state;
  // Bus cycles addressed to this die (command, address, data-in and data-out cycles)
  int unsigned n_bus;

  function new(int die, bnf_nand_err err, bnf_cov cov);
    this.die = die;
    this.err = err;
    this.cov = cov;
    name = $sformatf("die%0d", die);
    t_r = 500;
    t_prog = 2000;
    t_bers = 3000;
    t_feat = 40;
    t_rst = 60;
    t_dbsy = 12;
    t_cbsy = 30;
    t_susp = 100;
    t_resume = 10;
    t_rb = 8;
    opc_suspend = 8'h84;
    opc_resume = 8'hD2;
    feat_read_offset = 8'h89;
    stat_susp_bit = 2;
    susp_cross_at = -1;
    susp_reads_cfg = 8;
    susp_time_cfg = 1024;
    stuck_busy_n = 0;
    cache_stuck_n = 0;
    prog_fail_n = 0;
    erase_fail_n = 0;
    power_on();
  endfunction

  // Power-on state: ready, nothing selected, the read offset at its default.
  function void power_on();
    features.delete();
    for (int p = 0; p < 2; p++) begin
      page_reg[p]  = new[PAGE_BYTES];
      cache_reg[p] = new[PAGE_BYTES];
      foreach (page_reg[p][i]) page_reg[p][i] = 8'hFF;
      foreach (cache_reg[p][i]) cache_reg[p][i] = 8'hFF;
      page_row[p]  = -1;
      page_col[p]  = 0;
      cache_out[p] = 1'b0;
    end
    clear_sequence();
    out_mode = OM_NONE;
    out_mode_prev = OM_NONE;
    busy_kind = BK_NONE;
    busy_left = 0;
    stuck = 1'b0;
    bg_left = 0;
    fail_bit = 1'b0;
    failc_bit = 1'b0;
    fail_plane[0] = 1'b0;
    fail_plane[1] = 1'b0;
    stat_plane = -1;
    rb_pin = 1'b1;
    rb_hold = 0;
    susp_req = 1'b0;
    suspended = 1'b0;
    op_susp_count = 0;
    chain_open = 1'b0;
    cache_stick = 1'b0;
    last_state = -1;
  endfunction

  function void clear_sequence();
    seq = SQ_IDLE;
    addr_cnt = 0;
    addr_need = 0;
    for (int p = 0; p < 2; p++) begin
      mp_read_pend[p]  = 1'b0;
      mp_prog_pend[p]  = 1'b0;
      mp_erase_pend[p] = 1'b0;
    end
  endfunction

  // A status command (70h, 78h) closes the open sequence but keeps the first plane of a
  // multi-plane command: the tDBSY busy wait may poll with 78h.
  function void clear_for_status();
    seq = SQ_IDLE;
    addr_cnt = 0;
    addr_need = 0;
  endfunction

  function void fail(string msg);
    n_errors++;
    bnf_report::error(name, msg);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Helpers
  // ------------------------------------------------------------------------------------------
  function void note_op_start(bnf_die_state_e kind, int row);
    op_start_t.push_back($realtime);
    op_start_kind.push_back(int'(kind));
    op_start_row.push_back(row);
  endfunction

  // Index of the first array operation of kind (DS_READ also matches DS_CACHE) on row started
  // at or after t0; -1 when none.
  function int op_start_idx(bnf_die_state_e kind, int row, realtime t0 = 0);
    foreach (op_start_t[i]) begin
      bit k;
      k = (op_start_kind[i] == int'(kind)) ||
          (kind == DS_READ && op_start_kind[i] == int'(DS_CACHE));
      if (k && op_start_row[i] == row && op_start_t[i] >= t0) return i;
    end
    return -1;
  endfunction

  function int plane_of(int row);
    return (NUM_PLANES > 1) ? ((row >> 8) & 1) : 0;
  endfunction

  function int addr_row();
    // row cycles after two column cycles (00h, 80h, 06h) or alone (60h, 78h)
    if (addr_need == 5) return int'({ab[4][3:0], ab[3], ab[2]});
    return int'({ab[2][3:0], ab[1], ab[0]});
  endfunction

  function int addr_col();
    return int'({ab[1], ab[0]});
  endfunction

  function bit rdy();
    return busy_left == 0 && !stuck;
  endfunction

  function bit ardy();
    return rdy() && bg_left == 0;
  endfunction

  function logic [7:0] status();
    logic [7:0] s;
    s = 8'h00;
    s[7] = 1'b1;
    s[6] = rdy();
    s[5] = ardy();
    s[1] = failc_bit;
    // 78h shows the addressed plane's FAIL bit, 70h either plane's
    s[0] = fail_bit || ((stat_plane >= 0) ? fail_plane[stat_plane] : (fail_plane[0] ||
                                                                      fail_plane[1]));
    if (suspended) s[stat_susp_bit] = 1'b1;
    return s;
  endfunction

  function int read_offset();
    logic [7:0] p1;
    p1 = features.exists(int'(feat_read_offset)) ? features[int'(feat_read_offset)][7:0] : 8'h00;
    return int'($signed(p1));
  endfunction

  function bnf_die_state_e state();
    if (stuck) return DS_STUCK;
    if (busy_left != 0) begin
      if (susp_req) return DS_SUSPENDING;
      case (busy_kind)
        BK_READ: return DS_READ;
        BK_CACHE_COPY: return DS_CACHE;
        BK_PROG: return DS_PROGRAM;
        BK_ERASE: return DS_ERASE;
        BK_RESET: return DS_RESET;
        BK_FEAT_GET, BK_FEAT_SET: return DS_FEATURE;
        BK_DBSY: return DS_PLANE_WAIT;
        default: return DS_IDLE;
      endcase
    end
    if (bg_left != 0) return DS_CACHE;
    if (suspended) return DS_SUSPENDED;
    return DS_IDLE;
  endfunction

  function void start_busy(busy_e kind, int unsigned t);
    busy_kind = kind;
    busy_left = (t == 0) ? 1 : t;
    if (rb_pin) rb_hold = t_rb;
  endfunction

  // An array operation (read, program, erase) may be held stuck by the fault injection.
  function void maybe_stick();
    if (err != null && err.die_fail_of(die) == DF_STUCK) begin
      stuck = 1'b1;
      n_fail_stuck++;
      bnf_report::info(2, name, "array operation stuck busy (failed die)");
    end else if (stuck_busy_n > 0) begin
      stuck_busy_n--;
      stuck = 1'b1;
      bnf_report::info(2, name, "array operation stuck busy (fault injection)");
    end
  endfunction

  // Array read of row into the plane's page register. The read errors at the current offset
  // are applied per codeword region (err.region_bytes) when the region is first output, so a
  // read of two codewords does not pay for the whole page.
  function void array_read(int row, int plane, int c);
    if (pages.exists(row)) page_reg[plane] = pages[row];
    else begin
      page_reg[plane] = new[PAGE_BYTES];
      foreach (page_reg[plane][i]) page_reg[plane][i] = 8'hFF;
    end
    page_offset[plane] = read_offset();
    region_done[plane].delete();
    page_row[plane] = row;
    page_col[plane] = c;
    begin
      read_rec_t r;
      r.row = row;
      r.offset = page_offset[plane];
      r.cycle = cycle;
      r.feat = features.exists(int'(feat_read_offset)) ? features[int'(feat_read_offset)] : 32'h0;
      read_log.push_back(r);
    end
    n_reads++;
  endfunction

  // Applies the read errors to the region of page register byte b (once per array read).
  function void apply_errors(int plane, int b);
    int r;
    int lo;
    int n;
    int pos[$];
    byte unsigned stored[];
    if (err == null) return;
    if (err.mode == ERR_ZERO && !err.xor_pat.exists(
            (longint'(die) << 20) | page_row[plane]
        ) && err.die_fail_of(
            die
        ) == DF_NONE)
      return;
    r = b / err.region_bytes;
    if (region_done[plane].exists(r)) return;
    region_done[plane][r] = 1'b1;
    lo = r * err.region_bytes;
    n = (lo + err.region_bytes > PAGE_BYTES) ? PAGE_BYTES - lo : err.region_bytes;
    stored = new[n];
    foreach (stored[i]) stored[i] = page_reg[plane][lo+i];
    // An erased page reads as it is; a programmed one through what its cells hold.
    if (pages.exists(page_row[plane])) begin
      err.cells(die, page_row[plane], lo, stored);
      foreach (stored[i]) page_reg[plane][lo+i] = stored[i];
    end
    err.flips(die, page_row[plane], page_offset[plane], lo, n, stored, pos);
    foreach (pos[i]) page_reg[plane][pos[i]>>3] ^= byte'(1 << (pos[i] & 7));
  endfunction

  // ------------------------------------------------------------------------------------------
  // Bus events from the PHY model (this die's CE is low)
  // ------------------------------------------------------------------------------------------
  // Status output (70h, 78h), remembering the output mode that 00h returns to.
  function void enter_status();
    if (out_mode != OM_STATUS) out_mode_prev = out_mode;
    out_mode = OM_STATUS;
  endfunction

  // The kind of an operation's first command byte (bnf_cov CK_*), -1 for the other bytes.
  function int cmd_kind(logic [7:0] b);
    if (b == opc_suspend) return bnf_cov::CK_SUSPEND;
    if (b == opc_resume) return bnf_cov::CK_RESUME;
    case (b)
      8'h00: return bnf_cov::CK_READ;
      8'h80: return bnf_cov::CK_PROG;
      8'h60: return bnf_cov::CK_ERASE;
      8'h70, 8'h78: return bnf_cov::CK_STATUS;
      8'hFF: return bnf_cov::CK_RESET;
      8'h90, 8'hEE, 8'hEF: return bnf_cov::CK_OTHER;
      default: return -1;
    endcase
  endfunction

  // The die's state for cg_cmd_die (bnf_cov CD_*).
  function int cmd_die_state();
    if (suspended) return bnf_cov::CD_SUSPENDED;
    if (chain_open) return bnf_cov::CD_CHAIN;
    if (busy_kind != BK_NONE) return bnf_cov::CD_BUSY;
    return bnf_cov::CD_IDLE;
  endfunction

  function void cmd_in(logic [7:0] b);
    n_bus++;
    if (cov != null) cov.cg_phy.sample(int'(b));
    // A 00h inside an open sequence (the second 00h of a multi-plane read, 00h-address-31h of
    // a cache read) or after a status read (back to data output) starts no operation of its own
    // and is sampled all the same: the die state is what the controller sent it into.
    if (cov != null && cmd_kind(b) >= 0) cov.cg_cmd_die.sample(cmd_kind(b), cmd_die_state());
    // Commands accepted in any state
    if (b == NAND_RESET) begin
      do_reset();
      return;
    end
    if (b == NAND_STATUS) begin
      if (!seq_closable()) fail($sformatf("70h inside an open %02hh sequence", cmd));
      clear_for_status();
      stat_plane = -1;
      enter_status();
      return;
    end
    // Read status enhanced is the poll command of a busy wait: accepted while busy, its row
    // address cycles too (addr_in).
    if (b == NAND_STATUS_ENH) begin
      if (!seq_closable()) fail($sformatf("78h inside an open %02hh sequence", cmd));
      clear_for_status();
      cmd = b;
      addr_cnt = 0;
      seq = SQ_ADDR;
      addr_need = 3;
      return;
    end
    if (b == opc_suspend) begin
      do_suspend();
      return;
    end
    if (!rdy()) begin
      fail($sformatf("command %02hh while busy (status %02h)", b, status()));
      return;
    end
    case (seq)
      SQ_CONFIRM: begin
        confirm(b);
        return;
      end
      SQ_PROG_DATA: begin
        if (b == NAND_PROG1 || b == NAND_MP_PROG) begin
          prog_confirm(b);
        end else begin
          fail($sformatf("command %02hh after program data (10h or 11h expected)", b));
          clear_sequence();
        end
        return;
      end
      SQ_ADDR: begin
        // 00h without address cycles only returns to data output (poll mode); anything else
        // left open is a violation.
        if (!(cmd == NAND_READ0 && addr_cnt == 0))
          fail($sformatf(
               "command %02hh after %0d of %0d address cycles of %02hh", b, addr_cnt, addr_need, cmd
               ));
        seq = SQ_IDLE;
      end
      SQ_FEAT_DATA: begin
        fail($sformatf("command %02hh after %0d of 4 set-features bytes", b, feat_cnt));
        seq = SQ_IDLE;
      end
      default: ;
    endcase
    cmd = b;
    addr_cnt = 0;
    case (b)
      NAND_READ0: begin
        seq = SQ_ADDR;
        addr_need = 5;
      end
      NAND_RAND_OUT0: begin
        seq = SQ_ADDR;
        addr_need = 2;
      end
      NAND_RAND_OUT_EN: begin
        seq = SQ_ADDR;
        addr_need = 5;
      end
      NAND_PROG0: begin
        if (suspended) fail("program while a program or erase is suspended");
        if (!ardy()) fail("program while a cache read is running");
        seq = SQ_ADDR;
        addr_need = 5;
      end
      NAND_ERASE0: begin
        if (suspended) fail("erase while a program or erase is suspended");
        if (!ardy()) fail("erase while a cache read is running");
        seq = SQ_ADDR;
        addr_need = 3;
      end
      NAND_READ_ID, NAND_GET_FEAT, NAND_SET_FEAT: begin
        seq = SQ_ADDR;
        addr_need = 1;
      end
      NAND_STATUS_ENH: begin
        seq = SQ_ADDR;
        addr_need = 3;
      end
      NAND_CACHE_SEQ, NAND_CACHE_END: begin
        cache_cmd(b, 1'b0, 0, 0);
      end
      default: begin
        if (b == opc_resume) do_resume();
        else fail($sformatf("unknown command %02hh", b));
      end
    endcase
  endfunction

  function bit seq_closable();
    return seq == SQ_IDLE || (seq == SQ_ADDR && cmd == NAND_READ0 && addr_cnt == 0);
  endfunction

  function void addr_in(logic [7:0] a);
    n_bus++;
    if (seq != SQ_ADDR || addr_cnt >= addr_need) begin
      fail($sformatf("address cycle %02h without a command expecting it (command %02hh)", a, cmd));
      return;
    end
    ab[addr_cnt] = a;
    addr_cnt++;
    if (addr_cnt < addr_need) return;
    case (cmd)
      NAND_READ0, NAND_RAND_OUT0, NAND_RAND_OUT_EN, NAND_ERASE0: seq = SQ_CONFIRM;
      NAND_PROG0: begin
        prog_row = addr_row();
        prog_plane = plane_of(prog_row);
        col = addr_col();
        prog_reg[prog_plane] = new[PAGE_BYTES];
        foreach (prog_reg[prog_plane][i]) prog_reg[prog_plane][i] = 8'hFF;
        seq = SQ_PROG_DATA;
      end
      NAND_READ_ID: begin
        case (a)
          8'h00:   out_bytes = {die[7:0], 8'h91, 8'hD3, 8'h5A};
          8'h20:   out_bytes = {8'h49, 8'h46, 8'h4E, 8'h4F};  // "ONFI"
          default: out_bytes = 32'h0;
        endcase
        out_idx = 0;
        out_mode = OM_ID;
        seq = SQ_IDLE;
      end
      NAND_STATUS_ENH: begin
        stat_plane = plane_of(addr_row());
        enter_status();
        seq = SQ_IDLE;
      end
      NAND_GET_FEAT: begin
        feat_addr = a;
        out_mode = OM_NONE;
        seq = SQ_IDLE;
        start_busy(BK_FEAT_GET, t_feat);
      end
      NAND_SET_FEAT: begin
        feat_addr = a;
        feat_cnt = 0;
        feat_in = 32'h0;
        out_mode = OM_NONE;
        seq = SQ_FEAT_DATA;
      end
      default: fail($sformatf("address cycles for command %02hh", cmd));
    endcase
  endfunction

  function void confirm(logic [7:0] b);
    int row;
    int p;
    int c;
    row = addr_row();
    p   = plane_of(row);
    c   = addr_col();
    seq = SQ_IDLE;
    case (cmd)
      NAND_READ0: begin
        if (b == NAND_READ1) begin
          chain_open = 1'b0;
          fail_bit = 1'b0;
          busy_row[p] = row;
          for (int q = 0; q < 2; q++) busy_plane[q] = (q == p) || mp_read_pend[q];
          for (int q = 0; q < 2; q++) begin
            if (mp_read_pend[q] && q == p) fail("multi-plane read addresses one plane twice");
            if (mp_read_pend[q] && (mp_read_row[q] & 8'hFF) != (row & 8'hFF))
              fail("multi-plane read of different pages");
            if (mp_read_pend[q] && q != p) busy_row[q] = mp_read_row[q];
          end
          for (int q = 0; q < 2; q++) begin
            if (busy_plane[q]) begin
              plane_rd_row.push_back(busy_row[q]);
              plane_rd_mp.push_back(mp_read_pend[0] || mp_read_pend[1]);
              note_op_start(DS_READ, busy_row[q]);
            end
          end
          if (mp_read_pend[0] || mp_read_pend[1]) begin
            n_mp++;
            n_mp_read++;
            if (cov != null) cov.cg_mp.sample(MK_READ, 0);
          end
          busy_col = c;
          busy_plane_out = p;
          for (int q = 0; q < 2; q++) mp_read_pend[q] = 1'b0;
          out_mode = OM_DATA;
          start_busy(BK_READ, t_r);
          maybe_stick();
          if (suspended) susp_note_read(row);
          read_cmd_t.push_back($realtime);
          read_cmd_row.push_back(row);
        end else if (b == NAND_MP_READ) begin
          mp_read_pend[p] = 1'b1;
          mp_read_row[p]  = row;
          mp_read_col[p]  = c;
          start_busy(BK_DBSY, t_dbsy);
        end else if (b == NAND_CACHE_SEQ) begin
          cache_cmd(b, 1'b1, row, c);
        end else begin
          fail($sformatf("command %02hh after 00h and address (30h, 31h or 32h expected)", b));
        end
      end
      NAND_RAND_OUT0: begin
        if (b != NAND_RAND_OUT1) fail($sformatf("command %02hh after 05h (E0h expected)", b));
        col = int'({ab[1], ab[0]});
        out_mode = OM_DATA;
      end
      NAND_RAND_OUT_EN: begin
        if (b != NAND_RAND_OUT1) fail($sformatf("command %02hh after 06h (E0h expected)", b));
        out_plane = p;
        col = c;
        out_mode = OM_DATA;
        if (page_row[p] != row)
          fail($sformatf("06h selects row %05h, plane %0d holds row %05h", row, p, page_row[p]));
      end
      NAND_ERASE0: begin
        if (b == NAND_MP_ERASE) begin
          if (NUM_PLANES < 2) fail("multi-plane erase on a one-plane die");
          mp_erase_pend[p] = 1'b1;
          mp_erase_row[p]  = row;
          start_busy(BK_DBSY, t_dbsy);
        end else if (b != NAND_ERASE1) begin
          fail($sformatf("command %02hh after 60h and address (D0h or D1h expected)", b));
        end else begin
          fail_bit   = 1'b0;
          chain_open = 1'b0;
          for (int q = 0; q < 2; q++) fail_plane[q] = 1'b0;
          if (mp_erase_pend[p]) fail("multi-plane erase addresses one plane twice");
          busy_row[p] = row;
          for (int q = 0; q < 2; q++) begin
            busy_plane[q] = (q == p) || mp_erase_pend[q];
            if (q != p && mp_erase_pend[q]) busy_row[q] = mp_erase_row[q];
          end
          if (mp_erase_pend[1-p]) n_mp_erase++;
          for (int q = 0; q < 2; q++) if (busy_plane[q]) note_op_start(DS_ERASE, busy_row[q]);
          for (int q = 0; q < 2; q++) mp_erase_pend[q] = 1'b0;
          start_busy(BK_ERASE, t_bers);
          maybe_stick();
          op_susp_count = 0;
          n_erases++;
        end
      end
      default: fail($sformatf("confirm %02hh for command %02hh", b, cmd));
    endcase
  endfunction

  function void prog_confirm(logic [7:0] b);
    seq = SQ_IDLE;
    mp_prog_pend[prog_plane] = 1'b1;
    mp_prog_row[prog_plane] = prog_row;
    if (b == NAND_MP_PROG) begin
      prog_first_row.push_back(prog_row);
      if (NUM_PLANES < 2) fail("multi-plane program on a one-plane die");
      start_busy(BK_DBSY, t_dbsy);
      return;
    end
    if (mp_prog_pend[0] && mp_prog_pend[1]) begin
      n_mp++;
      n_mp_prog++;
      if ((mp_prog_row[0] & 8'hFF) != (mp_prog_row[1] & 8'hFF))
        fail("multi-plane program of different pages");
    end
    for (int q = 0; q < 2; q++) begin
      busy_plane[q] = mp_prog_pend[q];
      busy_row[q] = mp_prog_row[q];
      mp_prog_pend[q] = 1'b0;
      if (busy_plane[q]) note_op_start(DS_PROGRAM, busy_row[q]);
    end
    fail_bit   = 1'b0;
    chain_open = 1'b0;
    for (int q = 0; q < 2; q++) fail_plane[q] = 1'b0;
    out_mode = OM_NONE;
    start_busy(BK_PROG, t_prog);
    maybe_stick();
    op_susp_count = 0;
    n_progs++;
  endfunction

  // 31h (next page: sequential, or the addressed one in the random form) and 3Fh (last).
  function void cache_cmd(logic [7:0] b, bit random, int row, int c);
    int p;
    p = out_plane;
    if (page_row[p] < 0) begin
      fail($sformatf("cache read %02hh without a preceding page read", b));
      return;
    end
    n_cache++;
    // A 31h with the chain closed opens it (first), in either form: 31h alone reads ahead the
    // next page, 00h-address-31h (read cache random) the addressed one.
    if (b == NAND_CACHE_END) begin
      if (!chain_open) fail("3Fh without an open cache read");
      n_cache_last++;
      if (cov != null) cov.cg_cache.sample(CF_LAST);
    end else if (!chain_open) begin
      n_cache_first++;
      if (cov != null) cov.cg_cache.sample(CF_FIRST);
    end else if (random) begin
      n_cache_rand++;
      if (cov != null) cov.cg_cache.sample(CF_RANDOM);
    end else begin
      n_cache_next++;
      if (cov != null) cov.cg_cache.sample(CF_NEXT);
    end
    chain_open = (b == NAND_CACHE_SEQ);
    if (cache_stuck_n > 0) begin
      cache_stuck_n--;
      cache_stick = 1'b1;
    end
    cache_next = (b == NAND_CACHE_SEQ);
    // 31h alone reads the page after the one last addressed: the page in the data register, or
    // the one a read-ahead still reads into it (a 31h after a random form, or after a 31h whose
    // array read has not ended).
    cache_row  = random ? row : ((bg_left != 0) ? bg_row : page_row[p]) + 1;
    cache_col  = random ? c : 0;
    if (cache_next && plane_of(cache_row) != p) fail("cache read continues on the other plane");
    if (cache_next) note_op_start(DS_CACHE, cache_row);
    out_mode = OM_DATA;
    // The copy waits for a background array read still running.
    start_busy(BK_CACHE_COPY, bg_left + t_cbsy);
    maybe_stick_cache();
  endfunction

  // A failed die (DF_STUCK) holds a cache command busy too, before the copy.
  function void maybe_stick_cache();
    if (err == null || err.die_fail_of(die) != DF_STUCK) return;
    stuck = 1'b1;
    n_fail_stuck++;
    bnf_report::info(2, name, "cache command stuck busy (failed die)");
  endfunction

  function void din_in(logic [15:0] w);
    n_bus++;
    case (seq)
      SQ_PROG_DATA: begin
        if (col + 1 >= PAGE_BYTES) begin
          fail($sformatf("program data beyond the page (column %0d)", col));
          return;
        end
        prog_reg[prog_plane][col]   = w[7:0];
        prog_reg[prog_plane][col+1] = w[15:8];
        col += 2;
      end
      SQ_FEAT_DATA: begin
        feat_in[8*feat_cnt+:8] = w[7:0];
        feat_cnt++;
        if (feat_cnt == 4) begin
          seq = SQ_IDLE;
          if (suspended) n_susp_feat++;
          start_busy(BK_FEAT_SET, t_feat);
        end
      end
      default: fail($sformatf("data-in cycle %04h outside a program or set features", w));
    endcase
  endfunction

  function logic [15:0] dout_out();
    n_bus++;
    if (seq == SQ_ADDR && cmd == NAND_READ0 && addr_cnt == 0) begin
      // 00h then data: back from status output to the output mode in force before the status
      // command (page data, or the feature bytes of a get features that was polled)
      seq = SQ_IDLE;
      out_mode = (out_mode_prev == OM_NONE || out_mode_prev == OM_STATUS) ? OM_DATA : out_mode_prev;
    end
    case (out_mode)
      OM_STATUS: return {8'h00, status()};
      OM_ID, OM_FEAT: begin
        logic [7:0] v;
        v = (out_idx < 4) ? out_bytes[8*out_idx+:8] : 8'h00;
        out_idx++;
        return {8'h00, v};
      end
      OM_DATA: begin
        logic [15:0] w;
        if (!rdy()) begin
          fail("data output while busy");
          return 16'hDEAD;
        end
        if (col + 1 >= PAGE_BYTES) begin
          fail($sformatf("data output beyond the page (column %0d)", col));
          return 16'hFFFF;
        end
        if (cache_out[out_plane]) begin
          w = {cache_reg[out_plane][col+1], cache_reg[out_plane][col]};
        end else begin
          apply_errors(out_plane, col);
          apply_errors(out_plane, col + 1);
          w = {page_reg[out_plane][col+1], page_reg[out_plane][col]};
        end
        col += 2;
        return w;
      end
      default: begin
        fail("data output with nothing selected");
        return 16'h0000;
      end
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // Reset, suspend, resume
  // ------------------------------------------------------------------------------------------
  function void do_reset();
    n_resets++;
    if (seq == SQ_PROG_DATA) prog_reset_row.push_back(prog_row);
    if (chain_open || stuck_in_cache) begin
      n_cache_reset++;
      if (cov != null) cov.cg_cache_to.sample(cache_out[out_plane], bg_left != 0);
    end
    chain_open     = 1'b0;
    cache_stick    = 1'b0;
    stuck_in_cache = 1'b0;
    if (suspended || susp_req) susp_note_reset();
    clear_sequence();
    out_mode = OM_NONE;
    bg_left = 0;
    stuck = 1'b0;
    susp_req = 1'b0;
    suspended = 1'b0;
    fail_bit = 1'b0;
    failc_bit = 1'b0;
    for (int p = 0; p < 2; p++) begin
      cache_out[p]  = 1'b0;
      fail_plane[p] = 1'b0;
    end
    if (features.exists(int'(feat_read_offset))) features.delete(int'(feat_read_offset));
    start_busy(BK_RESET, t_rst);
  endfunction

  function void do_suspend();
    if (!seq_closable()) fail("suspend inside an open command sequence");
    susp_note_cmd();
    if (busy_left != 0 && !stuck && (busy_kind == BK_PROG || busy_kind == BK_ERASE)) begin
      op_susp_count++;
      if (op_susp_count > 1) fail("program or erase suspended a second time");
      if (susp_cross_at >= 0) begin
        // Knob: the operation ends inside the suspend window instead of suspending.
        if (busy_left > susp_cross_at + 1) busy_left = susp_cross_at + 1;
        n_cross_forced++;
      end else if (!susp_req) begin
        susp_req  = 1'b1;
        susp_wait = (t_susp == 0) ? 1 : t_susp;
      end
      n_suspends++;
    end else begin
      // Nothing to suspend (the operation has finished): the die stays as it is.
      if (suspended) fail("suspend while already suspended");
      n_susp_late++;
    end
  endfunction

  function void do_resume();
    if (!suspended) begin
      fail("resume without a suspended program or erase");
      return;
    end
    suspended = 1'b0;
    n_resumes++;
    susp_note_resume();
    for (int q = 0; q < 2; q++) begin
      busy_row[q]   = susp_row[q];
      busy_plane[q] = susp_plane[q];
    end
    start_busy(susp_kind, susp_left + t_resume);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Operation ends
  // ------------------------------------------------------------------------------------------
  function void finish_busy();
    busy_e k;
    k = busy_kind;
    busy_kind = BK_NONE;
    if (susp_req && cov != null) cov.cg_susp.sample(susp_kind_of(k), SE_CROSS);
    susp_req = 1'b0;
    if (k == BK_PROG || k == BK_ERASE) begin
      pe_end_t.push_back($realtime);
      pe_end_kind.push_back((k == BK_PROG) ? DS_PROGRAM : DS_ERASE);
    end
    case (k)
      BK_READ: begin
        for (int q = 0; q < 2; q++) begin
          if (busy_plane[q]) begin
            array_read(busy_row[q], q, (q == busy_plane_out) ? busy_col : mp_read_col[q]);
            cache_out[q] = 1'b0;
          end
        end
        out_plane = busy_plane_out;
        col = busy_col;
      end
      BK_CACHE_COPY: begin
        int p;
        p = out_plane;
        for (int b = 0; b < PAGE_BYTES; b += (err != null) ? err.region_bytes : PAGE_BYTES)
        apply_errors(p, b);
        cache_reg[p] = page_reg[p];
        cache_out[p] = 1'b1;
        col = page_col[p];
        if (cache_next) begin
          bg_row   = cache_row;
          bg_plane = plane_of(cache_row);
          bg_col   = cache_col;
          bg_left  = t_r;
        end
        if (cache_stick) begin
          cache_stick = 1'b0;
          stuck = 1'b1;
          stuck_in_cache = 1'b1;
          n_cache_stuck++;
          bnf_report::info(2, name, "cache read stuck busy (fault injection)");
        end
      end
      BK_PROG: begin
        for (int q = 0; q < 2; q++) begin
          if (busy_plane[q]) begin
            if (prog_fail_n > 0) begin
              prog_fail_n--;
              fail_bit = 1'b1;
            end else if (prog_fail_row.exists(busy_row[q])) begin
              prog_fail_row.delete(busy_row[q]);
              fail_plane[q] = 1'b1;
              n_plane_fail++;
            end else begin
              if (pages.exists(busy_row[q]))
                fail($sformatf("program of row %05h, which is not erased", busy_row[q]));
              pages[busy_row[q]] = prog_reg[q];
            end
          end
        end
      end
      BK_ERASE: begin
        if (erase_fail_n > 0) begin
          erase_fail_n--;
          fail_bit = 1'b1;
        end else begin
          for (int q = 0; q < 2; q++) begin
            if (busy_plane[q]) begin
              int blk;
              blk = busy_row[q] >> 8;
              if (erase_fail_block.exists(blk)) begin
                erase_fail_block.delete(blk);
                fail_plane[q] = 1'b1;
                n_plane_fail++;
              end else begin
                int rows[$];
                foreach (pages[r]) if ((r >> 8) == blk) rows.push_back(r);
                foreach (rows[i]) pages.delete(rows[i]);
              end
            end
          end
        end
      end
      default: ;
    endcase
    if ((k == BK_PROG || k == BK_ERASE) && busy_plane[0] && busy_plane[1] && cov != null)
      cov.cg_mp.sample((k == BK_PROG) ? MK_PROG : MK_ERASE, fail_plane[0] || fail_plane[1]);
    case (k)
      BK_FEAT_GET: begin
        out_bytes = features.exists(int'(feat_addr)) ? features[int'(feat_addr)] : 32'h0;
        out_idx   = 0;
        // Under status polling the feature bytes wait for the 00h that ends the polling.
        if (out_mode == OM_STATUS) out_mode_prev = OM_FEAT;
        else out_mode = OM_FEAT;
      end
      BK_FEAT_SET: begin
        features[int'(feat_addr)] = feat_in;
        begin
          feat_rec_t f;
          f.addr  = feat_addr;
          f.data  = feat_in;
          f.cycle = cycle;
          feat_log.push_back(f);
        end
      end
      default: ;
    endcase
  endfunction

  // One PHY clock.
  function void tick();
    cycle++;
    if (busy_left != 0 && !stuck) begin
      busy_left--;
      if (busy_left == 0) begin
        finish_busy();
      end else if (susp_req) begin
        susp_wait--;
        if (susp_wait == 0) begin
          susp_req  = 1'b0;
          suspended = 1'b1;
          susp_kind = busy_kind;
          susp_left = busy_left;
          // The reads served while suspended use busy_row and busy_plane: keep the operation's.
          for (int q = 0; q < 2; q++) begin
            susp_row[q]   = busy_row[q];
            susp_plane[q] = busy_plane[q];
          end
          busy_kind = BK_NONE;
          busy_left = 0;
          susp_note_held();
        end
      end
    end
    if (bg_left != 0) begin
      bg_left--;
      if (bg_left == 0) array_read(bg_row, bg_plane, bg_col);
    end
    if (rdy()) begin
      rb_pin = 1'b1;
    end else if (rb_hold != 0) begin
      rb_hold--;
    end else begin
      rb_pin = 1'b0;
    end
    if (cov != null && int'(state()) != last_state) begin
      last_state = int'(state());
      cov.cg_die.sample(last_state);
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Suspend records and coverage
  // ------------------------------------------------------------------------------------------
  function int susp_kind_of(busy_e k);
    return (k == BK_ERASE) ? DS_ERASE : DS_PROGRAM;
  endfunction

  function void susp_note_cmd();
    int k;
    k = DS_IDLE;
    if (busy_left != 0 && !stuck && busy_kind == BK_PROG) k = DS_PROGRAM;
    if (busy_left != 0 && !stuck && busy_kind == BK_ERASE) k = DS_ERASE;
    susp_cmd_t.push_back($realtime);
    susp_cmd_kind.push_back(k);
    // A suspend that finds nothing running: the operation had already ended (crossing).
    if (k == DS_IDLE && cov != null && !suspended && pe_end_kind.size() != 0)
      cov.cg_susp.sample(pe_end_kind[$], SE_CROSS);
    if (k != DS_IDLE && susp_cross_at >= 0 && cov != null) cov.cg_susp.sample(k, SE_CROSS);
  endfunction

  function void susp_note_held();
    susp_held_t.push_back($realtime);
    cur_susp_reads = 0;
    cur_susp_cycle = cycle;
    if (cov != null) cov.cg_susp.sample(susp_kind_of(susp_kind), SE_HELD);
  endfunction

  function void susp_note_read(int row);
    int n;
    int offs[int];
    n_susp_reads++;
    cur_susp_reads++;
    susp_rd_offset.push_back(read_offset());
    susp_rd_row.push_back(row);
    if (cov == null) return;
    if (read_offset() != 0) cov.cg_susp.sample(susp_kind_of(susp_kind), SE_REREAD);
    // A soft read: three reads of one row at three different offsets in a row.
    n = susp_rd_row.size();
    if (n >= 3 && susp_rd_row[n-1] == row && susp_rd_row[n-2] == row && susp_rd_row[n-3] == row)
    begin
      for (int i = n - 3; i < n; i++) offs[susp_rd_offset[i]] = 1'b1;
      if (offs.num() == 3) cov.cg_susp.sample(susp_kind_of(susp_kind), SE_SOFT);
    end
    cov.cg_susp_rd.sample(susp_kind_of(susp_kind),
                          (offs.num() == 3) ? bnf_cov::RC_SOFT
                          : ((read_offset() != 0) ? bnf_cov::RC_REREAD : bnf_cov::RC_FIRST),
                          cur_susp_reads > 1);
  endfunction

  function void susp_note_resume();
    longint unsigned t_lim;
    resume_t.push_back($realtime);
    if (cov == null) return;
    // SUSP_LIMIT time in PHY cycles: 64 core cycles per unit, 2 ns core and 5 ns PHY clocks
    t_lim = longint'(susp_time_cfg) * 64 * 2 / 5;
    if (cur_susp_reads >= susp_reads_cfg) cov.cg_susp.sample(susp_kind_of(susp_kind), SE_BY_COUNT);
    else if (cycle - cur_susp_cycle + 64 >= t_lim)
      cov.cg_susp.sample(susp_kind_of(susp_kind), SE_BY_TIME);
    else cov.cg_susp.sample(susp_kind_of(susp_kind), SE_DRAINED);
  endfunction

  function void susp_note_reset();
    n_susp_reset++;
    if (cov != null) cov.cg_susp.sample(susp_kind_of(suspended ? susp_kind : busy_kind), SE_RESET);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Backdoor for the scoreboard and the tests
  // ------------------------------------------------------------------------------------------
  function bit is_programmed(int row);
    return pages.exists(row);
  endfunction

  function void page_bytes(int row, int lo, int n, ref byte unsigned b[]);
    b = new[n];
    foreach (b[i]) b[i] = pages.exists(row) ? pages[row][lo+i] : 8'hFF;
  endfunction

  function bit idle();
    return rdy() && bg_left == 0 && !suspended && !susp_req;
  endfunction

  // Outcomes of the suspend commands received after t0 (a time at which no suspend is being
  // resolved): one that brought the die to the suspended state held its operation; any other
  // found the operation finished, or saw it finish before the suspend took effect (it crossed
  // the operation's completion).
  function int n_susp_held_after(realtime t0);
    int n;
    n = 0;
    foreach (susp_held_t[i]) if (susp_held_t[i] > t0) n++;
    return n;
  endfunction

  function int n_susp_cross_after(realtime t0);
    int n;
    n = 0;
    foreach (susp_cmd_t[i]) if (susp_cmd_t[i] > t0) n++;
    return n - n_susp_held_after(t0);
  endfunction

endclass
