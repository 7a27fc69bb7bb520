// bnf_hs_test: directed smoke test of the host side (register file, AXI master, queue manager).
//
// Expected values are computed here from the specification (the Registers page, the
// Interfaces page): register reset values and access errors, the code-table window, ring
// fetch across a 4 KiB boundary, validation, piece tracking with status precedence and read
// summaries, out-of-order completions with phase and ring wrap, a fetch error, abort, a lost
// completion, the error log, per-die counters, interrupt coalescing, and DMA traffic through
// the AXI master.
class bnf_hs_test;


  // Register offsets (the Registers page)
  localparam logic [15:0] R_ID = 16'h0000;
  localparam logic [15:0] R_VERSION = 16'h0004;
  localparam logic [15:0] R_CONFIG0 = 16'h0008;
  localparam logic [15:0] R_CONFIG1 = 16'h000C;
  localparam logic [15:0] R_CTRL = 16'h0010;
  localparam logic [15:0] R_RAND_SEED = 16'h0014;
  localparam logic [15:0] R_PAGE_CFG = 16'h0018;
  localparam logic [15:0] R_SQ = 16'h0100;
  localparam logic [15:0] R_CQ_BASE_LO = 16'h0180;
  localparam logic [15:0] R_CQ_BASE_HI = 16'h0184;
  localparam logic [15:0] R_CQ_SIZE = 16'h0188;
  localparam logic [15:0] R_CQ_HEAD = 16'h018C;
  localparam logic [15:0] R_CQ_TAIL = 16'h0190;
  localparam logic [15:0] R_ABORT = 16'h01A0;
  localparam logic [15:0] R_ABORT_STATUS = 16'h01A4;
  localparam logic [15:0] R_IRQ_STATUS = 16'h0200;
  localparam logic [15:0] R_CMPL_COAL = 16'h0204;
  localparam logic [15:0] R_ERR_STATUS = 16'h0208;
  localparam logic [15:0] R_ERR_MASK = 16'h020C;
  localparam logic [15:0] R_BF_CTRL = 16'h0600;
  localparam logic [15:0] R_MS_CTRL = 16'h0610;
  localparam logic [15:0] R_CTAB_SEL = 16'h0640;
  localparam logic [15:0] R_CTAB_DATA = 16'h0644;
  localparam logic [15:0] R_CTAB_STATUS = 16'h0648;
  localparam logic [15:0] R_LOG_COUNT = 16'h0800;
  localparam logic [15:0] R_LOG_DATA0 = 16'h0804;
  localparam logic [15:0] R_PERF_CTRL = 16'h0900;
  localparam logic [15:0] R_CYCLES_LO = 16'h0904;
  localparam logic [15:0] R_PHY_WORDS = 16'h0910;
  localparam logic [15:0] R_DEC_TIER = 16'h0948;
  localparam logic [15:0] R_DIE_ERR = 16'h0A00;
  localparam logic [15:0] R_CH = 16'h1000;
  // Status codes (the Interfaces page)
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_INVALID = 8'h01;
  localparam logic [7:0] ST_FETCH_ERR = 8'h02;
  localparam logic [7:0] ST_PROG_FAIL = 8'h05;
  localparam logic [7:0] ST_ERASE_FAIL = 8'h06;
  localparam logic [7:0] ST_TIMEOUT = 8'h07;
  localparam logic [7:0] ST_UNCORR = 8'h08;
  localparam logic [7:0] ST_ABORTED = 8'h0A;
  localparam logic [7:0] ST_DIE_OFFLINE = 8'h0B;
  // Memory layout
  localparam longint CQ_BASE = 64'h0008_0000;
  localparam int CQ_SIZE = 8;
  localparam longint DATA_BASE = 64'h0010_0000;
  localparam longint META_BASE = 64'h0020_0000;
  localparam longint DMA_RD_BASE = 64'h0040_0000;
  localparam longint DMA_WR_BASE = 64'h0050_0000;

  typedef struct {
    int          ring;
    int          slot;
    logic [15:0] cid;
    logic [7:0]  status;
    logic [31:0] word1;
    logic [7:0]  mask;
    bit          sent;    // reaches the scheduler
    int          row;
    bit          done;
  } expect_t;

  bnf_hs_apb_drv          apb;
  bnf_hs_axi_mem          mem;
  bnf_hs_unit_stub        stub;
  bnf_hs_dma_req          dma;
  expect_t                exp_q          [$];
  longint                 sq_base        [4];
  int                     sq_size        [4];
  int                     sq_tail        [4];
  int                     cq_head;
  bit                     cq_phase;
  int unsigned            errors;
  string                  first_error;
  int unsigned            n_ctab;
  logic            [31:0] last_ctab;
  logic            [12:0] last_ctab_addr;
  int unsigned            n_irq_rise;
  int                     next_row;
  int                     cpl_latency;

  function new(bnf_hs_apb_drv apb, bnf_hs_axi_mem mem, bnf_hs_unit_stub stub, bnf_hs_dma_req dma);
    this.apb        = apb;
    this.mem        = mem;
    this.stub       = stub;
    this.dma        = dma;
    this.errors     = 0;
    this.cq_head    = 0;
    this.cq_phase   = 1'b1;
    this.n_ctab     = 0;
    this.next_row   = 20'h00100;
    this.n_irq_rise = 0;
  endfunction

  function automatic void fail(string msg);
    if (errors == 0) first_error = msg;
    errors++;
    $display("test error: %s", msg);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------------------------
  task automatic wr(logic [15:0] a, logic [31:0] d, logic [3:0] strb = 4'hF);
    bit err;
    apb.write(a, d, strb, err);
    if (err) fail($sformatf("write %h: unexpected pslverr", a));
  endtask

  task automatic rd(logic [15:0] a, output logic [31:0] d);
    bit err;
    apb.read(a, d, err);
    if (err) fail($sformatf("read %h: unexpected pslverr", a));
  endtask

  task automatic expect_rd(logic [15:0] a, logic [31:0] e, logic [31:0] m = 32'hFFFF_FFFF);
    logic [31:0] d;
    rd(a, d);
    if ((d & m) !== (e & m)) fail($sformatf("read %h = %h, expected %h (mask %h)", a, d, e, m));
  endtask

  task automatic expect_err(bit w, logic [15:0] a, string what);
    bit err;
    logic [31:0] d;
    if (w) apb.write(a, 32'hFFFF_FFFF, 4'hF, err);
    else apb.read(a, d, err);
    if (!err) fail($sformatf("%s at %h: no pslverr", what, a));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------------------------
  task automatic run_monitors();
    fork
      forever begin
        @(negedge stub.vif.clk);
        #0.2;
        if (stub.vif.ctab_wr_valid) begin
          n_ctab++;
          last_ctab = stub.vif.ctab_wr_data;
          last_ctab_addr = stub.vif.ctab_wr_addr;
        end
      end
      begin
        bit prev = 1'b0;
        forever begin
          @(negedge stub.vif.clk);
          #0.2;
          if (stub.vif.irq_cmpl && !prev) n_irq_rise++;
          prev = stub.vif.irq_cmpl;
        end
      end
    join_none
  endtask

  // ---------------------------------------------------------------------------------------------
  // Descriptors and expectations
  // ---------------------------------------------------------------------------------------------
  function automatic void put_desc(int ring, int slot, logic [31:0] w[16]);
    for (int i = 0; i < 16; i++) mem.wr32(sq_base[ring] + slot * 64 + i * 4, w[i]);
  endfunction

  // Builds a descriptor, its plan and its expected completion; returns the plan.
  function automatic bnf_hs_plan add_cmd(int ring, logic [7:0] opc, logic [15:0] cid, int die,
                                         int cws, int cwc, int code, bit valid, int idx);
    logic       [31:0] w   [16];
    bnf_hs_plan        p;
    expect_t           e;
    int                row;
    row = next_row;
    next_row += 20'h00101;
    foreach (w[i]) w[i] = 32'h0;
    w[0] = {cid, 8'h00, opc};
    w[1] = {8'(die), 4'h0, 20'(row)};
    w[2] = {8'h00, 8'h22, 6'd0, 2'(code), 4'(cwc), 1'b0, 3'(cws)};
    w[3] = 32'hA1B2C3D4;
    w[4] = 32'(DATA_BASE + idx * 64'h1000);
    w[5] = 32'h0;
    w[6] = 32'(META_BASE + idx * 64'h100);
    w[7] = 32'h0;
    put_desc(ring, sq_tail[ring], w);
    p = new();
    p.kind     = (opc == 8'h01) ? 4'd0 : (opc == 8'h02) ? 4'd1 : (opc == 8'h03) ? 4'd2 :
        4'(opc - 8'h01);
    p.die = die;
    p.cw_start = 3'(cws);
    p.cw_cnt = 4'(cwc);
    p.daddr = 48'(DATA_BASE + idx * 64'h1000);
    p.maddr = 48'(META_BASE + idx * 64'h100);
    stub.plans[row] = p;
    e.ring = ring;
    e.slot = sq_tail[ring];
    e.cid = cid;
    e.status = valid ? ST_OK : ST_INVALID;
    e.word1 = 32'h0;
    e.mask = 8'h0;
    e.sent = valid;
    e.row = row;
    e.done = 1'b0;
    exp_q.push_back(e);
    sq_tail[ring] = (sq_tail[ring] + 1) % sq_size[ring];
    return p;
  endfunction

  // Expected status after a piece report (the Interfaces page, Status codes precedence).
  function automatic int rank(logic [7:0] s);
    case (s)
      8'h0A:   return 11;
      8'h02:   return 10;
      8'h01:   return 9;
      8'h0B:   return 8;
      8'h07:   return 7;
      8'h09:   return 6;
      8'h05:   return 5;
      8'h06:   return 4;
      8'h03:   return 3;
      8'h04:   return 2;
      8'h00:   return 0;
      default: return 1;
    endcase
  endfunction

  // Fills the expected status, word 1 and mask of the last added command from its plan.
  function automatic void finish_expect(bnf_hs_plan p);
    int         k;
    logic [7:0] st;
    int         iter;
    int         tier;
    int         retry;
    int         flips;
    bit         crc;
    logic [7:0] mask;
    k  = exp_q.size() - 1;
    st = p.op_status;
    if (p.kind == 4'd0 && p.op_status != ST_OK) begin
      // No codeword reached the recovery controller: the read completes on its array result,
      // every codeword failed, no decode summary.
      exp_q[k].word1 = 32'h0;
      exp_q[k].mask  = 8'((9'h1 << p.cw_cnt) - 1);
    end else if (p.kind == 4'd0) begin
      iter  = 0;
      tier  = 0;
      retry = 0;
      flips = 0;
      crc   = 0;
      mask  = 0;
      for (int i = 0; i < p.cw_cnt; i++) begin
        if (rank(p.cw_status[i]) > rank(st)) st = p.cw_status[i];
        if (p.cw_iter[i] > iter) iter = p.cw_iter[i];
        if (p.cw_tier[i] != 7 && p.cw_tier[i] > tier) tier = p.cw_tier[i];
        if (p.cw_retry[i] > retry) retry = p.cw_retry[i];
        flips += p.cw_flips[i];
        crc |= p.cw_crc[i];
        if (p.cw_status[i] != ST_OK) mask[i] = 1'b1;
      end
      if (flips > 65535) flips = 65535;
      exp_q[k].word1 = {16'(flips), crc, 2'b00, 4'(retry), 3'(tier), 6'(iter)};
      exp_q[k].mask  = mask;
    end else begin
      exp_q[k].word1 = p.op_data;
    end
    exp_q[k].status = st;
  endfunction

  task automatic ring_doorbell(int ring);
    wr(R_SQ + 16'(ring * 32) + 16'h0C, 32'(sq_tail[ring]));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Completion consumer: polls the completion ring, checks each entry against the expectations
  // (matched by ring and slot), moves the head doorbell.
  // ---------------------------------------------------------------------------------------------
  task automatic consume(int n, int timeout_cycles);
    logic   [31:0] w0;
    logic   [31:0] w1;
    logic   [31:0] w2;
    logic   [31:0] w3;
    longint        a;
    int            got;
    int            k;
    int            waited;
    got = 0;
    waited = 0;
    while (got < n) begin
      a  = CQ_BASE + cq_head * 16;
      w0 = mem.rd32(a);
      if (w0[24] !== cq_phase) begin
        repeat (10) @(negedge stub.vif.clk);
        waited += 10;
        if (waited > timeout_cycles) begin
          fail($sformatf("completion %0d of %0d not written in time", got + 1, n));
          return;
        end
        continue;
      end
      w1 = mem.rd32(a + 4);
      w2 = mem.rd32(a + 8);
      w3 = mem.rd32(a + 12);
      k  = -1;
      foreach (exp_q[i]) begin
        if (k < 0 && !exp_q[i].done && exp_q[i].ring == int'(w0[26:25]) &&
            exp_q[i].slot == int'(w2[15:0])) begin
          k = i;
        end
      end
      if (k < 0) begin
        fail($sformatf("unexpected completion %h %h %h %h", w0, w1, w2, w3));
      end else begin
        exp_q[k].done = 1'b1;
        if (w0[15:0] !== exp_q[k].cid) fail($sformatf("slot %0d cid %h", w2[15:0], w0[15:0]));
        if (w0[23:16] !== exp_q[k].status) begin
          fail($sformatf("cid %h status %h, expected %h", w0[15:0], w0[23:16], exp_q[k].status));
        end
        if (w0[31:27] !== 5'd0 || w3[31:16] !== 16'd0) fail("completion reserved bits");
        if (w1 !== exp_q[k].word1) begin
          fail($sformatf("cid %h word1 %h, expected %h", w0[15:0], w1, exp_q[k].word1));
        end
        if (w2[31:24] !== exp_q[k].mask) fail($sformatf("cid %h mask %h", w0[15:0], w2[31:24]));
        if (int'(w3[15:0]) != (exp_q[k].slot + 1) % sq_size[exp_q[k].ring]) begin
          fail($sformatf("cid %h head after %0d", w0[15:0], w3[15:0]));
        end
        if (exp_q[k].sent) begin
          bnf_hs_plan p;
          p = stub.plans[exp_q[k].row];
          if (!p.seen) fail($sformatf("cid %h completed but never sent", w0[15:0]));
          else if (int'(w2[23:16]) != p.tag) fail($sformatf("cid %h tag %0d", w0[15:0], w2[23:16]));
        end else if (stub.plans.exists(exp_q[k].row) && stub.plans[exp_q[k].row].seen) begin
          fail($sformatf("cid %h invalid but sent to the scheduler", w0[15:0]));
        end
      end
      got++;
      cq_head = (cq_head + 1) % CQ_SIZE;
      if (cq_head == 0) cq_phase = !cq_phase;
      wr(R_CQ_HEAD, 32'(cq_head));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------------------------
  task automatic check_registers();
    logic [31:0] cfg0;
    logic [31:0] d;
    cfg0 = {4'(CPC), 4'(NUM_BF), 8'(AXI_DW / 8), 8'(NUM_TAGS), 4'(DIES_PER_CH), 4'(NUM_CH)};
    expect_rd(R_ID, 32'h424E_4643);
    expect_rd(R_VERSION, 32'h0001_0000);
    expect_rd(R_CONFIG0, cfg0);
    expect_rd(R_CONFIG1, {8'(BUF_SLOTS / 4), 12'(BC_MAX), 4'(NUM_CODES), 8'(Z_MAX)});
    expect_rd(R_CTRL, 32'h2);
    expect_rd(R_RAND_SEED, 32'h005A_5A5A);
    expect_rd(R_PAGE_CFG, 32'h8);
    expect_rd(R_SQ + 16'h14, {8'h0, 8'(NUM_TAGS / 8), 8'h0, 8'd8});
    expect_rd(R_SQ + 16'h34, {8'h0, 8'h0, 8'h0, 8'd2});
    expect_rd(R_CMPL_COAL, 32'h0000_0001);
    expect_rd(R_CH + 16'h0, {8'd60, 8'd60, 8'd24, 8'd20});
    expect_rd(R_CH + 16'h8, {16'd400, 16'd1000});
    expect_rd(R_BF_CTRL, 32'd12);
    expect_rd(R_MS_CTRL, {9'd0, 7'd8, 5'd0, 3'd1, 2'd0, 6'd20});
    // Access errors
    expect_err(1, R_ID, "write to a read-only register");
    expect_err(1, R_CQ_TAIL, "write to a read-only register");
    expect_err(0, 16'h0050, "read of an unmapped offset");
    expect_err(1, 16'h0050, "write to an unmapped offset");
    expect_err(0, 16'h0012, "misaligned read");
    expect_err(0, R_CH + 16'(NUM_CH * 16'h40), "read of a channel that does not exist");
    expect_err(0, R_PHY_WORDS + 16'(NUM_CH * 4), "read of a PHY counter that does not exist");
    expect_err(0, R_DIE_ERR + 16'(NUM_DIES * 4), "read of a die counter that does not exist");
    // Byte strobes: only byte 1 of RAND_SEED changes.
    wr(R_RAND_SEED, 32'h0012_3456, 4'b0010);
    expect_rd(R_RAND_SEED, 32'h005A_345A);
    wr(R_RAND_SEED, 32'h005A_5A5A);
    // Channel registers of the last channel are independent of channel 0.
    wr(R_CH + 16'((NUM_CH - 1) * 16'h40) + 16'h4, 32'h1234_0A0B);
    expect_rd(R_CH + 16'((NUM_CH - 1) * 16'h40) + 16'h4, 32'h1234_0A0B);
    expect_rd(R_CH + 16'h4, {16'd200, 8'd8, 8'd40});
    // Counters run and clear.
    rd(R_CYCLES_LO, d);
    if (d == 0) fail("CYCLES_LO does not count");
    wr(R_PERF_CTRL, 32'h1);
    rd(R_CYCLES_LO, d);
    if (d > 20) fail($sformatf("CYCLES_LO %0d after clear", d));
  endtask

  task automatic check_code_table();
    logic [31:0] d;
    bit err;
    int n0;
    n0 = n_ctab;
    wr(R_CTAB_SEL, {3'h0, 13'd5, 14'd0, 2'd0});
    wr(R_CTAB_DATA, 32'h1122_3344);
    // A CTAB_DATA write takes one wait state, in which it is decided; other accesses none.
    if (apb.last_waits != 1)
      fail($sformatf("CTAB_DATA write with %0d wait states, expected 1", apb.last_waits));
    expect_rd(R_CTAB_SEL, {3'h0, 13'd6, 14'd0, 2'd0});
    if (apb.last_waits != 0)
      fail($sformatf("CTAB_SEL read with %0d wait states, expected 0", apb.last_waits));
    if (n_ctab != n0 + 1 || last_ctab !== 32'h1122_3344) fail("code-table broadcast missing");
    expect_rd(R_CTAB_STATUS, 32'h0);
    // The highest word of the largest image (13-bit address).
    wr(R_CTAB_SEL, {3'h0, 13'd4735, 14'd0, 2'd0});
    wr(R_CTAB_DATA, 32'h5566_7788);
    repeat (2) @(negedge stub.vif.clk);
    if (last_ctab_addr !== 13'd4735) fail($sformatf("code-table address %0d", last_ctab_addr));
    // Words 1 and 2 of a code of Z = Z_MAX that carries the 2,080-byte information part
    // (k_b = 16,640 / Z) with m_b = 8 block rows and 64 row-major entries (the LDPC codec page,
    // "Code structure" and "Code-table image"), then header word 0 with m_b = 3, which the
    // code-table rule refuses (m_b below 4): the code is rejected, not loaded, and the word is
    // broadcast with n_b = 0. Then header word 0 with m_b = 8 and n_b = k_b + 8 loads code 0
    // and is broadcast as written.
    wr(R_CTAB_SEL, {3'h0, 13'd1, 14'd0, 2'd0});
    wr(R_CTAB_DATA, {22'd0, 10'(16640 / Z_MAX)});
    wr(R_CTAB_DATA, {20'd0, 12'd64});
    wr(R_CTAB_SEL, {3'h0, 13'd0, 14'd0, 2'd0});
    wr(R_CTAB_DATA, {6'd0, 10'(16640 / Z_MAX + 3), 8'd3, 4'd0, 4'($clog2(Z_MAX))});
    repeat (2) @(negedge stub.vif.clk);
    if (last_ctab_addr !== 13'd0 || last_ctab[25:16] !== 10'd0)
      fail($sformatf(
           "refused header word 0 broadcast at word %0d as %08h, expected n_b = 0",
           last_ctab_addr,
           last_ctab
           ));
    expect_rd(R_CTAB_STATUS, 32'h0000_1000);
    wr(R_CTAB_SEL, {3'h0, 13'd0, 14'd0, 2'd0});
    wr(R_CTAB_DATA, {6'd0, 10'(16640 / Z_MAX + 8), 8'd8, 4'd0, 4'($clog2(Z_MAX))});
    repeat (2) @(negedge stub.vif.clk);
    if (last_ctab !== {6'd0, 10'(16640 / Z_MAX + 8), 8'd8, 4'd0, 4'($clog2(Z_MAX))})
      fail($sformatf("header word 0 broadcast as %08h", last_ctab));
    expect_rd(R_CTAB_STATUS, 32'h0000_0100);
    // A write to a busy code is refused and flagged.
    stub.vif.code_busy <= '0;
    stub.vif.code_busy[NUM_CODES-1] <= 1'b1;
    wr(R_CTAB_SEL, {3'h0, 13'd0, 14'd0, 2'(NUM_CODES - 1)});
    n0 = n_ctab;
    apb.write(R_CTAB_DATA, 32'hDEAD_BEEF, 4'hF, err);
    if (!err) fail("code-table write to a busy code accepted");
    if (n_ctab != n0) fail("refused code-table write was broadcast");
    expect_rd(R_CTAB_SEL, {3'h0, 13'd0, 14'd0, 2'(NUM_CODES - 1)});
    expect_rd(R_CTAB_STATUS, 32'h0000_0100 | (32'h1 << (NUM_CODES - 1)));
    expect_rd(R_ERR_STATUS, 32'h200);
    wr(R_ERR_STATUS, 32'h200);
    expect_rd(R_ERR_STATUS, 32'h0);
    stub.vif.code_busy <= '0;
  endtask

  task automatic setup_rings();
    // Ring 0 starts 128 bytes below a 4 KiB boundary: its first bursts must split there.
    sq_base[0] = 64'h0000_0F80;
    sq_base[1] = 64'h0003_0000;
    sq_base[2] = 64'h0003_8000;
    sq_base[3] = 64'h0004_0000;
    sq_size[0] = 12;
    sq_size[1] = 4;
    sq_size[2] = 4;
    sq_size[3] = 6;
    for (int r = 0; r < 4; r++) begin
      sq_tail[r] = 0;
      wr(R_SQ + 16'(r * 32) + 16'h00, 32'(sq_base[r]));
      wr(R_SQ + 16'(r * 32) + 16'h04, 32'(sq_base[r] >> 32));
      wr(R_SQ + 16'(r * 32) + 16'h08, 32'(sq_size[r]));
    end
    wr(R_CQ_BASE_LO, 32'(CQ_BASE));
    wr(R_CQ_BASE_HI, 32'h0);
    wr(R_CQ_SIZE, 32'(CQ_SIZE));
    wr(R_CMPL_COAL, {16'd0, 8'd0, 8'd2});
    wr(R_CTRL, 32'h3);
  endtask

  task automatic start_dma_traffic();
    for (longint a = DMA_RD_BASE; a < DMA_RD_BASE + 64'h2000; a++) begin
      mem.mem[a] = dma_rd_pat(a);
    end
    for (int i = 0; i < 6; i++) begin
      dma.add_read(5 + i, DMA_RD_BASE + i * 64'h340, 16 - i);
      dma.add_write(11 + (i % 5), DMA_WR_BASE + i * 64'h400, 16 - 2 * i);
    end
  endtask

  task automatic check_dma_traffic();
    int exp_beats;
    exp_beats = 0;
    for (int i = 0; i < 6; i++) exp_beats += 16 - i;
    if (dma.n_r_beats != exp_beats) fail($sformatf("DMA read beats %0d", dma.n_r_beats));
    if (dma.n_b != 6) fail($sformatf("DMA write responses %0d", dma.n_b));
    for (int i = 0; i < 6; i++) begin
      for (int k = 0; k < (16 - 2 * i) * SW; k++) begin
        longint a = DMA_WR_BASE + i * 64'h400 + k;
        if (mem.rd8(a) != dma_wr_pat(a)) begin
          fail($sformatf("DMA write data at %h", a));
          break;
        end
      end
    end
  endtask

  task automatic submit_main();
    bnf_hs_plan p;
    // Ring 0: reads, three of them invalid, one held for the abort, two without data.
    p = add_cmd(0, 8'h01, 16'h0100, 3, 0, 2, 0, 1, 0);
    p.cw_tier[0] = 0;
    p.cw_iter[0] = 3;
    p.cw_flips[0] = 10;
    p.cw_retry[0] = 0;
    p.cw_tier[1] = 1;
    p.cw_iter[1] = 5;
    p.cw_flips[1] = 20;
    p.cw_retry[1] = 1;
    finish_expect(p);
    p = add_cmd(0, 8'h01, 16'h0101, 0, 2, 3, 0, 1, 1);
    p.cw_tier[0] = 2;
    p.cw_iter[0] = 9;
    p.cw_flips[0] = 65000;
    p.cw_retry[0] = 3;
    p.cw_status[1] = ST_UNCORR;
    p.cw_tier[1] = 3;
    p.cw_iter[1] = 20;
    p.cw_flips[1] = 900;
    p.cw_retry[1] = 4;
    p.cw_crc[1] = 1'b1;
    p.cw_tier[2] = 7;
    p.delay = 40;
    finish_expect(p);
    p = add_cmd(0, 8'h55, 16'h0102, 0, 0, 1, 0, 0, 2);
    p = add_cmd(0, 8'h01, 16'h0103, 0, 6, 3, 0, 0, 3);
    p = add_cmd(0, 8'h01, 16'h0104, 0, 0, 1, 1, 0, 4);
    p = add_cmd(0, 8'h01, 16'h0105, 1, 0, 1, 0, 1, 5);
    p.hold = 1'b1;
    exp_q[exp_q.size()-1].status = ST_ABORTED;
    exp_q[exp_q.size()-1].mask = 8'h01;
    exp_q[exp_q.size()-1].word1 = 32'h0;
    p = add_cmd(0, 8'h01, 16'h0106, 2, 7, 1, 0, 1, 6);
    p.cw_iter[0] = 1;
    finish_expect(p);
    // Reads that deliver no codeword: a time-out at the die, and an offline die.
    p = add_cmd(0, 8'h01, 16'h0107, 3, 1, 2, 0, 1, 14);
    p.op_status = ST_TIMEOUT;
    finish_expect(p);
    p = add_cmd(0, 8'h01, 16'h0108, 2, 0, 3, 0, 1, 15);
    p.op_status = ST_DIE_OFFLINE;
    finish_expect(p);
    // Ring 1: programs (one fails).
    p = add_cmd(1, 8'h02, 16'h0200, 3, 0, 8, 0, 1, 7);
    p.op_data = 32'h0000_00E0;
    finish_expect(p);
    p = add_cmd(1, 8'h02, 16'h0201, 2, 0, 8, 0, 1, 8);
    p.op_status = ST_PROG_FAIL;
    finish_expect(p);
    // Ring 2: a nonzero reserved word.
    p = add_cmd(2, 8'h03, 16'h0300, 0, 0, 0, 0, 0, 9);
    mem.wr32(sq_base[2] + 0 * 64 + 36, 32'h0000_0001);
    // Ring 3: erase fail, read ID, fetch error, get features time-out.
    p = add_cmd(3, 8'h03, 16'h0400, 1, 0, 0, 0, 1, 10);
    p.op_status = ST_ERASE_FAIL;
    finish_expect(p);
    p = add_cmd(3, 8'h05, 16'h0401, 0, 0, 0, 0, 1, 11);
    p.op_data = 32'h2CDA_9010;
    finish_expect(p);
    p = add_cmd(3, 8'h06, 16'h0402, 0, 0, 0, 0, 1, 12);
    mem.add_rd_err(sq_base[3] + 2 * 64, sq_base[3] + 3 * 64);
    exp_q[exp_q.size()-1].cid    = 16'hFFFF;
    exp_q[exp_q.size()-1].status = ST_FETCH_ERR;
    exp_q[exp_q.size()-1].sent   = 1'b0;
    p = add_cmd(3, 8'h07, 16'h0403, 3, 0, 0, 0, 1, 13);
    p.op_status = ST_TIMEOUT;
    p.op_data   = 32'h0;
    finish_expect(p);
    for (int r = 0; r < 4; r++) ring_doorbell(r);
  endtask

  task automatic do_abort();
    bnf_hs_plan        p;
    int                waited;
    logic       [31:0] d;
    int                n_ab;
    p = null;
    foreach (stub.plans[row]) begin
      if (stub.plans[row].hold) p = stub.plans[row];
    end
    waited = 0;
    while (!p.seen && waited < 5000) begin
      @(negedge stub.vif.clk);
      waited++;
    end
    if (!p.seen) begin
      fail("held read never reached the scheduler");
      return;
    end
    n_ab = stub.aborts.size();
    wr(R_ABORT, 32'h0000_0105);
    repeat (8) @(negedge stub.vif.clk);
    expect_rd(R_ABORT_STATUS, 32'h2);
    if (stub.aborts.size() != n_ab + 1 || stub.aborts[n_ab] != p.tag) begin
      fail("abort broadcast missing or for the wrong tag");
    end
    // Not found: no command with this id is outstanding.
    wr(R_ABORT, 32'h0000_7777);
    repeat (8) @(negedge stub.vif.clk);
    expect_rd(R_ABORT_STATUS, 32'h0);
    if (stub.aborts.size() != n_ab + 1) fail("abort of an unknown id was broadcast");
  endtask

  task automatic check_errors_and_log();
    logic [31:0] d;
    logic [31:0] rec      [4];
    int          n;
    logic [15:0] seen_cids[$];
    // ERR_STATUS: fetch error, uncorrectable, program/erase fail, time-out, die offline,
    // invalid.
    expect_rd(R_ERR_STATUS, 32'h8F1, 32'hFFF);
    if (!stub.vif.irq_err) fail("irq_err low with unmasked error bits");
    wr(R_ERR_MASK, 32'hFFF);
    repeat (3) @(negedge stub.vif.clk);
    if (stub.vif.irq_err) fail("irq_err high with every bit masked");
    wr(R_ERR_MASK, 32'h0);
    wr(R_ERR_STATUS, 32'hFFF);
    expect_rd(R_ERR_STATUS, 32'h0);
    repeat (3) @(negedge stub.vif.clk);
    if (stub.vif.irq_err) fail("irq_err high after the clear");
    // Log: one record per failed command.
    rd(R_LOG_COUNT, d);
    n = 0;
    foreach (exp_q[i]) if (exp_q[i].status != ST_OK) n++;
    if (d != n) fail($sformatf("LOG_COUNT %0d, expected %0d", d, n));
    for (int k = 0; k < int'(d); k++) begin
      for (int j = 0; j < 4; j++) rd(R_LOG_DATA0 + 16'(4 * j), rec[j]);
      seen_cids.push_back(rec[0][15:0]);
      begin
        int m = -1;
        foreach (exp_q[i]) if (m < 0 && exp_q[i].cid == rec[0][15:0]) m = i;
        if (m < 0) fail($sformatf("log record for unknown cid %h", rec[0][15:0]));
        else begin
          if (rec[0][23:16] !== exp_q[m].status) fail("log record status");
          if (rec[2][7:0] !== exp_q[m].mask) fail("log record failed mask");
          if (rec[1][29:28] !== 2'(exp_q[m].ring)) fail("log record ring");
          if (rec[2][31:22] !== 10'd0) fail("log record reserved bits");
          if (exp_q[m].cid == 16'h0101) begin
            if (rec[1][19:0] !== 20'(exp_q[m].row) || rec[1][27:20] !== 8'd0) fail("log row/die");
            if (rec[2][10:8] !== 3'd3 || rec[2][14:11] !== 4'd4 || rec[2][20:15] !== 6'd20 ||
                rec[2][21] !== 1'b1)
              fail($sformatf("log decode history %h", rec[2]));
          end
          if (rec[3] == 32'h0) fail("log record without a time stamp");
        end
      end
    end
    expect_rd(R_LOG_COUNT, 32'h0);
    // Per-die counters: die 0 uncorrectable, die 1 erase fail, die 2 program fail, die 3 two
    // time-outs (get features and a read).
    expect_rd(R_DIE_ERR + 16'd0, 32'h0001_0000);
    expect_rd(R_DIE_ERR + 16'd4, 32'h0000_0100);
    expect_rd(R_DIE_ERR + 16'd8, 32'h0000_0001);
    expect_rd(R_DIE_ERR + 16'd12, 32'h0200_0000);
    // SQ heads equal the tails.
    for (int r = 0; r < 4; r++) expect_rd(R_SQ + 16'(r * 32) + 16'h10, 32'(sq_tail[r]));
  endtask

  // Ring 2 (4 entries) wraps: two batches of erases, the second past the ring end.
  task automatic ring_wrap();
    bnf_hs_plan p;
    int n0;
    for (int b = 0; b < 2; b++) begin
      n0 = exp_q.size();
      for (int k = 0; k < 3; k++) begin
        p = add_cmd(2, 8'h03, 16'(16'h0310 + 16 * b + k), k, 0, 0, 0, 1, 20 + 3 * b + k);
        p.delay = 5 + 7 * k;
        finish_expect(p);
      end
      ring_doorbell(2);
      consume(exp_q.size() - n0, 5000);
    end
    expect_rd(R_SQ + 16'(2 * 32) + 16'h10, 32'(sq_tail[2]));
    if (sq_tail[2] != 3) fail($sformatf("ring 2 tail %0d after the wrap", sq_tail[2]));
  endtask

  // Latency from the array result of a lone command to its completion's AW on the AXI port,
  // with the memory model's ready fixed high.
  task automatic measure_latency();
    bnf_hs_plan p;
    int n0;
    mem.ready_pct = 100;
    n0 = exp_q.size();
    p = add_cmd(3, 8'h06, 16'h0600, 1, 0, 0, 0, 1, 30);
    p.op_data = 32'h0000_00E0;
    finish_expect(p);
    ring_doorbell(3);
    consume(1, 5000);
    cpl_latency = int'((mem.last_aw4_time - stub.last_sd_time) / 2.0);
    $display("%s: array result to completion AW: %0d cycles", TEST_NAME, cpl_latency);
    if (cpl_latency < 1 || cpl_latency > 20) fail($sformatf("completion latency %0d", cpl_latency));
    mem.ready_pct = 70;
  endtask

  // A completion write that fails: the entry is counted as lost and logged with the lost flag.
  task automatic lost_completion();
    bnf_hs_plan p;
    logic [31:0] d;
    logic [31:0] rec[4];
    int waited;
    mem.add_wr_err(CQ_BASE + cq_head * 16, CQ_BASE + cq_head * 16 + 16);
    p = add_cmd(3, 8'h06, 16'h0500, 0, 0, 0, 0, 1, 14);
    p.op_data = 32'h0000_00E0;
    finish_expect(p);
    ring_doorbell(3);
    waited = 0;
    d = 0;
    while (d[31:17] == 0 && waited < 200) begin
      rd(R_CQ_TAIL, d);
      waited++;
    end
    if (d[31:17] != 15'd1) fail("lost completion not counted");
    expect_rd(R_ERR_STATUS, 32'h8, 32'hFFF);
    expect_rd(R_LOG_COUNT, 32'h1);
    for (int j = 0; j < 4; j++) rd(R_LOG_DATA0 + 16'(4 * j), rec[j]);
    if (rec[0][15:0] !== 16'h0500 || rec[2][22] !== 1'b1) fail("lost-completion record");
  endtask

  task automatic run();
    logic [31:0] d;
    run_monitors();
    check_registers();
    check_code_table();
    setup_rings();
    start_dma_traffic();
    submit_main();
    fork
      do_abort();
    join_none
    consume(exp_q.size(), 20000);
    if (n_irq_rise == 0) fail("irq_cmpl never rose");
    rd(R_IRQ_STATUS, d);
    if (d[0] && !stub.vif.irq_cmpl) fail("IRQ_STATUS and irq_cmpl disagree");
    wr(R_IRQ_STATUS, 32'h1);
    repeat (2) @(negedge stub.vif.clk);
    if (stub.vif.irq_cmpl) fail("irq_cmpl high after the clear");
    foreach (exp_q[i]) if (!exp_q[i].done) fail($sformatf("cid %h not completed", exp_q[i].cid));
    if (stub.h2s_tags.size() != 2) fail($sformatf("%0d staging jobs", stub.h2s_tags.size()));
    else if (stub.h2s_daddr[0] != 48'(DATA_BASE + 7 * 64'h1000) ||
             stub.h2s_maddr[1] != 48'(META_BASE + 8 * 64'h100))
      fail("staging job addresses");
    check_errors_and_log();
    ring_wrap();
    measure_latency();
    lost_completion();
    check_dma_traffic();
  endtask

endclass
