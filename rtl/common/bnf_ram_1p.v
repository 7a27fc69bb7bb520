// bnf_ram_1p: one-port synchronous RAM wrapper.
//
// Function: a cycle with en && we writes wdata at addr; a cycle with en && !we reads addr and
//   rdata shows the word from the next cycle on, held until the next read. A write does not
//   change rdata. Contents are not reset; rdata is undefined until the first read.
// Latency: read data one cycle after the read.
// Mapping: by default a behavioural array of flops. With BNF_ASAP7 defined, arrays of more than
//   ASAP7_FLOP_BITS bits tile one type of ASAP7 fakeram7 macro (one port, no write mask): the
//   macro with the least area including its placement halo is picked at elaboration; the width
//   is padded up to whole macros, the depth is split into rows selected by the upper address
//   bits, and the row of a read is registered to steer the read multiplexer. A hold register
//   keeps rdata across writes and idle cycles, since the macro output is not specified then.
// Timing (ASAP7 path): macro clock-to-output, a log2(rows)-level multiplexer and the hold
//   multiplexer fit one cycle at 500 MHz up to 64 rows.
`include "bnf_assert.vh"

module bnf_ram_1p #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 256
) (
    // clock
    input  wire                     clk,
    // access port
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  localparam integer AW = $clog2(DEPTH);
  // Largest array kept in flops when the ASAP7 macros are used.
  localparam integer ASAP7_FLOP_BITS = 4096;
  // Number of fakeram7 macro types in the table below.
  localparam integer MACRO_TYPES = 9;
  // Placement halo on each side of a macro, in hundredths of a micrometre.
  localparam integer MACRO_HALO = 200;

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 2)

  // ASAP7 fakeram7 macro table: words, bits per word, size in hundredths of a micrometre (from
  // the macro abstracts).
  function integer f_macro_words(input integer idx);
    case (idx)
      0: f_macro_words = 64;  // fakeram7_64x21
      1: f_macro_words = 64;  // fakeram7_64x25
      2: f_macro_words = 64;  // fakeram7_64x28
      3: f_macro_words = 64;  // fakeram7_64x256
      4: f_macro_words = 128;  // fakeram7_128x64
      5: f_macro_words = 256;  // fakeram7_256x32
      6: f_macro_words = 256;  // fakeram7_256x34
      7: f_macro_words = 256;  // fakeram7_256x256
      default: f_macro_words = 2048;  // fakeram7_2048x39
    endcase
  endfunction

  function integer f_macro_bits(input integer idx);
    case (idx)
      0: f_macro_bits = 21;
      1: f_macro_bits = 25;
      2: f_macro_bits = 28;
      3: f_macro_bits = 256;
      4: f_macro_bits = 64;
      5: f_macro_bits = 32;
      6: f_macro_bits = 34;
      7: f_macro_bits = 256;
      default: f_macro_bits = 39;
    endcase
  endfunction

  function integer f_macro_x(input integer idx);
    case (idx)
      0: f_macro_x = 551;
      1: f_macro_x = 1311;
      2: f_macro_x = 1463;
      3: f_macro_x = 3325;
      4: f_macro_x = 1672;
      5: f_macro_x = 836;
      6: f_macro_x = 893;
      7: f_macro_x = 3325;
      default: f_macro_x = 2033;
    endcase
  endfunction

  function integer f_macro_y(input integer idx);
    case (idx)
      0: f_macro_y = 1120;
      1: f_macro_y = 600;
      2: f_macro_y = 600;
      3: f_macro_y = 4680;
      4: f_macro_y = 2160;
      5: f_macro_y = 4200;
      6: f_macro_y = 4200;
      7: f_macro_y = 8400;
      default: f_macro_y = 16660;
    endcase
  endfunction

  // Area of the tiling with macro idx, in square micrometres (halo included).
  function integer f_tiling_area(input integer idx);
    integer cols;
    integer rows;
    integer macro_area;
    begin
      cols = (WIDTH + f_macro_bits(idx) - 1) / f_macro_bits(idx);
      rows = (DEPTH + f_macro_words(idx) - 1) / f_macro_words(idx);
      macro_area = ((f_macro_x(idx) + 2 * MACRO_HALO) / 10) *
          ((f_macro_y(idx) + 2 * MACRO_HALO) / 10);
      f_tiling_area = cols * rows * (macro_area / 100);
    end
  endfunction

  // Macro type with the least tiling area; the first in table order wins a tie.
  function integer f_pick_macro(input integer dummy);
    integer idx;
    integer best;
    begin
      best = 0;
      for (idx = 1; idx < MACRO_TYPES; idx = idx + 1) begin
        if (f_tiling_area(idx) < f_tiling_area(best)) begin
          best = idx;
        end
      end
      f_pick_macro = best + 0 * dummy;
    end
  endfunction

`ifdef BNF_ASAP7
  localparam integer TECH_ASAP7 = 1;
`else
  localparam integer TECH_ASAP7 = 0;
`endif
  localparam integer USE_MACRO = (TECH_ASAP7 == 1 && WIDTH * DEPTH > ASAP7_FLOP_BITS) ? 1 : 0;

  generate
    if (USE_MACRO == 0) begin : g_flops
      // Behavioural model: one array, read register updated only by reads.
      reg [WIDTH-1:0] rb_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rb_rdata_q;

      always @(posedge clk) begin
        if (en && we) begin
          rb_mem_q[addr] <= wdata;
        end
      end

      always @(posedge clk) begin
        if (en && !we) begin
          rb_rdata_q <= rb_mem_q[addr];
        end
      end

      assign rdata = rb_rdata_q;
    end else begin : g_macro
      localparam integer MI = f_pick_macro(0);
      localparam integer MD = f_macro_words(MI);
      localparam integer MW = f_macro_bits(MI);
      localparam integer MAW = $clog2(MD);
      localparam integer COLS = (WIDTH + MW - 1) / MW;
      localparam integer ROWS = (DEPTH + MD - 1) / MD;
      localparam integer RW = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PADW = COLS * MW;

      wire [ PADW-1:0] rm_wdata_pad;
      wire [  MAW-1:0] rm_macro_addr;
      wire [   RW-1:0] rm_row;
      wire             rm_read;
      wire [ PADW-1:0] rm_rdata_rows [0:ROWS-1];
      wire [ PADW-1:0] rm_rdata_sel;
      reg  [   RW-1:0] rm_rd_row_q;
      reg              rm_rd_fresh_q;
      reg  [WIDTH-1:0] rm_hold_q;

      if (PADW > WIDTH) begin : g_pad
        // The padding bits of the last column are written as zero and never read.
        wire rm_unused_pad;
        assign rm_unused_pad = ^rm_rdata_sel[PADW-1:WIDTH];
        assign rm_wdata_pad  = {{(PADW - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign rm_wdata_pad = wdata;
      end

      if (ROWS > 1) begin : g_rows
        assign rm_row        = addr[AW-1:MAW];
        assign rm_macro_addr = addr[MAW-1:0];
      end else if (MAW > AW) begin : g_one_row_ext
        assign rm_row        = {RW{1'b0}};
        assign rm_macro_addr = {{(MAW - AW) {1'b0}}, addr};
      end else begin : g_one_row
        assign rm_row        = {RW{1'b0}};
        assign rm_macro_addr = addr;
      end

      assign rm_read = en && !we;

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire rm_row_ce;
        assign rm_row_ce = en && (rm_row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          bnf_ram_1p_macro #(
              .MACRO_WORDS(MD),
              .MACRO_BITS (MW)
          ) u_macro (
              .clk  (clk),
              .ce   (rm_row_ce),
              .we   (we),
              .addr (rm_macro_addr),
              .wdata(rm_wdata_pad[c*MW+:MW]),
              .rdata(rm_rdata_rows[r][c*MW+:MW])
          );
        end
      end

      // Read steering: the row of the last read, and whether rdata comes from the macros (the
      // cycle after a read) or from the hold register (any later cycle).
      always @(posedge clk) begin
        if (rm_read) begin
          rm_rd_row_q <= rm_row;
        end
      end

      always @(posedge clk) begin
        rm_rd_fresh_q <= rm_read;
      end

      assign rm_rdata_sel = rm_rdata_rows[rm_rd_row_q];

      always @(posedge clk) begin
        if (rm_rd_fresh_q) begin
          rm_hold_q <= rm_rdata_sel[WIDTH-1:0];
        end
      end

      assign rdata = rm_rd_fresh_q ? rm_rdata_sel[WIDTH-1:0] : rm_hold_q;
    end
  endgenerate

endmodule
