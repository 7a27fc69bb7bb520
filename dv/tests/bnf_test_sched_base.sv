// bnf_test_sched_base: what the die-scheduler ordering tests share.
//
// Built on the suspend tests' base (descriptor fetch times from the AXI read channel, the die
// models' suspend and program or erase records). Adds: pages placed on a die through its
// backdoor as the reference model encodes them (preload), a submission that waits until the
// command has been taken in (its descriptor fetched, then TAKE_CYCLES for the intake and the
// scheduler's insertion), and the order in which array operations started on a die (the die
// model's start records, op_start_*), from which a test counts the commands that started
// before another one.
virtual class bnf_test_sched_base extends bnf_test_suspend_base;

  // From the fetch of a descriptor to its command in the die scheduler's queue: the intake's
  // decode, the tag allocation and the two insertion stages take a few tens of core cycles with
  // a tag free (Queue manager, "Dispatch"; Die scheduler, "Pipeline and timing").
  localparam int TAKE_CYCLES = 200;

  function new(string name, bnf_env env);
    super.new(name, env);
  endfunction

  // A page written as the block would program it, through the die model's backdoor, with the
  // reference model given the same image.
  function void preload(int die, int row);
    bnf_desc d;
    byte unsigned img[];
    d = env.new_desc(DOP_PROGRAM, RING_HOST_WR, die);
    d.row = row[19:0];
    d.cw_count = env.fw.cw_per_page;
    d.data = new[SECTOR_DATA_BYTES * d.cw_count];
    d.meta = new[SECTOR_META_BYTES * d.cw_count];
    foreach (d.data[i]) d.data[i] = env.rng.byte8();
    foreach (d.meta[i]) d.meta[i] = env.rng.byte8();
    env.model.encode_page(d, img);
    env.model.img[env.model.key(die, row)] = img;
    env.dies[die].pages[row] = img;
  endfunction

  // Submits d and waits until it has been taken in: its descriptor fetched (the R beat that
  // completes it), then TAKE_CYCLES. Commands submitted after this return are taken in after d.
  task submit_taken(bnf_desc d, output realtime tf);
    realtime t0;
    int unsigned n;
    t0 = $realtime;
    env.submit(d);
    tf = 0;
    n  = 0;
    while (tf == 0 && n < 100_000) begin
      env.wait_cycles(4);
      n += 4;
      tf = fetch_time(d, t0);
    end
    if (tf == 0) begin
      fail($sformatf("%s: descriptor not fetched within %0d cycles", d.sprint(), n));
      return;
    end
    env.wait_cycles(TAKE_CYCLES);
  endtask

  // Index of the start of d's array operation among its die's start records (a read's page or
  // cache read, a program, an erase; for a multi-plane operation the record of d's plane), at
  // or after t0; -1 when it has not started.
  function int start_idx(bnf_desc d, realtime t0 = 0);
    bnf_die_state_e k;
    case (d.opc)
      DOP_PROGRAM: k = DS_PROGRAM;
      DOP_ERASE:   k = DS_ERASE;
      default:     k = DS_READ;
    endcase
    return env.dies[d.die].op_start_idx(k, int'(d.row), t0);
  endfunction

  // The commands of l that have not started on their die (at or after t0).
  function int n_not_started(bnf_desc l[$], realtime t0 = 0);
    int n;
    n = 0;
    foreach (l[i]) if (start_idx(l[i], t0) < 0) n++;
    return n;
  endfunction

  // The commands of l that started on their die before ref_d did; l and ref_d on one die.
  function int n_started_before(bnf_desc l[$], bnf_desc ref_d, realtime t0 = 0);
    int n;
    int r;
    n = 0;
    r = start_idx(ref_d, t0);
    foreach (l[i]) begin
      int k;
      k = start_idx(l[i], t0);
      if (k >= 0 && (r < 0 || k < r)) n++;
    end
    return n;
  endfunction

  // The die's array operation starts at or after t0, in order, for a failure message:
  // kind(row)@microseconds.
  function string start_story(int die, realtime t0 = 0);
    string s;
    s = "";
    foreach (env.dies[die].op_start_t[i]) begin
      string k;
      if (env.dies[die].op_start_t[i] < t0) continue;
      case (env.dies[die].op_start_kind[i])
        int'(DS_PROGRAM): k = "P";
        int'(DS_ERASE):   k = "E";
        int'(DS_CACHE):   k = "C";
        default:          k = "R";
      endcase
      s = {
        s,
        $sformatf(
            " %s(%05h)@%0.1f",
            k,
            env.dies[die].op_start_row[i],
            env.dies[die].op_start_t[i] / 1000.0
        )
      };
    end
    return s;
  endfunction

endclass
