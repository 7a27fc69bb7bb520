// bnf_ram_2p: two-port (one write, one read) synchronous RAM wrapper.
//
// Function: wr_en writes wr_data at wr_addr; rd_en reads rd_addr and rd_data shows the word from
//   the next cycle on, held until the next read. A read and a write of the same address in one
//   cycle are not allowed (the checker fails; users forward or stall). Contents are not reset.
// Latency: read data one cycle after the read.
// Mapping: by default a behavioural array of flops. With BNF_ASAP7 defined, arrays of more than
//   ASAP7_FLOP_BITS bits tile one type of ASAP7 fakeregfile macro (1R1W), the one with the least
//   area including its placement halo: the width padded up to whole macros, the depth split into
//   rows by the upper address bits (write enable and read enable go to one row each), the row of
//   a read registered to steer the read multiplexer, and a hold register that keeps rd_data
//   after the read cycle.
// Timing (ASAP7 path): macro clock-to-output, a log2(rows)-level multiplexer and the hold
//   multiplexer fit one cycle at 500 MHz up to 64 rows.
`include "bnf_assert.vh"

module bnf_ram_2p #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 64
) (
    // clock
    input  wire                     clk,
    // write port
    input  wire                     wr_en,
    input  wire [$clog2(DEPTH)-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    // read port
    input  wire                     rd_en,
    input  wire [$clog2(DEPTH)-1:0] rd_addr,
    output wire [        WIDTH-1:0] rd_data
);

  localparam integer AW = $clog2(DEPTH);
  // Largest array kept in flops when the ASAP7 macros are used.
  localparam integer ASAP7_FLOP_BITS = 4096;
  // Number of fakeregfile macro types in the table below.
  localparam integer MACRO_TYPES = 3;
  // Placement halo on each side of a macro, in hundredths of a micrometre.
  localparam integer MACRO_HALO = 200;

  `BNF_ELAB_CHECK(g_chk_width, WIDTH >= 1)
  `BNF_ELAB_CHECK(g_chk_depth, DEPTH >= 2)

  // ASAP7 fakeregfile macro table: words, bits per word, size in hundredths of a micrometre (from
  // the macro abstracts).
  function integer f_macro_words(input integer idx);
    case (idx)
      0: f_macro_words = 32;  // fakeregfile_32x46
      1: f_macro_words = 64;  // fakeregfile_64x64
      default: f_macro_words = 128;  // fakeregfile_128x64
    endcase
  endfunction

  function integer f_macro_bits(input integer idx);
    case (idx)
      0: f_macro_bits = 46;
      default: f_macro_bits = 64;
    endcase
  endfunction

  function integer f_macro_x(input integer idx);
    case (idx)
      0: f_macro_x = 608;
      default: f_macro_x = 836;
    endcase
  endfunction

  function integer f_macro_y(input integer idx);
    case (idx)
      0: f_macro_y = 1680;
      1: f_macro_y = 2800;
      default: f_macro_y = 3360;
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
      // Behavioural model: one array, read register updated only by reads. A read of the word
      // being written returns the old word (not allowed by the interface anyway).
      reg [WIDTH-1:0] rb_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rb_rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          rb_mem_q[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rb_rd_data_q <= rb_mem_q[rd_addr];
        end
      end

      assign rd_data = rb_rd_data_q;
    end else begin : g_macro
      localparam integer MI = f_pick_macro(0);
      localparam integer MD = f_macro_words(MI);
      localparam integer MW = f_macro_bits(MI);
      localparam integer MAW = $clog2(MD);
      localparam integer COLS = (WIDTH + MW - 1) / MW;
      localparam integer ROWS = (DEPTH + MD - 1) / MD;
      localparam integer RW = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam integer PADW = COLS * MW;

      wire [ PADW-1:0] rm_wr_data_pad;
      wire [  MAW-1:0] rm_wr_macro_addr;
      wire [  MAW-1:0] rm_rd_macro_addr;
      wire [   RW-1:0] rm_wr_row;
      wire [   RW-1:0] rm_rd_row;
      wire [ PADW-1:0] rm_rd_data_rows  [0:ROWS-1];
      wire [ PADW-1:0] rm_rd_data_sel;
      reg  [   RW-1:0] rm_rd_row_q;
      reg              rm_rd_fresh_q;
      reg  [WIDTH-1:0] rm_hold_q;

      if (PADW > WIDTH) begin : g_pad
        // The padding bits of the last column are written as zero and never read.
        wire rm_unused_pad;
        assign rm_unused_pad  = ^rm_rd_data_sel[PADW-1:WIDTH];
        assign rm_wr_data_pad = {{(PADW - WIDTH) {1'b0}}, wr_data};
      end else begin : g_nopad
        assign rm_wr_data_pad = wr_data;
      end

      if (ROWS > 1) begin : g_rows
        assign rm_wr_row        = wr_addr[AW-1:MAW];
        assign rm_rd_row        = rd_addr[AW-1:MAW];
        assign rm_wr_macro_addr = wr_addr[MAW-1:0];
        assign rm_rd_macro_addr = rd_addr[MAW-1:0];
      end else if (MAW > AW) begin : g_one_row_ext
        assign rm_wr_row        = {RW{1'b0}};
        assign rm_rd_row        = {RW{1'b0}};
        assign rm_wr_macro_addr = {{(MAW - AW) {1'b0}}, wr_addr};
        assign rm_rd_macro_addr = {{(MAW - AW) {1'b0}}, rd_addr};
      end else begin : g_one_row
        assign rm_wr_row        = {RW{1'b0}};
        assign rm_rd_row        = {RW{1'b0}};
        assign rm_wr_macro_addr = wr_addr;
        assign rm_rd_macro_addr = rd_addr;
      end

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire rm_row_wr_en;
        wire rm_row_rd_en;
        assign rm_row_wr_en = wr_en && (rm_wr_row == r);
        assign rm_row_rd_en = rd_en && (rm_rd_row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          bnf_ram_2p_macro #(
              .MACRO_WORDS(MD),
              .MACRO_BITS (MW)
          ) u_macro (
              .clk    (clk),
              .wr_en  (rm_row_wr_en),
              .wr_addr(rm_wr_macro_addr),
              .wr_data(rm_wr_data_pad[c*MW+:MW]),
              .rd_en  (rm_row_rd_en),
              .rd_addr(rm_rd_macro_addr),
              .rd_data(rm_rd_data_rows[r][c*MW+:MW])
          );
        end
      end

      // Read steering: the row of the last read, and whether rd_data comes from the macros (the
      // cycle after a read) or from the hold register (any later cycle).
      always @(posedge clk) begin
        if (rd_en) begin
          rm_rd_row_q <= rm_rd_row;
        end
      end

      always @(posedge clk) begin
        rm_rd_fresh_q <= rd_en;
      end

      assign rm_rd_data_sel = rm_rd_data_rows[rm_rd_row_q];

      always @(posedge clk) begin
        if (rm_rd_fresh_q) begin
          rm_hold_q <= rm_rd_data_sel[WIDTH-1:0];
        end
      end

      assign rd_data = rm_rd_fresh_q ? rm_rd_data_sel[WIDTH-1:0] : rm_hold_q;
    end
  endgenerate

endmodule
