// bnf_sched_test_dep: reads behind a program or erase of their block (the Die scheduler page,
// "Reads behind a program or erase of their block"). Traffic in groups on a few dies, each with
// commands of other blocks queued in the write and erase classes around it:
//   - a program or erase of another block, then a program of a block and a read of it, then
//     an erase of another block (the read's program sits behind the first entry of its queue);
//   - an erase of a block and two reads of it, then a program of another block;
//   - a program of a block, a read of it, a second program of it and a read behind that one
//     (a chain of two dependencies);
//   - a program or erase of another block, then a read of a block whose program is already
//     queued behind it.
// Filler reads go to other blocks; programs stage slowly, some commands are aborted, some fail,
// and suspend is on. The model fails the test when a program or erase that is not a dependency
// entry is issued to a die that holds a read behind a program or erase of its block (besides
// a write head while a dependency program stages), and checks every order and placement. The
// test shows that dependency entries passed eligible heads and left from behind their heads.
class bnf_sched_test_dep extends bnf_sched_test_base;
  typedef struct {
    int kind;
    int ring;
    int die;
    int blk;
  } step_t;

  step_t script[$];
  int n_groups;

  function new(string name, sched_vif_t vif);
    super.new(name, vif);
    n_groups = 0;
  endfunction

  virtual function void configure();
    kn.n_cmds = (NUM_TAGS > 16) ? 700 : 300;
    kn.cmd_pct = 60;
    kn.die_lo = 0;
    kn.die_hi = (NDIE > 4) ? 3 : NDIE - 1;
    kn.stg_start_max = 150;
    kn.stg_gap_max = 40;
    kn.abort_pct = 2;
    kn.abort_dly_max = 400;
    kn.fail_pct = 5;
    kn.dur_min = 20;
    kn.dur_max = 150;
    // suspend on, with the reset age limit
    kn.sp_en = 1;
  endfunction

  function step_t mk(int kind, int ring, int die, int blk);
    step_t s;
    s.kind = kind;
    s.ring = ring;
    s.die  = die;
    s.blk  = blk;
    return s;
  endfunction

  function int rd_ring();
    return $urandom_range(1) ? RING_HOST_RD : RING_BG;
  endfunction

  // A program or erase of a block of its own (blocks 1024 and up).
  function step_t other_pe(int die);
    if ($urandom_range(1)) return mk(OPK_PROGRAM, RING_HOST_WR, die, 1024 + $urandom_range(2047));
    return mk(OPK_ERASE, RING_MAINT, die, 1024 + $urandom_range(2047));
  endfunction

  // The next group of the script (group blocks below 1024, a new one each group).
  function void new_group();
    int die;
    int blk;
    int g;
    die = kn.die_lo + $urandom_range(kn.die_hi - kn.die_lo);
    blk = n_groups % 1024;
    g   = n_groups % 4;
    n_groups++;
    case (g)
      0: begin
        script.push_back(other_pe(die));
        script.push_back(mk(OPK_PROGRAM, RING_HOST_WR, die, blk));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
        script.push_back(mk(OPK_ERASE, RING_MAINT, die, 1024 + $urandom_range(2047)));
      end
      1: begin
        script.push_back(mk(OPK_ERASE, RING_MAINT, die, blk));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
        script.push_back(mk(OPK_PROGRAM, RING_BG, die, 1024 + $urandom_range(2047)));
      end
      2: begin
        script.push_back(mk(OPK_PROGRAM, RING_HOST_WR, die, blk));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
        script.push_back(mk(OPK_PROGRAM, RING_BG, die, blk));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
      end
      default: begin
        script.push_back(mk(OPK_PROGRAM, RING_HOST_WR, die, blk));
        script.push_back(other_pe(die));
        script.push_back(other_pe(die));
        script.push_back(mk(OPK_READ, rd_ring(), die, blk));
      end
    endcase
    repeat ($urandom_range(
        3
    )) begin
      script.push_back(mk(
                       OPK_READ,
                       rd_ring(),
                       kn.die_lo + $urandom_range(
                           kn.die_hi - kn.die_lo
                       ),
                       1024 + $urandom_range(
                           2047)
                       ));
    end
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
    return c;
  endfunction

  virtual function string check_end();
    int need;
    need = (NUM_TAGS > 16) ? 40 : 15;
    if (model.n_placed < need)
      return $sformatf("only %0d reads placed behind a program or erase", model.n_placed);
    if (model.n_dep_ops < need)
      return $sformatf(
          "only %0d programs and erases issued as dependency entries", model.n_dep_ops
      );
    if (model.n_dep_pass < need / 4)
      return $sformatf("only %0d dependency entries passed an eligible head", model.n_dep_pass);
    if (model.n_dep_mid < need / 4)
      return $sformatf("only %0d dependency entries left from behind their head", model.n_dep_mid);
    $display("%s: %0d placed reads, %0d dependency programs and erases, %0d passed a head, %0d %s",
             name, model.n_placed, model.n_dep_ops, model.n_dep_pass, model.n_dep_mid,
             "from behind their head");
    return "";
  endfunction
endclass
