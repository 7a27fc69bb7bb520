// bnf_tb: top-level harness of the Basalt-NFC testbench.
//
// Instantiates bnf_top with the parameters of one configuration (enterprise-8ch, or boot-2ch
// with BNF_CFG_BOOT defined), the core clock (500 MHz), the PHY clocks (200 MHz) and the APB,
// AXI, PHY and control interfaces. By default the channels share two PHY clocks, one slower and
// one faster than nominal, each with its own start phase (channel c on clock c % 2), so every
// channel is asynchronous to the core clock with a drifting phase; +PHY_CLK_PER_CH gives each
// channel a clock of its own (own phase and frequency offset, asynchronous to each other too).
// The environment classes drive the resets through the control interface.
//
// With BNF_GLS defined (the gate-level run, Test plan, "Gate-level run") bnf_top is the
// synthesized netlist behind its gate-level shell: the internal state for the bus probes and
// the PHY interface's execute flag are not read (the probes stay undriven, the flag low).
//
// Plusargs: +TEST=<name> selects the test (dv/tests), +SEED=<n> the test's random seed,
// +WATCHDOG=<cycles> the core-cycle limit after which a hung test fails (default 4,000,000),
// +PHY_CLK_PER_CH one PHY clock per channel.
// The run ends with exactly one line "TEST PASSED: <name>" or "TEST FAILED: <name>: <why>" and
// a non-zero exit status on failure.
module bnf_tb;

`ifdef BNF_CFG_BOOT
  `include "bnf_cfg_boot.vh"
`else
  `include "bnf_cfg_enterprise.vh"
`endif

  localparam real CLK_HALF_NS = bnf_tb_cfg_pkg::CLK_PERIOD_NS / 2.0;
  localparam real PHY_PERIOD_NS = bnf_tb_cfg_pkg::PHY_PERIOD_NS;
  localparam longint unsigned WATCHDOG_DEFAULT = 4_000_000;

  // Frequency offset (ppm) and start phase (ns) of each channel's PHY clock with
  // +PHY_CLK_PER_CH.
  localparam int PHY_PPM[8] = '{0, 130, -90, 240, -210, 55, -300, 170};
  localparam real PHY_PHASE_NS[8] = '{0.37, 1.11, 2.02, 2.71, 3.29, 4.13, 0.83, 1.67};
  // The same of the two shared PHY clocks (the default): one slower, one faster than nominal.
  // Every distinct clock edge is a time step of its own, in which the simulator samples every
  // assertion's variables and evaluates the design; eight clocks of their own cost about 3.2
  // PHY edges per ns beside the core clock's one, two shared clocks 0.8 (Test plan,
  // "Simulation cost").
  localparam int PHY_SHARED_NUM = 2;
  localparam int PHY_SHARED_PPM[PHY_SHARED_NUM] = '{-90, 130};
  localparam real PHY_SHARED_PHASE_NS[PHY_SHARED_NUM] = '{0.37, 1.11};

  // ------------------------------------------------------------------------------------------
  // Clocks
  // ------------------------------------------------------------------------------------------
  logic clk;
  logic [NUM_CH-1:0] phy_clk;

  initial clk = 1'b0;
  always #(CLK_HALF_NS) clk = ~clk;

  // Set at time zero, before the first PHY clock edge (the earliest start phase is 0.37 ns).
  bit phy_clk_per_ch;
  initial phy_clk_per_ch = $test$plusargs("PHY_CLK_PER_CH");

  // The shared PHY clocks; they stay low with +PHY_CLK_PER_CH.
  for (genvar k = 0; k < PHY_SHARED_NUM; k++) begin : g_phy_clk
    localparam real HALF_NS = PHY_PERIOD_NS * (1.0 + PHY_SHARED_PPM[k] * 1.0e-6) / 2.0;

    logic phy_clk_k;

    initial begin
      phy_clk_k = 1'b0;
      if (!$test$plusargs("PHY_CLK_PER_CH")) begin
        #(PHY_SHARED_PHASE_NS[k]);
        forever #(HALF_NS) phy_clk_k = ~phy_clk_k;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Interfaces
  // ------------------------------------------------------------------------------------------
  bnf_apb_if u_apb_if (.clk(clk));
  bnf_axi_if u_axi_if (.clk(clk));
  bnf_ctl_if u_ctl_if (.clk(clk));

  virtual bnf_phy_if phy_vif[NUM_CH];
  virtual bnf_bus_probe_if probe_vif[NUM_CH];

  initial u_ctl_if.cycle = 0;
  always @(posedge clk) u_ctl_if.cycle <= u_ctl_if.cycle + 1;

  // ------------------------------------------------------------------------------------------
  // DUT
  // ------------------------------------------------------------------------------------------
  logic [            NUM_CH-1:0] phy_cle;
  logic [            NUM_CH-1:0] phy_ale;
  logic [            NUM_CH-1:0] phy_wen;
  logic [            NUM_CH-1:0] phy_ren;
  logic [         NUM_CH*16-1:0] phy_dout;
  logic [         NUM_CH*16-1:0] phy_din;
  logic [            NUM_CH-1:0] phy_din_valid;
  logic [NUM_CH*DIES_PER_CH-1:0] phy_ce_n;
  logic [NUM_CH*DIES_PER_CH-1:0] phy_rb_n;

  bnf_top #(
      .NUM_CH        (NUM_CH),
      .DIES_PER_CH   (DIES_PER_CH),
      .NUM_PLANES    (NUM_PLANES),
      .NUM_TAGS      (NUM_TAGS),
      .PREFETCH      (PREFETCH),
      .AXI_DW        (AXI_DW),
      .AXI_IDW       (AXI_IDW),
      .AXI_AW        (AXI_AW),
      .NUM_BF        (NUM_BF),
      .CPC           (CPC),
      .BF_COL_PER_CYC(BF_COL_PER_CYC),
      .Z_MAX         (Z_MAX),
      .BC_MAX        (BC_MAX),
      .BR_MAX        (BR_MAX),
      .NUM_CODES     (NUM_CODES),
      .BUF_SLOTS     (BUF_SLOTS),
      .BUF_BANKS     (BUF_BANKS),
      .BCH_T_MAX     (BCH_T_MAX),
      .BCH_P         (BCH_P),
      .XOR_CTX       (XOR_CTX),
      .RB_PAR        (RB_PAR)
  ) u_dut (
      // core clock, reset, scan
      .clk          (clk),
      .rst_n        (u_ctl_if.rst_n),
      .test_mode    (u_ctl_if.test_mode),
      // APB4 slave
      .paddr        (u_apb_if.paddr),
      .psel         (u_apb_if.psel),
      .penable      (u_apb_if.penable),
      .pwrite       (u_apb_if.pwrite),
      .pwdata       (u_apb_if.pwdata),
      .pstrb        (u_apb_if.pstrb),
      .pprot        (u_apb_if.pprot),
      .prdata       (u_apb_if.prdata),
      .pready       (u_apb_if.pready),
      .pslverr      (u_apb_if.pslverr),
      // AXI4 master: write address
      .m_axi_awid   (u_axi_if.awid),
      .m_axi_awaddr (u_axi_if.awaddr),
      .m_axi_awlen  (u_axi_if.awlen),
      .m_axi_awsize (u_axi_if.awsize),
      .m_axi_awburst(u_axi_if.awburst),
      .m_axi_awcache(u_axi_if.awcache),
      .m_axi_awprot (u_axi_if.awprot),
      .m_axi_awvalid(u_axi_if.awvalid),
      .m_axi_awready(u_axi_if.awready),
      // AXI4 master: write data
      .m_axi_wdata  (u_axi_if.wdata),
      .m_axi_wstrb  (u_axi_if.wstrb),
      .m_axi_wlast  (u_axi_if.wlast),
      .m_axi_wvalid (u_axi_if.wvalid),
      .m_axi_wready (u_axi_if.wready),
      // AXI4 master: write response
      .m_axi_bid    (u_axi_if.bid),
      .m_axi_bresp  (u_axi_if.bresp),
      .m_axi_bvalid (u_axi_if.bvalid),
      .m_axi_bready (u_axi_if.bready),
      // AXI4 master: read address
      .m_axi_arid   (u_axi_if.arid),
      .m_axi_araddr (u_axi_if.araddr),
      .m_axi_arlen  (u_axi_if.arlen),
      .m_axi_arsize (u_axi_if.arsize),
      .m_axi_arburst(u_axi_if.arburst),
      .m_axi_arcache(u_axi_if.arcache),
      .m_axi_arprot (u_axi_if.arprot),
      .m_axi_arvalid(u_axi_if.arvalid),
      .m_axi_arready(u_axi_if.arready),
      // AXI4 master: read data
      .m_axi_rid    (u_axi_if.rid),
      .m_axi_rdata  (u_axi_if.rdata),
      .m_axi_rresp  (u_axi_if.rresp),
      .m_axi_rlast  (u_axi_if.rlast),
      .m_axi_rvalid (u_axi_if.rvalid),
      .m_axi_rready (u_axi_if.rready),
      // interrupts
      .irq_cmpl     (u_ctl_if.irq_cmpl),
      .irq_err      (u_ctl_if.irq_err),
      // PHY interface
      .phy_clk      (phy_clk),
      .phy_rst_n    (u_ctl_if.phy_rst_n),
      .phy_cle      (phy_cle),
      .phy_ale      (phy_ale),
      .phy_wen      (phy_wen),
      .phy_ren      (phy_ren),
      .phy_dout     (phy_dout),
      .phy_din      (phy_din),
      .phy_din_valid(phy_din_valid),
      .phy_ce_n     (phy_ce_n),
      .phy_rb_n     (phy_rb_n)
  );

  // ------------------------------------------------------------------------------------------
  // Per channel: PHY clock and PHY interface
  // ------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    localparam real HALF_NS = PHY_PERIOD_NS * (1.0 + PHY_PPM[c] * 1.0e-6) / 2.0;

    logic phy_clk_own;
    logic phy_clk_c;

    // The channel's own PHY clock, with +PHY_CLK_PER_CH only (else it stays low).
    initial begin
      phy_clk_own = 1'b0;
      if ($test$plusargs("PHY_CLK_PER_CH")) begin
        #(PHY_PHASE_NS[c]);
        forever #(HALF_NS) phy_clk_own = ~phy_clk_own;
      end
    end

    assign phy_clk_c = phy_clk_per_ch ? phy_clk_own : g_phy_clk[c%PHY_SHARED_NUM].phy_clk_k;

    bnf_phy_if u_phy_if (.phy_clk(phy_clk_c));

    assign phy_clk[c] = phy_clk_c;
    assign u_phy_if.cle = phy_cle[c];
    assign u_phy_if.ale = phy_ale[c];
    assign u_phy_if.wen = phy_wen[c];
    assign u_phy_if.ren = phy_ren[c];
    assign u_phy_if.dout = phy_dout[c*16+:16];
    assign u_phy_if.ce_n = phy_ce_n[c*DIES_PER_CH+:DIES_PER_CH];
    assign u_phy_if.rst_n = u_ctl_if.phy_rst_n[c];
`ifndef BNF_GLS
    assign u_phy_if.exec = u_dut.g_ch[c].u_phy.en_exec;
`else
    // The gate-level netlist has no internal names: the bus engine's execute flag, read only
    // by the PHY bus monitors' idle classes, stays low.
    assign u_phy_if.exec = 1'b0;
`endif
    assign phy_din[c*16+:16] = u_phy_if.din;
    assign phy_din_valid[c] = u_phy_if.din_valid;
    assign phy_rb_n[c*DIES_PER_CH+:DIES_PER_CH] = u_phy_if.rb_n;

    initial phy_vif[c] = u_phy_if;

    // Internal state for the PHY bus monitor's idle reasons (bnf_bus_probe_if): the engines'
    // state and segment registers, the bus arbiter, the generator, the read path's marker
    // hand-off, the bus engine's state and the PHY side of the micro-op FIFO.
    bnf_bus_probe_if u_probe_if (
        .clk    (clk),
        .phy_clk(phy_clk_c)
    );

`ifndef BNF_GLS
    for (genvar e = 0; e < 2 * DIES_PER_CH; e++) begin : g_probe_eng
      assign u_probe_if.cx_state[4*e+:4] = u_dut.g_ch[c].u_chseq.g_eng[e].u_ctx.cx_state_q;
    end
    assign u_probe_if.cx_seg = u_dut.g_ch[c].u_chseq.e_seg;
    assign u_probe_if.data_busy = u_dut.g_ch[c].u_chseq.u_bus.ba_data_busy_q;
    assign u_probe_if.gnt_vld = u_dut.g_ch[c].u_chseq.u_bus.ba_gnt_vld_q;
    assign u_probe_if.sg_busy = u_dut.g_ch[c].u_chseq.sg_busy;
    assign u_probe_if.uop_valid = u_dut.g_ch[c].u_chseq.cs_uop_valid;
    assign u_probe_if.mark_hold = u_dut.g_ch[c].u_phy.u_core.u_rpath.rf_valid &&
        u_dut.g_ch[c].u_phy.u_core.u_rpath.rf_marker &&
        !u_dut.g_ch[c].u_phy.u_core.u_rpath.rp_take_marker;
    // Bus engine states: EN_IDLE 0, EN_CE_OFF 1, EN_CE_SETUP 2, EN_EXEC 3 (bnf_phy_engine).
    assign u_probe_if.en_idle = u_dut.g_ch[c].u_phy.u_engine.en_state_q == 2'd0;
    assign u_probe_if.en_ce_chg = u_dut.g_ch[c].u_phy.u_engine.en_state_q inside {2'd1, 2'd2};
    assign u_probe_if.en_exec = u_dut.g_ch[c].u_phy.u_engine.en_exec;
    assign u_probe_if.en_type = u_dut.g_ch[c].u_phy.u_engine.en_type_q;
    assign u_probe_if.en_first = u_dut.g_ch[c].u_phy.u_engine.en_uop_first;
    assign u_probe_if.uq_valid = u_dut.g_ch[c].u_phy.uf_rd_valid;
`endif

    initial probe_vif[c] = u_probe_if;
  end

  // ------------------------------------------------------------------------------------------
  // Test selection, run and watchdog
  // ------------------------------------------------------------------------------------------
  bnf_env_pkg::bnf_env env;
  bnf_tests_pkg::bnf_test_base test;
  string test_name;
  longint unsigned watchdog;

  // +DUMP=<file> writes a waveform (needs a build with --trace-fst).
  initial begin : dump
    string dump_file;
    if ($value$plusargs("DUMP=%s", dump_file)) begin
      $dumpfile(dump_file);
      $dumpvars();
    end
  end

  initial begin : main
    int unsigned seed;
    $timeformat(-9, 1, " ns", 12);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "program_read";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = WATCHDOG_DEFAULT;
    // Let the generate blocks hand over their interfaces first.
    #(0.05);
    env = new(bnf_tb_cfg_pkg::CFG_NAME, seed, u_apb_if, u_axi_if, u_ctl_if, phy_vif);
    foreach (probe_vif[c]) env.probe_vif[c] = probe_vif[c];
    test = bnf_tests_pkg::bnf_test_create(test_name, env);
    if (test == null) begin
      $display("TEST FAILED: %s: unknown test name", test_name);
      $fatal(1, "unknown test");
    end
    fork
      begin : watchdog_proc
        repeat (int'(watchdog)) @(posedge clk);
        test.fail($sformatf("watchdog: no end after %0d core cycles", watchdog));
        test.report();
        bnf_env_pkg::bnf_report::write_coverage();
        $fatal(1, "watchdog");
      end
    join_none
    test.execute();
    test.report();
    if (test.failed()) begin
      bnf_env_pkg::bnf_report::write_coverage();
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
