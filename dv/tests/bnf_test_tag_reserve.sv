// tag_reserve: tag exhaustion, and host reads always find a tag while other rings hold the rest.
//
// More long erases than ring 3 may hold tags are posted to every die but die 0: ring 3 takes every
// tag but ring 0's reserve (Queue manager, "Tag allocation and decode": a ring takes a tag only
// while the free tags outnumber the other rings' unused reserves) and keeps them for the whole
// erase time. Programs (ring 1) and background reads (ring 2) to the idle die 0 are posted next;
// they find no tag. Then host reads of die 0 (ring 0), more than its reserve, are posted: each must
// get a reserved tag and complete before any erase completes, while the ring 1 and ring 2 commands
// complete only after the first erase has given a tag back. Every command completes with its
// predicted status and data.
class bnf_test_tag_reserve extends bnf_test_base;

  localparam int RESV0 = NUM_TAGS / 8;
  localparam int T_BERS = 24000;

  function new(bnf_env env);
    super.new("tag_reserve", env);
  endfunction

  virtual task body();
    int row;
    int n_er;
    int n_hr;
    longint unsigned first_er;
    longint unsigned last_hr;
    longint unsigned first_other;
    bnf_desc er[$];
    bnf_desc hr[$];
    bnf_desc other[$];
    bnf_desc d;
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.fw.cw_per_page = 2;
    init_env();
    if (failed()) return;
    row = env.make_row(30, 2);
    d   = env.new_program(RING_HOST_WR, 0, row);
    run_one(d);
    if (failed()) return;
    env.set_array_times(400, 1500, T_BERS);
    // Ring 3: more erases than it may hold tags, on dies 1 .. NUM_DIES - 1.
    n_er = NUM_TAGS - RESV0 + 2;
    for (int i = 0; i < n_er; i++) begin
      int die;
      die = 1 + i % (NUM_DIES - 1);
      d   = env.new_erase(RING_MAINT, die, env.make_row(300 + 2 * (i / (NUM_DIES - 1)), 0));
      er.push_back(d);
      env.submit(d);
    end
    env.wait_cycles(4000);
    // Rings 1 and 2 to the idle die: no tag for them.
    d = env.new_program(RING_HOST_WR, 0, env.make_row(32, 0));
    other.push_back(d);
    env.submit(d);
    d = env.new_read(RING_BG, 0, row, 0, 2);
    other.push_back(d);
    env.submit(d);
    env.wait_cycles(2000);
    // Ring 0: more host reads than its reserve.
    n_hr = RESV0 + 3;
    for (int i = 0; i < n_hr; i++) begin
      d = env.new_read(RING_HOST_RD, 0, row, i % 2, 1);
      hr.push_back(d);
      env.submit(d);
    end
    wait_all(4_000_000);
    if (failed()) return;
    first_er = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (er[i])
      if (env.cpl_of[int'(er[i].cid)].cycle < first_er)
        first_er = env.cpl_of[int'(er[i].cid)].cycle;
    last_hr = 0;
    foreach (hr[i])
      if (env.cpl_of[int'(hr[i].cid)].cycle > last_hr) last_hr = env.cpl_of[int'(hr[i].cid)].cycle;
    first_other = 64'hFFFF_FFFF_FFFF_FFFF;
    foreach (other[i])
      if (env.cpl_of[int'(other[i].cid)].cycle < first_other)
        first_other = env.cpl_of[int'(other[i].cid)].cycle;
    bnf_report::info(1, name, $sformatf(
                     "first erase completion at %0d, last host read at %0d, first ring 1/2 at %0d",
                     first_er,
                     last_hr,
                     first_other
                     ));
    if (last_hr >= first_er)
      fail($sformatf(
           "host reads completed until cycle %0d, after the first erase (%0d): %s",
           last_hr,
           first_er,
           "they waited for a tag"
           ));
    if (first_other <= first_er)
      fail($sformatf(
           "a ring 1 or 2 command completed at %0d, before any erase (%0d): %s",
           first_other,
           first_er,
           "it took a tag of ring 0's reserve"
           ));
  endtask

endclass
