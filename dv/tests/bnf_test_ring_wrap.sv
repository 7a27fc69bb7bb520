// ring_wrap: more descriptors than ring entries, several times around every ring.
//
// The four submission rings are set to a few entries (4 at boot, 5 at enterprise, so the wrap is
// not at a power of two) and the completion ring to 7. Ring 1 programs fresh pages on every die,
// then rings 0 and 2 read them back (one or two codewords) while ring 3 runs read ID, read status
// and get features, all at once, each ring going around at least WRAPS times; the firmware waits
// for ring space by reading SQ_HEAD. The scoreboard checks each completion's slot and ring head
// (which wrap), and the completion ring wraps many times with its phase bit. At the end every
// SQ_HEAD equals the ring's tail and CQ_TAIL the firmware's head and phase.
class bnf_test_ring_wrap extends bnf_test_base;

  localparam int WRAPS = 3;

  function new(bnf_env env);
    super.new("ring_wrap", env);
  endfunction

  virtual task body();
    int ring_sz;
    int n_per_ring;
    int rows[$];
    int dies[$];
    int n_sub[NUM_RINGS];
    logic [31:0] v;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 70);
    env.mem.r_gap_pct = 10;
    env.mem.b_gap_pct = 10;
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 50;
    env.mem.wr_lat_min = 4;
    env.mem.wr_lat_max = 40;
    ring_sz = (NUM_TAGS >= 64) ? 5 : 4;
    for (int r = 0; r < NUM_RINGS; r++) env.fw.sq_size[r] = ring_sz;
    env.fw.cq_size = 7;
    n_per_ring = WRAPS * ring_sz + 1;
    env.fw.cw_per_page = 4;
    init_env();
    if (failed()) return;
    // Ring 1: programs, several times around the ring.
    for (int i = 0; i < n_per_ring; i++) begin
      bnf_desc d;
      int die;
      int row;
      die = i % NUM_DIES;
      row = env.make_row(200 + 2 * (i / NUM_DIES), i % 7);
      d   = env.new_program(RING_HOST_WR, die, row);
      env.submit(d);
      rows.push_back(row);
      dies.push_back(die);
      n_sub[RING_HOST_WR]++;
    end
    wait_all(4_000_000);
    if (failed()) return;
    // Rings 0, 2 and 3 at once.
    for (int i = 0; i < n_per_ring; i++) begin
      bnf_desc d;
      int k;
      k = env.rng.range(0, rows.size() - 1);
      d = env.new_read(RING_HOST_RD, dies[k], rows[k], env.rng.range(0, 2), 1 + (i & 1));
      env.submit(d);
      n_sub[RING_HOST_RD]++;
      k = env.rng.range(0, rows.size() - 1);
      d = env.new_read(RING_BG, dies[k], rows[k], 2 * env.rng.range(0, 1), 2);
      env.submit(d);
      n_sub[RING_BG]++;
      case (i % 3)
        0: begin
          d = env.new_desc(DOP_READ_ID, RING_MAINT, i % NUM_DIES);
          d.faddr = (i & 1) ? 8'h20 : 8'h00;
        end
        1: d = env.new_desc(DOP_READ_STATUS, RING_MAINT, i % NUM_DIES);
        default: begin
          d = env.new_desc(DOP_GET_FEAT, RING_MAINT, i % NUM_DIES);
          d.faddr = 8'h10;
        end
      endcase
      env.submit(d);
      n_sub[RING_MAINT]++;
    end
    wait_all(6_000_000);
    if (failed()) return;
    for (int r = 0; r < NUM_RINGS; r++) begin
      env.fw.rd(env.fw.sq_reg(r, SQ_HEAD), v);
      if (int'(v[15:0]) != env.fw.sq_tail[r])
        fail($sformatf("ring %0d: SQ_HEAD %0d, tail %0d", r, v[15:0], env.fw.sq_tail[r]));
    end
    env.fw.rd(R_CQ_TAIL, v);
    if (int'(v[15:0]) != env.fw.cq_head || v[16] !== env.fw.cq_phase || v[31:17] != 0)
      fail($sformatf(
           "CQ_TAIL %08h: expected tail %0d, phase %0b, nothing lost",
           v,
           env.fw.cq_head,
           env.fw.cq_phase
           ));
    if (env.sb.n_cpl != n_sub[0] + n_sub[1] + n_sub[2] + n_sub[3])
      fail($sformatf(
           "%0d completions for %0d commands",
           env.sb.n_cpl,
           n_sub[0] + n_sub[1] + n_sub[2] + n_sub[3]
           ));
    bnf_report::info(1, name, $sformatf(
                     "%0d completions, completion ring %0d times around",
                     env.sb.n_cpl,
                     env.sb.n_cpl / env.fw.cq_size
                     ));
  endtask

endclass
