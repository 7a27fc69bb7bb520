// ctab_unusable: a code that the encoder's and bit-flip decoders' code-table copies refuse is
// not loaded; its commands complete INVALID and the channel goes on.
//
// LDPC codec page, "Code structure" (the code-table rule) and "Code-table image"; Registers
// page, CTAB_STATUS: a code whose m_b or n_b is no multiple of AXI_DW / Z, which the
// column-major copies refuse, is not loaded (CTAB_STATUS[11:8] clear) and shows rejected
// (CTAB_STATUS[15:12]), so a read or program naming it completes INVALID (Interfaces page,
// descriptor checks: a code that is not loaded) and nothing reaches a die. The image is built
// here: Z = 2^Z_LOG2_BAD with M_B_BAD block rows, an odd count, so m_b is no multiple of
// AXI_DW / Z (2 in both configurations), and K_B_BAD information columns of one circulant
// each, with the specified parity part and a row-major list that the min-sum decoder's copy
// accepts (every layer names a block column once, at most 64 edges, more than four pairs). At
// boot-2ch it is the 2,080-byte information part in 520 columns (N_b = 529), refused only for
// its odd m_b and n_b. Enterprise-8ch has no such code with a whole information part (520
// columns of 32 exceed BC_MAX, and at Z = 128 W / Z is 1): there Z = 64, 13 block rows and 130
// columns (N_b = 143), which the copies refuse for m_b and the rule for its information part
// as well. It is written into the last code slot in the driver's order,
// header word 0 last. Expected: CTAB_STATUS shows that code not loaded and rejected, no code
// busy, every other code loaded. Then, on one die at once, a read and a program naming it
// (INVALID, the reference model's prediction for a code that is not loaded, each completed
// within INVALID_CYCLES of its submission, no array read of the read's page and the program's
// page not written on the die) and a read and a program of code 0 on the same die, completed
// with their data (scoreboard). Finally the code's own image is loaded again (loaded, not
// rejected, as before), and a program and a read of that code complete with their data.
class bnf_test_ctab_unusable extends bnf_test_base;

  localparam int Z_LOG2_BAD = (BC_MAX >= 529) ? 5 : 6;
  localparam int M_B_BAD = (BC_MAX >= 529) ? 9 : 13;
  localparam int K_B_BAD = (BC_MAX >= 529) ? 520 : 130;
  localparam int N_B_BAD = K_B_BAD + M_B_BAD;
  // An INVALID completion involves no die: it is written well within one array read (tR of
  // T_R PHY cycles, 2.5 core cycles each).
  localparam int T_R = 2000;
  localparam int INVALID_CYCLES = 4000;

  function new(bnf_env env);
    super.new("ctab_unusable", env);
  endfunction

  // The image of the LDPC codec page, "Code-table image": column-major entries by block column,
  // each column's circulants by block row; row-major entries by layer, in lane order (CPC = 2:
  // lane 0 the even block columns, lane 1 the odd ones, a bubble where a lane has no edge).
  function void build_image(ref logic [31:0] img[CTAB_WORDS]);
    int rows_of [int][$];  // block column -> its circulants' block rows, ascending
    int shift_of[int][int];  // block column, block row -> shift
    int z;
    int r_mid;
    int n_col;
    int n_row;
    z = 1 << Z_LOG2_BAD;
    r_mid = M_B_BAD / 2;
    foreach (img[i]) img[i] = 32'h0;
    for (int j = 0; j < K_B_BAD; j++) begin
      rows_of[j].push_back(j % M_B_BAD);
      shift_of[j][j%M_B_BAD] = (5 * j + 3) % z;
    end
    rows_of[K_B_BAD] = '{0, r_mid, M_B_BAD - 1};
    shift_of[K_B_BAD][0] = 1;
    shift_of[K_B_BAD][r_mid] = 0;
    shift_of[K_B_BAD][M_B_BAD-1] = 1;
    for (int t = 1; t < M_B_BAD; t++) begin
      rows_of[K_B_BAD+t] = '{t - 1, t};
      shift_of[K_B_BAD+t][t-1] = 0;
      shift_of[K_B_BAD+t][t] = 0;
    end
    n_col = 0;
    for (int j = 0; j < N_B_BAD; j++) begin
      foreach (rows_of[j][q]) begin
        int r;
        r = rows_of[j][q];
        img[CTAB_COL_BASE+n_col] = {
          (q == rows_of[j].size() - 1), 7'd0, 10'(j), 6'(r), 8'(shift_of[j][r])
        };
        n_col++;
      end
    end
    n_row = 0;
    for (int i = 0; i < M_B_BAD; i++) begin
      int lane[2][$];
      int n_pair;
      for (int j = 0; j < N_B_BAD; j++)
      if (shift_of[j].exists(i)) lane[(CPC==2)?j%2 : 0].push_back(j);
      n_pair = (lane[0].size() > lane[1].size()) ? lane[0].size() : lane[1].size();
      for (int p = 0; p < n_pair; p++) begin
        for (int l = 0; l < CPC; l++) begin
          logic [31:0] e;
          e = 32'h0;
          if (p < lane[l].size()) begin
            e[7:0]  = 8'(shift_of[lane[l][p]][i]);
            e[17:8] = 10'(lane[l][p]);
            e[30]   = 1'b1;
          end
          e[31] = (p == n_pair - 1) && (l == CPC - 1);
          img[CTAB_ROW_BASE+n_row] = e;
          n_row++;
        end
      end
    end
    img[0] = {6'd0, 10'(N_B_BAD), 8'(M_B_BAD), 4'd0, 4'(Z_LOG2_BAD)};
    img[1] = {4'd0, 12'(n_col), 6'd0, 10'(K_B_BAD)};
    img[2] = {20'd0, 12'(n_row)};
  endfunction

  // CTAB_STATUS: no code busy, the codes in loaded loaded and no other.
  task check_status(string what, logic [3:0] loaded, output logic [31:0] v);
    env.wait_cycles(4);
    env.fw.rd(R_CTAB_STATUS, v);
    if (v[3:0] !== 4'h0 || v[11:8] !== loaded)
      fail($sformatf(
           "%s: CTAB_STATUS %08h: busy %b, loaded %b; expected busy 0000, loaded %b",
           what,
           v,
           v[3:0],
           v[11:8],
           loaded
           ));
  endtask

  virtual task body();
    logic [31:0] img[CTAB_WORDS];
    logic [31:0] v;
    logic [3:0] all;
    int cb;
    int die;
    int row_a;
    int row_bad;
    int n_rd0;
    bnf_desc p;
    bnf_desc bad[2];
    bnf_desc good[2];
    env.set_array_times(T_R, 2500, 3000);
    env.err.mode = ERR_ZERO;
    env.fw.cw_per_page = 2;
    env.mem.ready_pct = plusarg_int("READY_PCT", 80);
    init_env();
    if (failed()) return;
    cb = NUM_CODES - 1;
    all = 4'((1 << NUM_CODES) - 1);
    die = env.rng.range(0, NUM_DIES - 1);
    row_a = env.make_row(30, env.rng.range(0, 255));
    row_bad = env.make_row(32, env.rng.range(0, 255));
    p = env.new_program(RING_HOST_WR, die, row_a);
    run_one(p);
    if (failed()) return;
    build_image(img);
    bnf_report::info(1, name, $sformatf(
                     "code %0d: Z %0d, M_b %0d, N_b %0d, %0d column and %0d row entries",
                     cb,
                     1 << Z_LOG2_BAD,
                     M_B_BAD,
                     N_B_BAD,
                     img[1][27:16],
                     img[2][11:0]
                     ));
    env.fw.write_code_image(cb, img);
    // The code is not usable: the reference model predicts INVALID for its commands.
    env.fw.code_loaded[cb] = 1'b0;
    check_status($sformatf("code %0d with M_b %0d written", cb, M_B_BAD), all & ~(4'b1 << cb), v);
    if (failed()) return;
    $display("MEASURE %s CTAB_STATUS %08h after the image of M_b %0d", name, v, M_B_BAD);
    if (v[15:12] !== 4'(1 << cb))
      fail($sformatf("CTAB_STATUS %08h: rejected %b, expected %b", v, v[15:12], 4'(1 << cb)));
    if (failed()) return;
    // Its read and program, and a read and a program of code 0, on one die at once.
    n_rd0   = env.dies[die].read_log.size();
    bad[0]  = env.new_read(RING_HOST_RD, die, row_a, 0, env.fw.cw_per_page, cb);
    bad[1]  = env.new_program(RING_HOST_WR, die, row_bad, cb);
    good[0] = env.new_read(RING_HOST_RD, die, row_a, 0, env.fw.cw_per_page);
    good[1] = env.new_program(RING_HOST_WR, die, env.make_row(34, 0));
    env.submit(bad[0]);
    env.submit(bad[1]);
    env.submit(good[0]);
    env.submit(good[1]);
    wait_all(200_000);
    if (failed()) return;
    foreach (bad[i]) begin
      int lat;
      lat = int'(env.cpl_of[int'(bad[i].cid)].cycle) - int'(bad[i].submit_cycle);
      $display("MEASURE %s %s of code %0d completed %0d core cycles after submission", name,
               (i == 0) ? "read" : "program", cb, lat);
      if (lat > INVALID_CYCLES)
        fail($sformatf(
             "%s completed %0d cycles after submission, expected at most %0d",
             bad[i].sprint(),
             lat,
             INVALID_CYCLES
             ));
    end
    // One array read since the image: the read of code 0 (the INVALID read reaches no die).
    if (env.dies[die].read_log.size() - n_rd0 != 1)
      fail($sformatf(
           "die %0d: %0d array reads, expected one (the read of code 0)",
           die,
           env.dies[die].read_log.size() - n_rd0
           ));
    if (env.dies[die].is_programmed(row_bad))
      fail($sformatf("die %0d: page %05h of the program of code %0d was written", die, row_bad, cb
           ));
    if (failed()) return;
    // The code's own image loads as before.
    env.fw.load_code(cb, env.fw.code_path(cb));
    check_status($sformatf("code %0d reloaded with its own image", cb), all, v);
    if (failed()) return;
    if (v[15:12] !== 4'h0)
      fail($sformatf("CTAB_STATUS %08h: rejected %b after the reload, expected 0000", v, v[15:12]));
    p = env.new_program(RING_HOST_WR, die, env.make_row(36, 0), cb);
    run_one(p);
    if (failed()) return;
    p = env.new_read(RING_HOST_RD, die, env.make_row(36, 0), 0, env.fw.cw_per_page, cb);
    run_one(p);
    if (failed()) return;
    if (env.sb.n_sectors_checked != 2 * env.fw.cw_per_page)
      fail($sformatf(
           "%0d sectors checked in host memory, expected %0d",
           env.sb.n_sectors_checked,
           2 * env.fw.cw_per_page
           ));
  endtask

endclass
