// bnf_firmware: the firmware-like layer: what the host software does with the block.
//
// It owns the host-memory layout of the rings, writes every setting it programs (the reference
// model reads them from here), loads the code tables from dv/tests/cases/codes_<cfg>_<n>.hex
// through CTAB_SEL / CTAB_DATA (entries first, header word 0 last), writes descriptors into
// the submission rings and rings the doorbells, and collects completion entries by their
// phase bit (polling, or woken by irq_cmpl), returning CQ_HEAD. It also reads the error log
// and checks the registers' reset values.
class bnf_firmware;

  // Reset values derived from the configuration
  localparam logic [31:0] BUF_SLOTS_DIV4 = BUF_SLOTS / 4;
  localparam logic [31:0] POOL_MIN_B = BUF_SLOTS / 4;
  localparam logic [31:0] TAG_RESV0 = NUM_TAGS / 8;
  localparam int OSET_DEFAULT_FW = 15;  // offset set of the die's power-on read offset

  bnf_apb_driver                 apb;
  bnf_axi_mem                    mem;
  virtual bnf_ctl_if             ctl;
  string                         cases_dir;
  string                         cfg_name;

  // Host memory layout
  longint unsigned               sq_base          [NUM_RINGS];
  int                            sq_size          [NUM_RINGS];
  longint unsigned               cq_base;
  int                            cq_size;

  // Ring state
  int                            sq_tail          [NUM_RINGS];
  int                            sq_head          [NUM_RINGS];
  int                            cq_head;
  bit                            cq_phase;
  std::mailbox #(bnf_cpl)        cpl_mb;
  bit                            use_irq;
  int                            poll_interval;
  bit                            paused;
  bit                            initialized;
  int unsigned                   n_cpl;

  // Settings written by init() (the Registers page's reset values unless a test changes them)
  bit                            rand_en;
  logic                   [22:0] rand_seed;
  int                            cw_per_page;
  int                            pool_read_min;
  int                            coal_count;
  int                            coal_timeout;
  logic                   [31:0] err_mask;
  bit                            mp_en;
  bit                            cache_en;
  bit                            susp_en;
  int                            pair_hold;
  int                            t_wb             [   NUM_CH];
  int                            t_whr            [   NUM_CH];
  int                            t_adl            [   NUM_CH];
  int                            t_ccs            [   NUM_CH];
  int                            t_rhw            [   NUM_CH];
  int                            t_rr             [   NUM_CH];
  int                            t_feat           [   NUM_CH];
  int                            t_rst            [   NUM_CH];
  int                            t_susp           [   NUM_CH];
  bit                            poll_mode        [   NUM_CH];
  int                            poll_interval_reg[   NUM_CH];
  int                            to_read;
  int                            to_prog;
  int                            to_erase;
  int                            to_other;
  int                            retry_max;
  // Codec settings (the values the reference model is also given)
  int                            bf_max_iter;
  int                            bf_thr_w         [        3];
  int                            bf_thr_t         [        4];
  int                            ms_max_iter;
  int                            ms_offset;
  int                            ms_hard_mag;
  int                            ms_soft_mag      [        4];
  int                            soft_llr         [        8];
  int                            retry_steps;
  int                            soft_set         [        3];
  logic                   [31:0] retry_set        [        8];
  // Read-level tracking: sweep list and control (the reference model is also given them)
  logic                   [31:0] rlt_set          [        8];
  int                            rlt_num;
  bit                            rlt_tie_hi;
  bit                            rlt_trk_en;
  bit                            rlt_retry_upd;
  bit                            code_loaded      [        4];
  // XOR_CTRL xor_en (Cross-die XOR parity)
  bit                            xor_en;
  int                            ncodes;

  function new(bnf_apb_driver apb, bnf_axi_mem mem, virtual bnf_ctl_if ctl, string cfg_name);
    this.apb      = apb;
    this.mem      = mem;
    this.ctl      = ctl;
    this.cfg_name = cfg_name;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    for (int r = 0; r < NUM_RINGS; r++) begin
      sq_base[r] = 64'h0000_1000_0000 + 64'h10_0000 * r;
      sq_size[r] = (NUM_TAGS >= 64) ? 128 : 16;
    end
    cq_base       = 64'h0000_1100_0000;
    cq_size       = (NUM_TAGS >= 64) ? 256 : 32;
    cpl_mb        = new();
    use_irq       = 1'b0;
    poll_interval = 40;
    paused        = 1'b1;
    cq_phase      = 1'b1;
    ncodes        = NUM_CODES;
    set_defaults();
  endfunction

  // The specification's reset values, and the codec defaults of the reference model.
  function void set_defaults();
    rand_en = 1'b1;
    rand_seed = 23'h5A5A5A;
    cw_per_page = 8;
    pool_read_min = BUF_SLOTS / 4;
    coal_count = 1;
    coal_timeout = 0;
    err_mask = 32'h0;
    mp_en = 1'b1;
    cache_en = 1'b1;
    susp_en = 1'b1;
    pair_hold = 16384;
    for (int c = 0; c < NUM_CH; c++) begin
      t_wb[c] = 20;
      t_whr[c] = 24;
      t_adl[c] = 60;
      t_ccs[c] = 60;
      t_rhw[c] = 40;
      t_rr[c] = 8;
      t_feat[c] = 200;
      t_rst[c] = 1000;
      t_susp[c] = 400;
      poll_mode[c] = 1'b0;
      poll_interval_reg[c] = 64;
    end
    to_read = 64;
    to_prog = 1024;
    to_erase = 4096;
    to_other = 64;
    retry_max = 2;
    // "LDPC codec: formats and algorithms", "Default settings"
    bf_max_iter = 12;
    bf_thr_w = '{48, 16, 10};
    bf_thr_t = '{4, 3, 3, 2};
    ms_max_iter = 20;
    ms_offset = 1;
    ms_hard_mag = 8;
    ms_soft_mag = '{1, 2, 5, 10};
    soft_llr = '{3, 4, 0, 4, 1, 5, 0, 7};
    retry_steps = 4;
    // Offset sets (Registers, RETRY_SET and RETRY_LADDER): the ladder moves the read offset by
    // -1, +1, -2, +2 (sets 0 .. 3; sets 4 .. 7 hold -3, +3, -4, +4); the soft step reads at the
    // centre (set 15, the die's default), the lower (set 0) and the higher reference (set 1),
    // the order the default SOFT_LLR table expects.
    soft_set = '{OSET_DEFAULT_FW, 0, 1};
    retry_set = '{32'hFF, 32'h01, 32'hFE, 32'h02, 32'hFD, 32'h03, 32'hFC, 32'h04};
    for (int k = 0; k < 8; k++) rlt_set[k] = rlt_set_reset(k);
    rlt_num       = 8;
    rlt_tie_hi    = 1'b0;
    rlt_trk_en    = 1'b0;
    rlt_retry_upd = 1'b0;
    foreach (code_loaded[i]) code_loaded[i] = 1'b0;
    xor_en = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register access
  // ------------------------------------------------------------------------------------------
  task wr(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    bit err;
    apb.write(addr, data, strb, err);
    if (err) bnf_report::error("fw", $sformatf("write %08h to %04h answered PSLVERR", data, addr));
  endtask

  task rd(logic [15:0] addr, output logic [31:0] data);
    bit err;
    apb.read(addr, data, err);
    if (err) bnf_report::error("fw", $sformatf("read of %04h answered PSLVERR", addr));
  endtask

  function logic [15:0] ch_reg(int c, logic [15:0] off);
    return R_CH_BASE + R_CH_STRIDE * c[15:0] + off;
  endfunction

  function logic [15:0] sq_reg(int r, logic [15:0] off);
    return R_SQ_BASE + R_SQ_STRIDE * r[15:0] + off;
  endfunction

  // Reads every register whose reset value the specification gives; returns the mismatches.
  task check_defaults(ref string bad[$]);
    typedef struct {
      logic [15:0] addr;
      logic [31:0] mask;
      logic [31:0] value;
      string       name;
    } exp_t;
    exp_t e[$];
    logic [31:0] v;
    e.push_back('{R_ID, 32'hFFFF_FFFF, 32'h424E_4643, "ID"});
    e.push_back('{R_VERSION, 32'hFFFF_FFFF, 32'h0001_0000, "VERSION"});
    e.push_back('{R_CONFIG0, 32'hFFFF_FFFF,
                {CPC[3:0], NUM_BF[3:0], AXI_SB[7:0], NUM_TAGS[7:0], DIES_PER_CH[3:0], NUM_CH[3:0]},
                "CONFIG0"});
    e.push_back('{R_CONFIG1, 32'hFFFF_FFFF,
                {BUF_SLOTS_DIV4[7:0], BC_MAX[11:0], NUM_CODES[3:0], Z_MAX[7:0]}, "CONFIG1"});
    e.push_back('{R_CTRL, 32'h0000_0003, 32'h0000_0002, "CTRL"});
    e.push_back('{R_RAND_SEED, 32'h007F_FFFF, 32'h005A_5A5A, "RAND_SEED"});
    e.push_back('{R_PAGE_CFG, 32'h0000_000F, 32'h0000_0008, "PAGE_CFG"});
    // POOL[23:16], the free slot count, grows while the free list fills after reset; it is
    // checked once the block is idle (pool_free()).
    e.push_back('{R_POOL, 32'h0000_00FF, {24'h0, POOL_MIN_B[7:0]}, "POOL"});
    for (int r = 0; r < NUM_RINGS; r++) begin
      e.push_back('{sq_reg(r, SQ_BASE_LO), 32'hFFFF_FFFF, 32'h0, $sformatf("SQ%0d_BASE_LO", r)});
      e.push_back('{sq_reg(r, SQ_BASE_HI), 32'hFFFF_FFFF, 32'h0, $sformatf("SQ%0d_BASE_HI", r)});
      e.push_back('{sq_reg(r, SQ_SIZE), 32'h0000_FFFF, 32'h0, $sformatf("SQ%0d_SIZE", r)});
      e.push_back('{sq_reg(r, SQ_HEAD), 32'h0000_FFFF, 32'h0, $sformatf("SQ%0d_HEAD", r)});
      e.push_back('{sq_reg(r, SQ_TAIL), 32'h0000_FFFF, 32'h0, $sformatf("SQ%0d_TAIL", r)});
      e.push_back('{sq_reg(r, SQ_ARB), 32'h00FF_00FF,
                  (r == 0) ? {8'h0, TAG_RESV0[7:0], 8'h0, 8'd8} : 32'h0000_0002,
                  $sformatf("SQ%0d_ARB", r)});
    end
    e.push_back('{R_CQ_BASE_LO, 32'hFFFF_FFFF, 32'h0, "CQ_BASE_LO"});
    e.push_back('{R_CQ_BASE_HI, 32'hFFFF_FFFF, 32'h0, "CQ_BASE_HI"});
    e.push_back('{R_CQ_SIZE, 32'h0000_FFFF, 32'h0, "CQ_SIZE"});
    e.push_back('{R_CQ_TAIL, 32'hFFFF_FFFF, 32'h0001_0000, "CQ_TAIL (tail 0, phase 1)"});
    e.push_back('{R_ABORT_STATUS, 32'h0000_0003, 32'h0, "ABORT_STATUS"});
    e.push_back('{R_IRQ_STATUS, 32'h0000_0001, 32'h0, "IRQ_STATUS"});
    e.push_back('{R_CMPL_COAL, 32'hFFFF_00FF, 32'h0000_0001, "CMPL_COAL"});
    e.push_back('{R_ERR_STATUS, 32'h0000_0FFF, 32'h0, "ERR_STATUS"});
    e.push_back('{R_ERR_MASK, 32'h0000_0FFF, 32'h0, "ERR_MASK"});
    e.push_back('{R_SCHED_CTRL, 32'hFFFF_0007, 32'h4000_0007, "SCHED_CTRL"});
    e.push_back('{R_AGE_LIMIT, 32'h0000_FFFF, 32'd2048, "AGE_LIMIT"});
    e.push_back('{R_SUSP_LIMIT, 32'hFFFF_00FF, {16'd1024, 16'd8}, "SUSP_LIMIT"});
    e.push_back('{R_TO_READ_PROG, 32'hFFFF_FFFF, {16'd1024, 16'd64}, "TO_READ_PROG"});
    e.push_back('{R_TO_ERASE_OTHER, 32'hFFFF_FFFF, {16'd64, 16'd4096}, "TO_ERASE_OTHER"});
    e.push_back('{R_RETRY, 32'h0000_000F, 32'd2, "RETRY"});
    e.push_back('{R_VENDOR_OPC, 32'h07FF_FFFF, 32'h0289_D284, "VENDOR_OPC"});
    for (int c = 0; c < NUM_CH; c++) begin
      e.push_back('{ch_reg(c, CH_TIMING0), 32'hFFFF_FFFF, {8'd60, 8'd60, 8'd24, 8'd20},
                  $sformatf("CH%0d_TIMING0", c)});
      e.push_back('{ch_reg(c, CH_TIMING1), 32'hFFFF_FFFF, {16'd200, 8'd8, 8'd40},
                  $sformatf("CH%0d_TIMING1", c)});
      e.push_back('{ch_reg(c, CH_TIMING2), 32'hFFFF_FFFF, {16'd400, 16'd1000},
                  $sformatf("CH%0d_TIMING2", c)});
      e.push_back('{ch_reg(c, CH_CTRL), 32'hFFFF_0001, {16'd64, 16'd0}, $sformatf("CH%0d_CTRL", c)
                  });
    end
    e.push_back('{R_RETRY_LADDER, 32'h000F_FF0F, 32'h0001_0F04, "RETRY_LADDER"});
    for (int k = 0; k < 8; k++)
      e.push_back('{R_RETRY_SET + 16'(4 * k), 32'hFFFF_FFFF, retry_set_reset(k),
                  $sformatf("RETRY_SET%0d", k)});
    e.push_back('{R_RLT_CTRL, 32'h0000_007F, 32'h0000_0008, "RLT_CTRL"});
    e.push_back('{R_RLT_TRK_SEL, 32'h0000_0FFF, 32'h0, "RLT_TRK_SEL"});
    e.push_back('{R_RLT_TRK, 32'h0000_000F, 32'h0, "RLT_TRK"});
    for (int k = 0; k < 8; k++)
      e.push_back('{R_RLT_SET + 16'(4 * k), 32'hFFFF_FFFF, rlt_set_reset(k),
                  $sformatf("RLT_SET%0d", k)});
    e.push_back('{R_BF_CTRL, 32'h0000_003F, 32'd12, "BF_CTRL"});
    e.push_back('{R_BF_THR_W01, 32'hFFFF_FFFF, {16'd16, 16'd48}, "BF_THR_W01"});
    e.push_back('{R_BF_THR_W2, 32'h0000_FFFF, 32'd10, "BF_THR_W2"});
    e.push_back('{R_BF_THR_T, 32'h0000_0FFF, 32'h0000_04DC, "BF_THR_T"});
    e.push_back('{R_MS_CTRL, 32'h007F_073F, 32'h0008_0114, "MS_CTRL"});
    e.push_back('{R_MS_SOFT_MAG, 32'h0FFF_FFFF, 32'h0141_4101, "MS_SOFT_MAG"});
    e.push_back('{R_SOFT_LLR, 32'h00FF_FFFF, 32'h00E2_9823, "SOFT_LLR"});
    e.push_back('{R_CQ_HEAD, 32'h0000_FFFF, 32'h0, "CQ_HEAD"});
    e.push_back('{R_CTAB_STATUS, 32'h0000_0F0F, 32'h0, "CTAB_STATUS"});
    e.push_back('{R_LOG_COUNT, 32'h0000_001F, 32'h0, "LOG_COUNT"});
    for (int c = 0; c < NUM_CH; c++)
      e.push_back('{R_PHY_WORDS + 16'(4 * c), 32'hFFFF_FFFF, 32'h0, $sformatf("PHY_WORDS%0d", c)});
    for (int t = 0; t < 4; t++)
      e.push_back('{R_DEC_TIER + 16'(4 * t), 32'hFFFF_FFFF, 32'h0, $sformatf("DEC_TIER%0d", t)});
    e.push_back('{R_DEC_UNCORR, 32'hFFFF_FFFF, 32'h0, "DEC_UNCORR"});
    for (int d = 0; d < NUM_DIES; d++)
      e.push_back('{R_DIE_ERR + 16'(4 * d), 32'hFFFF_FFFF, 32'h0, $sformatf("DIE_ERR%0d", d)});
    foreach (e[i]) begin
      rd(e[i].addr, v);
      if ((v & e[i].mask) !== (e[i].value & e[i].mask))
        bad.push_back($sformatf(
                      "%s (%04h) reads %08h, expected %08h under mask %08h",
                      e[i].name,
                      e[i].addr,
                      v,
                      e[i].value,
                      e[i].mask
                      ));
    end
  endtask

  // Reset value of RETRY_SET[k]: -1, +1, -2, +2, -3, +3, -4, +4 in the first byte.
  function logic [31:0] retry_set_reset(int k);
    logic [7:0] step;
    step = 8'((k >> 1) + 1);
    return {24'h0, (k % 2 == 0) ? -step : step};
  endfunction

  // Reset value of RLT_SET[k]: -4 .. +3 in the first byte.
  function logic [31:0] rlt_set_reset(int k);
    return {24'h0, 8'(k - 4)};
  endfunction

  // Read-level tracking: writes the sweep list and RLT_CTRL from the fields above.
  task rlt_setup();
    for (int k = 0; k < 8; k++) wr(R_RLT_SET + 16'(4 * k), rlt_set[k]);
    wr(R_RLT_CTRL, {25'd0, rlt_retry_upd, rlt_trk_en, rlt_tie_hi, 4'(rlt_num)});
  endtask

  // One tracked-offset entry through RLT_TRK_SEL and RLT_TRK: set {trk, idx}, or read it.
  task rlt_set_entry(int die, int grp, bit trk, int idx);
    wr(R_RLT_TRK_SEL, {20'd0, 4'(grp), 8'(die)});
    wr(R_RLT_TRK, {28'd0, trk, 3'(idx)});
  endtask

  task rlt_get_entry(int die, int grp, output bit trk, output int idx);
    logic [31:0] v;
    wr(R_RLT_TRK_SEL, {20'd0, 4'(grp), 8'(die)});
    // The entry reaches RLT_TRK three cycles after the selection at the earliest: two reads of
    // the selection come between.
    rd(R_RLT_TRK_SEL, v);
    rd(R_RLT_TRK_SEL, v);
    rd(R_RLT_TRK, v);
    trk = v[3];
    idx = int'(v[2:0]);
  endtask

  // Free slot count (POOL[23:16]).
  task pool_free(output int n);
    logic [31:0] v;
    rd(R_POOL, v);
    n = int'(v[23:16]);
  endtask

  // Register images of the codec settings
  function logic [31:0] v_bf_thr_w01();
    return {bf_thr_w[1][15:0], bf_thr_w[0][15:0]};
  endfunction
  function logic [31:0] v_bf_thr_t();
    return {20'd0, bf_thr_t[3][2:0], bf_thr_t[2][2:0], bf_thr_t[1][2:0], bf_thr_t[0][2:0]};
  endfunction
  function logic [31:0] v_ms_ctrl();
    return {9'd0, ms_hard_mag[6:0], 5'd0, ms_offset[2:0], 2'd0, ms_max_iter[5:0]};
  endfunction
  function logic [31:0] v_ms_soft_mag();
    return {
      4'd0, ms_soft_mag[3][6:0], ms_soft_mag[2][6:0], ms_soft_mag[1][6:0], ms_soft_mag[0][6:0]
    };
  endfunction
  function logic [31:0] v_soft_llr();
    logic [31:0] v;
    v = 32'h0;
    for (int t = 0; t < 8; t++) v[3*t+:3] = soft_llr[t][2:0];
    return v;
  endfunction
  function logic [31:0] v_retry_ladder();
    return {12'd0, soft_set[2][3:0], soft_set[1][3:0], soft_set[0][3:0], 4'd0, retry_steps[3:0]};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Set-up
  // ------------------------------------------------------------------------------------------
  task setup_rings();
    for (int r = 0; r < NUM_RINGS; r++) begin
      wr(sq_reg(r, SQ_BASE_LO), sq_base[r][31:0]);
      wr(sq_reg(r, SQ_BASE_HI), sq_base[r][63:32]);
      wr(sq_reg(r, SQ_SIZE), sq_size[r]);
      sq_tail[r] = 0;
      sq_head[r] = 0;
    end
    wr(R_CQ_BASE_LO, cq_base[31:0]);
    wr(R_CQ_BASE_HI, cq_base[63:32]);
    wr(R_CQ_SIZE, cq_size);
    cq_head  = 0;
    cq_phase = 1'b1;
    mem.fill(cq_base, 16 * cq_size, 8'h00);
  endtask

  task program_settings();
    wr(R_RAND_SEED, {9'd0, rand_seed});
    wr(R_PAGE_CFG, cw_per_page);
    wr(R_POOL, pool_read_min, 4'b0001);
    wr(R_CMPL_COAL, {coal_timeout[15:0], 8'd0, coal_count[7:0]});
    wr(R_ERR_MASK, err_mask);
    wr(R_SCHED_CTRL, {pair_hold[15:0], 13'd0, susp_en, cache_en, mp_en});
    wr(R_TO_READ_PROG, {to_prog[15:0], to_read[15:0]});
    wr(R_TO_ERASE_OTHER, {to_other[15:0], to_erase[15:0]});
    wr(R_RETRY, retry_max);
    for (int c = 0; c < NUM_CH; c++) begin
      wr(ch_reg(c, CH_TIMING0), {t_ccs[c][7:0], t_adl[c][7:0], t_whr[c][7:0], t_wb[c][7:0]});
      wr(ch_reg(c, CH_TIMING1), {t_feat[c][15:0], t_rr[c][7:0], t_rhw[c][7:0]});
      wr(ch_reg(c, CH_TIMING2), {t_susp[c][15:0], t_rst[c][15:0]});
      wr(ch_reg(c, CH_CTRL), {poll_interval_reg[c][15:0], 15'd0, poll_mode[c]});
    end
    wr(R_BF_CTRL, bf_max_iter);
    wr(R_BF_THR_W01, v_bf_thr_w01());
    wr(R_BF_THR_W2, bf_thr_w[2]);
    wr(R_BF_THR_T, v_bf_thr_t());
    wr(R_MS_CTRL, v_ms_ctrl());
    wr(R_MS_SOFT_MAG, v_ms_soft_mag());
    wr(R_SOFT_LLR, v_soft_llr());
    wr(R_RETRY_LADDER, v_retry_ladder());
    for (int k = 0; k < 8; k++) wr(R_RETRY_SET + 16'(4 * k), retry_set[k]);
  endtask

  // Reads the code image at path into img (words the file does not give are zero).
  function void read_code_image(string path, ref logic [31:0] img[CTAB_WORDS]);
    foreach (img[i]) img[i] = 32'h0;
    $readmemh(path, img);
  endfunction

  // Loads code c from its image: headers 1 and 2, the column-major and row-major entries, and
  // header word 0 last (a code becomes usable when word 0 is written after its entries).
  task load_code(int c, string path);
    logic [31:0] img[CTAB_WORDS];
    read_code_image(path, img);
    if (img[0][25:16] == 0 || img[1][27:16] == 0 || img[2][11:0] == 0) begin
      bnf_report::error("fw", $sformatf("code image %s: empty header", path));
      return;
    end
    load_code_image(c, img);
  endtask

  // Writes image img into code c in the order of load_code and checks the loaded flag
  // (CTAB_STATUS[11:8]) against expect_loaded: the caller's reading of the code-table rule (the
  // LDPC codec page, "Code structure"); a code the rule refuses is not loaded, and its commands
  // are invalid.
  task load_code_image(int c, const ref logic [31:0] img[CTAB_WORDS],
                       input bit expect_loaded = 1'b1);
    logic [31:0] st;
    write_code_image(c, img);
    rd(R_CTAB_STATUS, st);
    if (st[8+c] !== expect_loaded)
      bnf_report::error("fw", $sformatf(
                        "code %0d %s after its image (CTAB_STATUS %08h)",
                        c,
                        expect_loaded ? "not loaded" : "loaded",
                        st
                        ));
    code_loaded[c] = expect_loaded;
  endtask

  // Writes image img into code c in the driver's order: headers 1 and 2, the n_col
  // column-major and n_row row-major entries (counts from its headers), header word 0 last.
  task write_code_image(int c, const ref logic [31:0] img[CTAB_WORDS]);
    int n_col;
    int n_row;
    n_col = int'(img[1][27:16]);
    n_row = int'(img[2][11:0]);
    wr(R_CTAB_SEL, {3'd0, 13'd1, 14'd0, c[1:0]});
    wr(R_CTAB_DATA, img[1]);
    wr(R_CTAB_DATA, img[2]);
    wr(R_CTAB_SEL, {3'd0, 13'(CTAB_COL_BASE), 14'd0, c[1:0]});
    for (int i = 0; i < n_col; i++) wr(R_CTAB_DATA, img[CTAB_COL_BASE+i]);
    wr(R_CTAB_SEL, {3'd0, 13'(CTAB_ROW_BASE), 14'd0, c[1:0]});
    for (int i = 0; i < n_row; i++) wr(R_CTAB_DATA, img[CTAB_ROW_BASE+i]);
    wr(R_CTAB_SEL, {3'd0, 13'd0, 14'd0, c[1:0]});
    wr(R_CTAB_DATA, img[0]);
  endtask

  function string code_path(int c);
    return $sformatf("%s/codes_%s_%0d.hex", cases_dir, cfg_name, c);
  endfunction

  task load_codes();
    for (int c = 0; c < ncodes; c++) load_code(c, code_path(c));
  endtask

  task enable(bit on = 1'b1);
    wr(R_CTRL, {30'd0, rand_en, on});
  endtask

  // Everything a driver does after reset: settings, rings, code tables, then enable.
  task init();
    // The completion ring is cleared (setup_rings) before polling resumes: after a reset of
    // the block it still holds the entries of before, with the phase the poller expects.
    setup_rings();
    paused = 1'b0;
    program_settings();
    load_codes();
    // XOR_CTRL resets to 0; written only by a test that uses the XOR parity engine
    if (xor_en) wr(R_XOR_CTRL, 32'h1);
    enable(1'b1);
    initialized = 1'b1;
  endtask

  // XOR_CTRL xor_en (Cross-die XOR parity, "Registers"): descriptors with an XOR mode are
  // accepted; the reference model reads xor_en from here.
  task xor_enable(bit on);
    wr(R_XOR_CTRL, {31'h0, on});
    xor_en = on;
  endtask

  // XOR_CTX_STATE of context c.
  task xor_ctx_state(int c, output logic [31:0] v);
    rd(R_XOR_CTX_STATE + 16'(4 * c), v);
  endtask

  // After a reset of the block: the rings start again from slot 0.
  function void forget_state();
    for (int r = 0; r < NUM_RINGS; r++) begin
      sq_tail[r] = 0;
      sq_head[r] = 0;
    end
    cq_head  = 0;
    cq_phase = 1'b1;
    foreach (code_loaded[i]) code_loaded[i] = 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Submission
  // ------------------------------------------------------------------------------------------
  // Waits until ring r has a free slot and returns it (the descriptor is not written yet).
  task reserve(int r, output int slot);
    forever begin
      if ((sq_tail[r] + 1) % sq_size[r] != sq_head[r]) break;
      begin
        logic [31:0] v;
        rd(sq_reg(r, SQ_HEAD), v);
        sq_head[r] = int'(v[15:0]);
      end
      if ((sq_tail[r] + 1) % sq_size[r] != sq_head[r]) break;
      repeat (50) @(ctl.cb);
    end
    slot = sq_tail[r];
  endtask

  // Writes the descriptor into its reserved slot and rings the tail doorbell.
  task post(bnf_desc d);
    logic [31:0] w[16];
    longint unsigned a;
    d.pack(w);
    a = sq_base[d.ring] + 64 * d.slot;
    foreach (w[i]) mem.wr32(a + 4 * i, w[i]);
    sq_tail[d.ring] = (sq_tail[d.ring] + 1) % sq_size[d.ring];
    d.submit_cycle  = ctl.cycle;
    wr(sq_reg(d.ring, SQ_TAIL), sq_tail[d.ring]);
  endtask

  // ------------------------------------------------------------------------------------------
  // Completions
  // ------------------------------------------------------------------------------------------
  task cpl_loop();
    forever begin
      int n;
      if (use_irq) begin
        fork
          begin
            wait (ctl.irq_cmpl === 1'b1);
          end
          begin
            repeat (2000) @(ctl.cb);
          end
        join_any
        disable fork;
      end else begin
        repeat (poll_interval) @(ctl.cb);
      end
      if (paused) continue;
      n = 0;
      forever begin
        longint unsigned a;
        logic [31:0] w0;
        a  = cq_base + 16 * cq_head;
        w0 = mem.rd32(a);
        if (w0[24] !== cq_phase) break;
        begin
          bnf_cpl c;
          c = new();
          for (int i = 0; i < 4; i++) c.w[i] = mem.rd32(a + 4 * i);
          c.cq_index = cq_head;
          c.cycle = ctl.cycle;
          cpl_mb.put(c);
        end
        n++;
        n_cpl++;
        cq_head = (cq_head + 1) % cq_size;
        if (cq_head == 0) cq_phase = ~cq_phase;
      end
      if (n != 0 && !paused) wr(R_CQ_HEAD, cq_head);
      if (use_irq && ctl.irq_cmpl === 1'b1 && !paused) wr(R_IRQ_STATUS, 32'h1);
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Error log
  // ------------------------------------------------------------------------------------------
  task read_log(ref logic [127:0] recs[$]);
    logic [31:0] n;
    rd(R_LOG_COUNT, n);
    for (int i = 0; i < int'(n[4:0]); i++) begin
      logic [127:0] r;
      for (int k = 0; k < 4; k++) begin
        logic [31:0] v;
        rd(R_LOG_DATA0 + 16'(4 * k), v);
        r[32*k+:32] = v;
      end
      recs.push_back(r);
    end
  endtask

  // Reads the oldest record without removing it (LOG_DATA0 .. LOG_DATA2 only) and its last
  // word; only a read of LOG_DATA3 removes it (pop = 1). The Registers page, section Error log.
  task read_log_entry(bit pop, output logic [127:0] r);
    for (int k = 0; k < 3; k++) begin
      logic [31:0] v;
      rd(R_LOG_DATA0 + 16'(4 * k), v);
      r[32*k+:32] = v;
    end
    if (pop) begin
      logic [31:0] v;
      rd(R_LOG_DATA0 + 16'(12), v);
      r[127:96] = v;
    end else begin
      r[127:96] = 32'h0;
    end
  endtask

  // Entries held in the log (LOG_COUNT).
  task log_count(output int n);
    logic [31:0] v;
    rd(R_LOG_COUNT, v);
    n = int'(v[4:0]);
  endtask

  // Steps the consumer over a completion entry that the block lost to a completion-write
  // error (CQ_TAIL.sts_cq_lost counted it; its phase bit was never written), so the entries
  // after it are read. The caller knows the entry at the head is the lost one. The slot gets
  // the phase of this pass, so that it reads as old when the ring comes round again.
  task skip_lost_entry();
    longint unsigned a;
    logic [31:0] w0;
    a = cq_base + 16 * cq_head;
    w0 = mem.rd32(a);
    w0[24] = cq_phase;
    mem.wr32(a, w0);
    cq_head = (cq_head + 1) % cq_size;
    if (cq_head == 0) cq_phase = ~cq_phase;
    wr(R_CQ_HEAD, cq_head);
  endtask

  // CQ_TAIL.sts_cq_lost: completion entries lost to completion-write errors.
  task cq_lost(output int n);
    logic [31:0] v;
    rd(R_CQ_TAIL, v);
    n = int'(v[31:17]);
  endtask

  // CYCLES_LO, the core cycle count the error log time-stamps its records with.
  task cycles_lo(output logic [31:0] v);
    rd(R_CYCLES_LO, v);
  endtask

  // Requests the abort of command cid (ABORT) and waits until the request has left the
  // queue manager's pipeline (ABORT_STATUS.sts_abort_busy low); found returns
  // ABORT_STATUS.sts_abort_found.
  task abort_cmd(logic [15:0] cid, output bit found);
    logic [31:0] v;
    wr(R_ABORT, {16'h0, cid});
    for (int i = 0; i < 64; i++) begin
      rd(R_ABORT_STATUS, v);
      if (v[0] === 1'b0) break;
    end
    if (v[0] !== 1'b0) bnf_report::error("fw", "ABORT_STATUS busy 64 reads after an abort");
    found = v[1];
  endtask

endclass
