// bnf_sched_test_reread_order: reads in recovery and same-block order (the Die scheduler page,
// "Reads in recovery"; rules 1, 3, 7). Traffic in groups on a few blocks of a few dies, each
// read with one to three re-reads and its codewords reported on rc_cw_* only after them:
//   - a read, then at once an erase of its block (queued behind the read before its done);
//   - a read, then other commands, then an erase of its block (it arrives while the read is
//     queued, on the die or in recovery);
//   - two or three reads of a block, then a program or an erase of it (the reads close in any
//     order);
//   - a read with re-reads, a program of its block, then a second read of the block in the same
//     class (it waits for the program in the write queue, while the first read's re-reads go
//     through the read queue).
// Filler commands go to other blocks. The model fails the test when a program or erase is
// issued, or leaves, while an older read of its block is queued, on the die or has codewords in
// recovery, and checks every placement and order. The test shows that programs and erases did
// wait for reads in recovery and that reads were placed in a write or erase queue.
class bnf_sched_test_reread_order extends bnf_sched_test_base;
  typedef struct {
    int kind;
    int ring;
    int die;
    int blk;
    int n_rr;
  } step_t;

  step_t script[$];
  int n_groups;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    n_groups = 0;
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 700 : 350;
    kn.cmd_pct = 60;
    kn.die_lo = 0;
    kn.die_hi = (NDIE > 4) ? 3 : NDIE - 1;
    kn.n_blocks = 4096;
    kn.rr_max = 3;
    kn.rr_gap_max = 60;
    kn.rr_soft_pct = 30;
    kn.fail_pct = 5;
    kn.abort_pct = 3;
    kn.abort_dly_max = 400;
    kn.dur_min = 20;
    kn.dur_max = 120;
    kn.cw_dly_max = 80;
    kn.cw_gap_max = 20;
  endfunction

  function step_t mk(int kind, int ring, int die, int blk, int n_rr);
    step_t s;
    s.kind = kind;
    s.ring = ring;
    s.die  = die;
    s.blk  = blk;
    s.n_rr = n_rr;
    return s;
  endfunction

  // A random command to a block of its own (blocks 1024 and up), no re-reads planned.
  function step_t filler();
    int r;
    int die;
    die = kn.die_lo + $urandom_range(kn.die_hi - kn.die_lo);
    r   = $urandom_range(99);
    if (r < 50)
      return mk(
          OPK_READ, $urandom_range(1) ? RING_HOST_RD : RING_BG, die, 1024 + $urandom_range(2047), 0
      );
    if (r < 80) return mk(OPK_PROGRAM, RING_HOST_WR, die, 1024 + $urandom_range(2047), 0);
    return mk(OPK_ERASE, RING_MAINT, die, 1024 + $urandom_range(2047), 0);
  endfunction

  // The next group of the script (group blocks below 1024, a new one each group).
  function void new_group();
    int die;
    int blk;
    int ring;
    int g;
    die  = kn.die_lo + $urandom_range(kn.die_hi - kn.die_lo);
    blk  = n_groups % 1024;
    ring = $urandom_range(1) ? RING_HOST_RD : RING_BG;
    g    = n_groups % 4;
    n_groups++;
    case (g)
      0: begin
        script.push_back(mk(OPK_READ, ring, die, blk, 1 + $urandom_range(2)));
        script.push_back(mk(OPK_ERASE, RING_MAINT, die, blk, 0));
      end
      1: begin
        script.push_back(mk(OPK_READ, ring, die, blk, 1 + $urandom_range(2)));
        repeat (1 + $urandom_range(6)) script.push_back(filler());
        script.push_back(mk(OPK_ERASE, RING_MAINT, die, blk, 0));
      end
      2: begin
        repeat (2 + $urandom_range(
            1
        )) begin
          script.push_back(
              mk(OPK_READ, $urandom_range(1) ? RING_HOST_RD : RING_BG, die, blk, $urandom_range(3)
              ));
        end
        if ($urandom_range(1)) script.push_back(mk(OPK_PROGRAM, RING_BG, die, blk, 0));
        else script.push_back(mk(OPK_ERASE, RING_MAINT, die, blk, 0));
      end
      default: begin
        script.push_back(mk(OPK_READ, ring, die, blk, 1 + $urandom_range(2)));
        script.push_back(mk(OPK_PROGRAM, RING_HOST_WR, die, blk, 0));
        script.push_back(mk(OPK_READ, ring, die, blk, $urandom_range(1)));
      end
    endcase
    repeat ($urandom_range(3)) script.push_back(filler());
  endfunction

  virtual function bnf_sched_cmd gen_cmd(int t);
    bnf_sched_cmd c;
    step_t s;
    if (script.size() == 0) new_group();
    s = script.pop_front();
    c = new();
    c.tag = t;
    c.kind = s.kind;
    c.ring = s.ring;
    c.die = s.die;
    c.row = {12'(s.blk), 8'($urandom)};
    c.code = $urandom_range(NUM_CODES - 1);
    c.faddr = 8'($urandom);
    c.fdata = $urandom;
    c.nopair = 1'($urandom);
    c.nocache = 1'($urandom);
    fill_plan(c);
    if (c.kind == OPK_READ) c.n_rr = s.n_rr;
    return c;
  endfunction

  virtual function string check_end();
    int need;
    need = (NUM_TAGS > 16) ? 40 : 15;
    if (model.n_rcv_hold < need)
      return $sformatf(
          "only %0d programs or erases waited for a read in recovery (%0d wanted)",
          model.n_rcv_hold,
          need
      );
    if (model.n_placed < need / 4)
      return $sformatf("only %0d reads placed behind a program or erase", model.n_placed);
    if (model.n_rr_ops < 2 * need) return $sformatf("only %0d re-read ops", model.n_rr_ops);
    if (model.n_cw_rep < 2 * need) return $sformatf("only %0d codeword reports", model.n_cw_rep);
    return "";
  endfunction
endclass
