// fetch_err: SLVERR and DECERR on descriptor fetches of every ring; each ring goes on.
//
// On each ring three descriptors are posted together, so they come in one burst where the ring
// allows: a clean one, one whose fetch answers an error, a clean one. The error covers the whole
// descriptor (rings 0 and 2), only its reserved upper half, words 8-15 (ring 1), or one beat in
// its first half (ring 3); SLVERR on rings 0 and 1, DECERR on 2 and 3. The failed descriptor
// holds a valid command, which must not run: it completes with FETCH_ERR, command id FFFFh,
// naming its ring and slot (Interfaces, "Status codes"); its program must not reach the
// die. Its neighbours complete normally, and a second round on every ring shows the rings went
// on. ERR_STATUS shows the fetch error bit only, and the error log holds one FETCH_ERR record per
// failed fetch with its ring.
class bnf_test_fetch_err extends bnf_test_base;

  function new(bnf_env env);
    super.new("fetch_err", env);
  endfunction

  function bnf_desc cmd_for(int ring, int i, int row);
    case (ring)
      RING_HOST_RD: return env.new_read(RING_HOST_RD, i % NUM_DIES, row, i % 4, 1);
      RING_HOST_WR:
      return env.new_program(RING_HOST_WR, i % NUM_DIES, env.make_row(400 + 2 * i, 0));
      RING_BG: return env.new_read(RING_BG, i % NUM_DIES, row, i % 3, 2);
      default: begin
        bnf_desc d;
        d = env.new_desc(DOP_READ_ID, RING_MAINT, i % NUM_DIES);
        return d;
      end
    endcase
  endfunction

  virtual task body();
    int row;
    int n_err;
    bnf_desc d;
    bnf_desc hit[$];
    logic [31:0] v;
    logic [127:0] recs[$];
    env.set_array_times(400, 1500, 2500);
    env.err.mode = ERR_ZERO;
    env.mem.ready_pct = plusarg_int("READY_PCT", 75);
    env.mem.rd_lat_min = 4;
    env.mem.rd_lat_max = 40;
    env.mem.rd_interleave = 1'b1;
    env.fw.cw_per_page = 4;
    init_env();
    if (failed()) return;
    row = env.make_row(50, 9);
    for (int k = 0; k < NUM_DIES; k++) begin
      d = env.new_program(RING_HOST_WR, k, row);
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    n_err = 0;
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      for (int i = 0; i < 3; i++) begin
        int slot;
        longint unsigned a;
        d = cmd_for(ring, 3 * ring + i, row);
        if (i == 1) begin
          logic [1:0] resp;
          slot = env.fw.sq_tail[ring];
          a = env.fw.sq_base[ring] + DESC_BYTES * slot;
          resp = (ring < 2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          case (ring)
            RING_HOST_WR: env.mem.add_err_range(a + 32, a + 64, resp, 1'b1, 1'b0);
            RING_MAINT: env.mem.add_err_range(a + AXI_SB, a + 2 * AXI_SB, resp, 1'b1, 1'b0);
            default: env.mem.add_err_range(a, a + DESC_BYTES, resp, 1'b1, 1'b0);
          endcase
          hit.push_back(d);
          n_err++;
        end
        env.submit(d);
      end
    end
    wait_all(2_000_000);
    env.mem.clear_err_ranges();
    if (failed()) return;
    foreach (hit[i]) begin
      if (hit[i].opc == DOP_PROGRAM && env.dies[hit[i].die].is_programmed(int'(hit[i].row)))
        fail($sformatf("the program of a failed fetch was programmed: %s", hit[i].sprint()));
    end
    // Second round: every ring goes on.
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      d = cmd_for(ring, 20 + ring, row);
      env.submit(d);
    end
    wait_all(2_000_000);
    if (failed()) return;
    env.fw.rd(R_ERR_STATUS, v);
    if (v[11:0] != 12'h001)
      fail($sformatf("ERR_STATUS %08h, expected the fetch error bit only", v));
    env.fw.read_log(recs);
    if (recs.size() != n_err)
      fail($sformatf("error log holds %0d records, expected %0d", recs.size(), n_err));
    for (int i = 0; i < recs.size(); i++) begin
      bit found;
      found = 1'b0;
      if (recs[i][23:16] != ST_FETCH_ERR || recs[i][15:0] != CID_NONE)
        fail($sformatf(
             "log record %0d: id %04h status %02h, expected FFFFh and FETCH_ERR",
             i,
             recs[i][15:0],
             recs[i][23:16]
             ));
      foreach (hit[k]) if (int'(recs[i][61:60]) == hit[k].ring) found = 1'b1;
      if (!found) fail($sformatf("log record %0d names ring %0d", i, recs[i][61:60]));
    end
  endtask

endclass
