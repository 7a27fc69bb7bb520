// ctab_reject: codes that the min-sum decoder's code-table copy must reject, loaded through the
// register window, and their sign in CTAB_STATUS[15:12] (Registers page, CTAB_STATUS; Layered
// min-sum decoder page, "Code-table checks"; LDPC codec page, "Code-table image").
//
// The last code slot (cb = NUM_CODES - 1) carries no other traffic of this test. Its image is
// read from the test's code cases and edited into three bad images: (1) a valid row-major
// entry names the block column of an earlier valid entry of its layer and lane, (2) header
// word 2 gives four pairs per iteration (n_row = 4 * CPC, the loader then writes only those
// entries), (3) a valid entry names a block column at BC_MAX. Each is written with the firmware
// layer's load sequence (entries first, header word 0 last); CTAB_STATUS must then show code
// cb rejected and no other code, every other resident code loaded, cb not loaded (a code that
// a copy rejects is not usable: the LDPC codec page, "Code-table image") and none busy. A
// program and a read on each of the other codes follow, decoded as the reference model
// predicts. Then the good image is loaded again into cb: header word 2 of the reload clears
// the flag (the decoder page), so CTAB_STATUS[15:12] must read 0. Finally a program and a read
// on every code, cb included. The bit-flip iteration limit is 1 and every codeword region carries
// errors, so that the min-sum decoder corrects codewords of every code; the scoreboard checks
// every sector and, per codeword, the tier and iteration count against the model.
// Parts (+PART): 0 bad images 1 and 2, 1 bad image 3 and the traffic on every code; each part
// checks the min-sum decodes of the codes it carried traffic on.
class bnf_test_ctab_reject extends bnf_test_base;

  int                 cb;
  int                 die_k;
  int                 blk;
  logic        [31:0] good             [CTAB_WORDS];
  int unsigned        n_status_checked;
  int unsigned        n_ms_cw          [         4];  // model: codewords ending at tier 1 per code

  // The codes that carried traffic.
  logic        [ 3:0] used;

  function new(bnf_env env);
    super.new("ctab_reject", env);
  endfunction

  // CTAB_STATUS: no code busy, reject flags rej, every resident code loaded but the rejected.
  task check_status(string what, logic [3:0] rej);
    logic [31:0] v;
    logic [ 3:0] all;
    all = 4'((1 << NUM_CODES) - 1) & ~rej;
    env.wait_cycles(4);
    env.fw.rd(R_CTAB_STATUS, v);
    n_status_checked++;
    if (v[3:0] !== 4'h0 || v[11:8] !== all || v[15:12] !== rej)
      fail($sformatf(
           {
             "%s: CTAB_STATUS %08h: busy %b, loaded %b, rejected %b; ",
             "expected busy 0000, loaded %b, rejected %b"
           },
           what,
           v,
           v[3:0],
           v[11:8],
           v[15:12],
           all,
           rej
           ));
  endtask

  // Row-major entry e of image img.
  function logic [31:0] row_entry(const ref logic [31:0] img[CTAB_WORDS], int e);
    return img[CTAB_ROW_BASE+e];
  endfunction

  // (1) A valid entry of a layer that shares the lane of an earlier valid entry of that layer
  // gets that entry's block column.
  function bit make_dup_column(ref logic [31:0] img[CTAB_WORDS], output string how);
    int first;
    int n_row;
    first = 0;
    n_row = int'(img[2][11:0]);
    for (int e = 0; e < n_row; e++) begin
      logic [31:0] x;
      x = row_entry(img, e);
      if (x[30]) begin
        for (int f = first; f < e; f++) begin
          logic [31:0] y;
          y = row_entry(img, f);
          if (y[30] && f % CPC == e % CPC) begin
            how = $sformatf("entry %0d names block column %0d of entry %0d (was %0d)", e, y[17:8],
                            f, x[17:8]);
            img[CTAB_ROW_BASE+e][17:8] = y[17:8];
            return 1'b1;
          end
        end
      end
      if (x[31]) first = e + 1;
    end
    return 1'b0;
  endfunction

  // (3) The first valid entry of lane 0 names block column BC_MAX (an even column, as lane 0
  // holds the even block columns when CPC = 2).
  function bit make_col_range(ref logic [31:0] img[CTAB_WORDS], output string how);
    for (int e = 0; e < int'(img[2][11:0]); e += CPC) begin
      if (img[CTAB_ROW_BASE+e][30]) begin
        how = $sformatf("entry %0d names block column %0d (was %0d)", e, BC_MAX,
                        img[CTAB_ROW_BASE+e][17:8]);
        img[CTAB_ROW_BASE+e][17:8] = 10'(BC_MAX);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A program and then a read of the whole page on each code whose bit is set in codes.
  task traffic(string what, logic [3:0] codes);
    bnf_desc l[$];
    int pg[int];
    used = used | codes;
    for (int c = 0; c < NUM_CODES; c++) begin
      if (!codes[c]) continue;
      pg[c] = env.make_row(blk, c);
      l.push_back(env.new_program(RING_HOST_WR, (die_k + c) % NUM_DIES, pg[c], c));
    end
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    if (failed()) return;
    l.delete();
    foreach (pg[c])
      l.push_back(env.new_read(RING_HOST_RD, (die_k + c) % NUM_DIES, pg[c], 0, env.fw.cw_per_page, c
                  ));
    foreach (l[i]) env.submit(l[i]);
    wait_all(2_000_000);
    blk++;
    die_k++;
    bnf_report::info(1, name, $sformatf("%s: program and read on codes %b", what, codes));
  endtask

  virtual task body();
    logic [31:0] bad[CTAB_WORDS];
    logic [3:0] others;
    string how;
    bit ok;
    env.fw.bf_max_iter = plusarg_int("BF_MAX_ITER", 1);
    env.err.mode = ERR_FIXED;
    env.err.fixed_n[0] = plusarg_int("NERR", 24);
    env.sb.chk_cw = 1'b1;
    env.sb.trk.enable(1'b1);
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    init_env();
    if (failed()) return;
    cb = NUM_CODES - 1;
    blk = 20;
    used = 4'h0;
    others = 4'((1 << NUM_CODES) - 1) & ~(4'b1 << cb);
    env.fw.read_code_image(env.fw.code_path(cb), good);
    check_status("after the initial load", 4'h0);
    for (int v = 0; v < 3; v++) begin
      string what;
      if (!in_part(v / 2)) begin
        // the blocks and dies this image's traffic takes in a whole run
        blk++;
        die_k++;
        continue;
      end
      bad = good;
      case (v)
        0: begin
          ok   = make_dup_column(bad, how);
          what = {"a block column twice in a layer: ", how};
        end
        1: begin
          bad[2][11:0] = 12'(4 * CPC);
          ok = 1'b1;
          what = $sformatf("four pairs per iteration: n_row %0d (was %0d)", 4 * CPC, good[2][11:0]);
        end
        default: begin
          ok   = make_col_range(bad, how);
          what = {"a block column at BC_MAX: ", how};
        end
      endcase
      if (!ok) begin
        fail($sformatf("bad image %0d: no entry to change in code %0d", v, cb));
        return;
      end
      bnf_report::info(1, name, $sformatf("code %0d, bad image %0d: %s", cb, v, what));
      env.fw.load_code_image(cb, bad, 1'b0);
      check_status($sformatf("bad image %0d (%s) in code %0d", v, what, cb), 4'(1 << cb));
      if (failed()) return;
      traffic($sformatf("code %0d rejected", cb), others);
      if (failed()) return;
      check_status($sformatf("bad image %0d in code %0d, after traffic", v, cb), 4'(1 << cb));
      env.fw.load_code(cb, env.fw.code_path(cb));
      check_status($sformatf("code %0d reloaded with its good image after bad image %0d", cb, v),
                   4'h0);
      if (failed()) return;
    end
    if (in_part(1)) traffic("every code resident", 4'((1 << NUM_CODES) - 1));
    if (failed()) return;
    // the model's outcome: the min-sum decoder corrected codewords of every code
    foreach (env.sb.done_q[i]) begin
      bnf_tlm_pred p;
      p = env.sb.done_q[i];
      if (p.d.opc != DOP_READ) continue;
      for (int k = 0; k < p.n_cw; k++) if (p.cw_tier[k] == 1) n_ms_cw[p.d.code]++;
    end
    for (int c = 0; c < NUM_CODES; c++)
      if (used[c] && n_ms_cw[c] == 0)
        fail($sformatf("no codeword of code %0d decoded by the min-sum decoder (model)", c));
    bnf_report::info(1, name, $sformatf(
                     "%0d CTAB_STATUS reads checked; min-sum codewords per code %0d %0d %0d %0d",
                     n_status_checked,
                     n_ms_cw[0],
                     n_ms_cw[1],
                     n_ms_cw[2],
                     n_ms_cw[3]
                     ));
  endtask

endclass
