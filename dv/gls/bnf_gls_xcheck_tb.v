// bnf_gls_xcheck_tb: reset check of the synthesized bnf_top netlist, started from X (Icarus).
//
// Every flop and macro word of the netlist starts X (no random initial state). The core clock
// (2 ns) and one PHY clock per channel (5 ns, each with its own phase) run from time zero;
// rst_n and every phy_rst_n are low from time zero for RESET_CYCLES core cycles, then released.
// All inputs are held known and idle: APB idle, no AXI response or ready, no PHY data, every
// ready/busy line high, test_mode low. From CHECK_FROM core cycles into the reset until
// RUN_CYCLES core cycles after the release, every control output must be 0 or 1 at every
// falling edge of its clock: the APB handshake and response (pready, pslverr), every AXI valid
// and ready (awvalid, wvalid, bready, arvalid, rready), the interrupts (irq_cmpl, irq_err) on
// the core clock, and the PHY control pins (phy_cle, phy_ale, phy_wen, phy_ren, phy_ce_n) on
// each channel's PHY clock. The data outputs (prdata, the AXI address, control and data fields
// including wlast, phy_dout) are qualified by those controls and may be X while they are low:
// they are counted and printed, not failed. The run ends with "TEST PASSED: gls_xcheck" or
// "TEST FAILED: gls_xcheck: <why>", naming every control output that was X or Z and its first
// cycle. Plusargs: +RUN_CYCLES=<n> (default 2,000), +RESET_CYCLES=<n> (default 40).
`timescale 1ns / 1ps

module bnf_gls_xcheck_tb;

  `include "bnf_cfg_boot.vh"

  localparam integer NDIE = NUM_CH * DIES_PER_CH;
  // Control outputs checked: 9 core-clock signals, 5 PHY signals per channel.
  localparam integer N_CORE = 9;
  localparam integer N_PHY = 5;
  localparam integer CHECK_FROM = 4;

  // ------------------------------------------------------------------------------------------
  // Clocks and resets
  // ------------------------------------------------------------------------------------------
  reg                  clk;
  reg     [NUM_CH-1:0] phy_clk;
  reg                  rst_n;
  reg     [NUM_CH-1:0] phy_rst_n;
  integer              cycle;
  integer              run_cycles;
  integer              reset_cycles;
  integer              ci;

  initial begin
    clk = 1'b0;
    forever #1.0 clk = ~clk;
  end

  genvar gc;
  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_phy_clk
      initial begin
        phy_clk[gc] = 1'b0;
        #(0.37 + 0.74 * gc);
        forever #2.5 phy_clk[gc] = ~phy_clk[gc];
      end
    end
  endgenerate

  initial begin
    rst_n     = 1'b0;
    phy_rst_n = {NUM_CH{1'b0}};
    cycle     = 0;
    if (!$value$plusargs("RUN_CYCLES=%d", run_cycles)) run_cycles = 2000;
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = 40;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % 500 == 0) $display("gls_xcheck: core cycle %0d", cycle);
    if (cycle == reset_cycles) begin
      rst_n     <= 1'b1;
      phy_rst_n <= {NUM_CH{1'b1}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // DUT: the netlist, every input known and idle
  // ------------------------------------------------------------------------------------------
  wire [         31:0] prdata;
  wire                 pready;
  wire                 pslverr;
  wire [  AXI_IDW-1:0] m_axi_awid;
  wire [   AXI_AW-1:0] m_axi_awaddr;
  wire [          7:0] m_axi_awlen;
  wire [          2:0] m_axi_awsize;
  wire [          1:0] m_axi_awburst;
  wire [          3:0] m_axi_awcache;
  wire [          2:0] m_axi_awprot;
  wire                 m_axi_awvalid;
  wire [   AXI_DW-1:0] m_axi_wdata;
  wire [ AXI_DW/8-1:0] m_axi_wstrb;
  wire                 m_axi_wlast;
  wire                 m_axi_wvalid;
  wire                 m_axi_bready;
  wire [  AXI_IDW-1:0] m_axi_arid;
  wire [   AXI_AW-1:0] m_axi_araddr;
  wire [          7:0] m_axi_arlen;
  wire [          2:0] m_axi_arsize;
  wire [          1:0] m_axi_arburst;
  wire [          3:0] m_axi_arcache;
  wire [          2:0] m_axi_arprot;
  wire                 m_axi_arvalid;
  wire                 m_axi_rready;
  wire                 irq_cmpl;
  wire                 irq_err;
  wire [   NUM_CH-1:0] phy_cle;
  wire [   NUM_CH-1:0] phy_ale;
  wire [   NUM_CH-1:0] phy_wen;
  wire [   NUM_CH-1:0] phy_ren;
  wire [NUM_CH*16-1:0] phy_dout;
  wire [     NDIE-1:0] phy_ce_n;

  bnf_top u_dut (
      // core clock, reset, scan
      .clk          (clk),
      .rst_n        (rst_n),
      .test_mode    (1'b0),
      // APB4 slave: idle
      .paddr        (16'h0000),
      .psel         (1'b0),
      .penable      (1'b0),
      .pwrite       (1'b0),
      .pwdata       (32'h0000_0000),
      .pstrb        (4'h0),
      .pprot        (3'h0),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      // AXI4 master: no ready, no response
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_bid    ({AXI_IDW{1'b0}}),
      .m_axi_bresp  (2'b00),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid    ({AXI_IDW{1'b0}}),
      .m_axi_rdata  ({AXI_DW{1'b0}}),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      // interrupts
      .irq_cmpl     (irq_cmpl),
      .irq_err      (irq_err),
      // PHY interface: no data, every die ready
      .phy_clk      (phy_clk),
      .phy_rst_n    (phy_rst_n),
      .phy_cle      (phy_cle),
      .phy_ale      (phy_ale),
      .phy_wen      (phy_wen),
      .phy_ren      (phy_ren),
      .phy_dout     (phy_dout),
      .phy_din      ({(NUM_CH * 16) {1'b0}}),
      .phy_din_valid({NUM_CH{1'b0}}),
      .phy_ce_n     (phy_ce_n),
      .phy_rb_n     ({NDIE{1'b1}})
  );

  // ------------------------------------------------------------------------------------------
  // Checks
  // ------------------------------------------------------------------------------------------
  // First cycle (core cycles) at which each control output was X or Z, -1 while never.
  integer first_x_core [0:N_CORE-1];
  integer first_x_phy  [0:NUM_CH*N_PHY-1];
  // Samples of data outputs with an X or Z bit (information only).
  integer n_data_x;
  integer n_samples;
  integer n_phy_data_x;
  integer n_phy_samples;
  integer i;
  wire    in_window;

  // A wide compare of the cycle counter: sampled only by the checks below.
  assign in_window = (cycle >= CHECK_FROM) && (cycle <= reset_cycles + run_cycles);

  initial begin
    for (i = 0; i < N_CORE; i = i + 1) first_x_core[i] = -1;
    for (i = 0; i < NUM_CH * N_PHY; i = i + 1) first_x_phy[i] = -1;
    n_data_x      = 0;
    n_samples     = 0;
    n_phy_data_x  = 0;
    n_phy_samples = 0;
  end

  // The core-clock control outputs, in the order of core_name().
  wire [N_CORE-1:0] core_ctl;
  assign core_ctl = {
    irq_err,
    irq_cmpl,
    m_axi_rready,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    pslverr,
    pready
  };

  function [8*16-1:0] core_name;
    input integer idx;
    begin
      case (idx)
        0: core_name = "pready";
        1: core_name = "pslverr";
        2: core_name = "m_axi_awvalid";
        3: core_name = "m_axi_wvalid";
        4: core_name = "m_axi_bready";
        5: core_name = "m_axi_arvalid";
        6: core_name = "m_axi_rready";
        7: core_name = "irq_cmpl";
        default: core_name = "irq_err";
      endcase
    end
  endfunction

  function [8*16-1:0] phy_name;
    input integer idx;
    begin
      case (idx)
        0: phy_name = "phy_cle";
        1: phy_name = "phy_ale";
        2: phy_name = "phy_wen";
        3: phy_name = "phy_ren";
        default: phy_name = "phy_ce_n";
      endcase
    end
  endfunction

  always @(negedge clk) begin
    if (in_window) begin
      n_samples = n_samples + 1;
      for (i = 0; i < N_CORE; i = i + 1) begin
        if (core_ctl[i] !== 1'b0 && core_ctl[i] !== 1'b1 && first_x_core[i] < 0) begin
          first_x_core[i] = cycle;
        end
      end
      if (^{prdata, m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst,
            m_axi_awcache, m_axi_awprot, m_axi_wdata, m_axi_wstrb, m_axi_wlast, m_axi_arid,
            m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
            m_axi_arprot} === 1'bx) begin
        n_data_x = n_data_x + 1;
      end
    end
  end

  generate
    for (gc = 0; gc < NUM_CH; gc = gc + 1) begin : g_phy_chk
      wire [N_PHY-1:0] phy_ctl;
      wire [N_PHY-1:0] phy_bad;
      assign phy_ctl = {
        ^phy_ce_n[gc*DIES_PER_CH+:DIES_PER_CH], phy_ren[gc], phy_wen[gc], phy_ale[gc], phy_cle[gc]
      };
      integer k;
      always @(negedge phy_clk[gc]) begin
        if (in_window) begin
          n_phy_samples = n_phy_samples + 1;
          for (k = 0; k < N_PHY; k = k + 1) begin
            if (phy_ctl[k] !== 1'b0 && phy_ctl[k] !== 1'b1 && first_x_phy[gc*N_PHY+k] < 0) begin
              first_x_phy[gc*N_PHY+k] = cycle;
            end
          end
          if (^phy_dout[gc*16+:16] === 1'bx) n_phy_data_x = n_phy_data_x + 1;
        end
      end
    end
  endgenerate

  // ------------------------------------------------------------------------------------------
  // Result
  // ------------------------------------------------------------------------------------------
  integer n_bad;

  initial begin
    n_bad = 0;
    wait (cycle == reset_cycles + run_cycles + 1);
    @(negedge clk);
    for (ci = 0; ci < N_CORE; ci = ci + 1) begin
      if (first_x_core[ci] >= 0) begin
        n_bad = n_bad + 1;
        $display("GLS XCHECK: %0s is X or Z, first at core cycle %0d (reset released at %0d)",
                 core_name(ci), first_x_core[ci], reset_cycles);
      end
    end
    for (ci = 0; ci < NUM_CH * N_PHY; ci = ci + 1) begin
      if (first_x_phy[ci] >= 0) begin
        n_bad = n_bad + 1;
        $display("GLS XCHECK: %0s[channel %0d] is X or Z, first at core cycle %0d", phy_name(
                 ci % N_PHY), ci / N_PHY, first_x_phy[ci]);
      end
    end
    $display(
        "MEASURE gls_xcheck: %0d control outputs (%0d bits) checked %s %0d to %0d, %s %0d; %0d %s",
        N_CORE + NUM_CH * N_PHY, N_CORE + NUM_CH * 4 + NDIE, "from core cycle", CHECK_FROM,
        reset_cycles + run_cycles, "reset released at", reset_cycles, n_bad, "with X or Z");
    $display("GLS XCHECK: samples with an X or Z data output (not failed): %0s %0d of %0d, %0s",
             "core", n_data_x, n_samples, $sformatf("PHY %0d of %0d", n_phy_data_x, n_phy_samples));
    if (n_samples == 0) begin
      $display("TEST FAILED: gls_xcheck: no sample taken");
    end else if (n_bad != 0) begin
      $display("TEST FAILED: gls_xcheck: %0d control outputs X or Z after reset", n_bad);
    end else begin
      $display("TEST PASSED: gls_xcheck");
    end
    $finish;
  end

endmodule
