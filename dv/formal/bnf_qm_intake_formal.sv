// bnf_qm_intake_formal: proof wrapper of the tag free list of bnf_qm_intake for SymbiYosys.
//
// Free inputs every cycle (prefetch flags and data, dispatch ready, configuration), reset in the
// first cycle (and at any later time). Assumed, as the Queue manager page sets for the
// completion writer: a free names a held tag (a shadow bit per tag, set by the tag-table write
// tw_valid that hands the tag out, cleared by its free). A tag popped at the grant is in flight
// until its tag-table write (READ, LAST, DEC and the first WRITE cycle). Properties, each one
// immediate assertion (also written as concurrent SVA in bnf_qm_intake_chk):
//   a_tag_fresh       a tag handed out by tw_valid is not held (no tag given twice)
//   a_fly_not_held    the tag in flight is not held
//   a_tags_total      free-list occupancy + in flight + held = NUM_TAGS once the list is filled
//                     (none lost), the tags pushed so far during the fill
//   a_free_room       the free list is never pushed while full
// The h_ assertions are helpers that make the set inductive, proved too: the free list's count
// agrees with its pointers and flags, the fill writes tag i into entry i, and no tag is in two
// places (two valid free-list entries, an entry and the tag in flight or a held tag), pairwise.
// Hierarchical names reach the free list's storage and pointers and the state register
// (read_slang).
module bnf_qm_intake_formal #(
    parameter integer NUM_TAGS = 8,
    parameter integer AXI_DW   = 128
) (
    input                        clk,
    input                        rst_n,
    input [             4*8-1:0] cfg_sq_weight,
    input [             4*8-1:0] cfg_sq_tag_resv,
    input [            4*16-1:0] cfg_sq_size,
    input [                 3:0] cfg_cw_per_page,
    input [                 3:0] rg_code_loaded,
    input                        cfg_xor_en,
    input [                 3:0] pf_avail,
    input [                 3:0] pf_err,
    input [                 3:0] pf_rsv,
    input [            4*17-1:0] pf_x_w8,
    input [                 3:0] pf_x_lnz,
    input [            4*16-1:0] pf_slot,
    input [            4*24-1:0] pf_x_la,
    input [                 3:0] pf_x_lbad,
    input [                 3:0] pf_prog,
    input                        rj_full,
    input                        mr_valid,
    input [                 1:0] mr_ring,
    input [        NUM_TAGS-1:0] xr_rb_vec,
    input [          AXI_DW-1:0] pf_rd_data,
    input                        fr_valid,
    input [$clog2(NUM_TAGS)-1:0] fr_tag,
    input [                 1:0] fr_ring,
    input                        fr_member,
    input                        dp_ready,
    input                        dp_stg_full
);

  localparam integer TW = $clog2(NUM_TAGS);
  localparam integer CW = TW + 1;
  localparam [2:0] IN_INIT = 3'd0;
  localparam [2:0] IN_IDLE = 3'd1;
  localparam [2:0] IN_READ = 3'd2;
  localparam [2:0] IN_LAST = 3'd3;
  localparam [2:0] IN_DEC = 3'd4;
  localparam [2:0] IN_WRITE = 3'd5;

  wire          tw_valid;
  wire [TW-1:0] tw_tag;

  /* verilator lint_off PINCONNECTEMPTY */
  bnf_qm_intake #(
      .NUM_CH     (2),
      .DIES_PER_CH(2),
      .NUM_TAGS   (NUM_TAGS),
      .AXI_DW     (AXI_DW),
      .AXI_AW     (32),
      .NUM_CODES  (4)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_sq_weight  (cfg_sq_weight),
      .cfg_sq_tag_resv(cfg_sq_tag_resv),
      .cfg_sq_size    (cfg_sq_size),
      .cfg_cw_per_page(cfg_cw_per_page),
      .rg_code_loaded (rg_code_loaded),
      .cfg_xor_en     (cfg_xor_en),
      .pf_avail       (pf_avail),
      .pf_err         (pf_err),
      .pf_rsv         (pf_rsv),
      .pf_x_w8        (pf_x_w8),
      .pf_x_lnz       (pf_x_lnz),
      .pf_x_la        (pf_x_la),
      .pf_x_lbad      (pf_x_lbad),
      .pf_prog        (pf_prog),
      .pf_slot        (pf_slot),
      .pf_rd_en       (),
      .pf_rd_ring     (),
      .pf_rd_beat     (),
      .pf_rd_data     (pf_rd_data),
      .pf_pop         (),
      .pf_pop_ring    (),
      .rj_valid       (),
      .rj_full        (rj_full),
      .rj_len         (),
      .rj_list        (),
      .mr_valid       (mr_valid),
      .mr_take        (),
      .mr_tag         (),
      .mr_ring        (mr_ring),
      .mr_die         (8'd0),
      .mr_row         (20'd0),
      .mr_cws         (3'd0),
      .mr_cwc         (4'd1),
      .mr_code        (2'd0),
      .mr_nopair      (1'b0),
      .mr_nocache     (1'b0),
      .xr_rb_vec      (xr_rb_vec),
      .fr_valid       (fr_valid),
      .fr_tag         (fr_tag),
      .fr_ring        (fr_ring),
      .fr_member      (fr_member),
      .tw_valid       (tw_valid),
      .tw_tag         (tw_tag),
      .tw_cid         (),
      .tw_ring        (),
      .tw_slot        (),
      .tw_head        (),
      .tw_row         (),
      .tw_die         (),
      .tw_cw_start    (),
      .tw_cw_expect   (),
      .tw_daddr       (),
      .tw_maddr       (),
      .tw_status      (),
      .tw_immediate   (),
      .dp_valid       (),
      .dp_ready       (dp_ready),
      .dp_stg_full    (dp_stg_full),
      .dp_kind        (),
      .dp_is_prog     (),
      .dp_cw_cnt      (),
      .dp_code        (),
      .dp_faddr       (),
      .dp_fdata       (),
      .dp_nopair      (),
      .dp_nocache     (),
      .dp_xor         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg f_init = 1'b1;
  always @(posedge clk) f_init <= 1'b0;
  always @* if (f_init) assume (!rst_n);

  // Shadow of the held tags.
  reg [NUM_TAGS-1:0] f_held;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_held <= {NUM_TAGS{1'b0}};
    end else begin
      if (tw_valid) f_held[tw_tag] <= 1'b1;
      if (fr_valid) f_held[fr_tag] <= 1'b0;
    end
  end

  always @* if (fr_valid) assume (f_held[fr_tag]);

  wire [2:0] f_state = u_dut.in_state_q;
  wire f_filling = (f_state == IN_INIT);
  wire [TW-1:0] f_init_cnt = u_dut.in_init_cnt_q;
  wire [CW-1:0] f_fl_count = u_dut.fl_count;
  wire [TW-1:0] f_fl_rd_ptr = u_dut.u_free.fs_rd_ptr_q;
  wire f_fly = (f_state == IN_READ) || (f_state == IN_LAST) || (f_state == IN_DEC) || tw_valid;

  reg [NUM_TAGS-1:0] f_fl_valid;
  reg [TW-1:0] f_pos;
  reg [CW-1:0] f_held_cnt;
  integer i;
  always @* begin
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      f_pos = i[TW-1:0] - f_fl_rd_ptr;
      f_fl_valid[i] = ({1'b0, f_pos} < f_fl_count);
    end
    f_held_cnt = {CW{1'b0}};
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      f_held_cnt = f_held_cnt + f_held[i];
    end
  end

  wire [CW+1:0] f_total = {2'b0, f_fl_count} + f_fly + f_held_cnt;

  always @* begin
    if (rst_n && !f_init) begin
      a_tag_fresh : assert (!(tw_valid && f_held[tw_tag]));
      a_fly_not_held : assert (!(f_fly && f_held[tw_tag]));
      a_tags_total : assert (f_total == (f_filling ? {3'b0, f_init_cnt} : NUM_TAGS));
      a_free_room : assert (!u_dut.fl_wr_valid || u_dut.fl_wr_ready);
      h_fl_ptrs : assert (u_dut.u_free.fs_wr_ptr_q - f_fl_rd_ptr == f_fl_count[TW-1:0]);
      h_fl_count : assert (f_fl_count <= NUM_TAGS);
      h_fl_full : assert (u_dut.u_free.fs_full_q == (f_fl_count == NUM_TAGS));
      h_fl_empty : assert (u_dut.u_free.fs_empty_q == (f_fl_count == 0));
      h_state : assert (f_state <= IN_WRITE);
      h_tw : assert (!tw_valid || f_state == IN_WRITE);
      h_fill : assert (!f_filling || (f_held == 0 && f_fl_rd_ptr == 0 && !tw_valid));
    end
  end

  genvar g;
  genvar h;
  generate
    for (g = 0; g < NUM_TAGS; g = g + 1) begin : g_entry
      wire [TW-1:0] f_ent = u_dut.u_free.fs_mem_q[g];
      always @* begin
        if (rst_n && !f_init) begin
          h_fill_ent : assert (!f_filling || g >= f_init_cnt || f_ent == g);
          if (f_fl_valid[g]) begin
            h_ent_not_held : assert (!f_held[f_ent]);
            h_ent_not_fly : assert (!(f_fly && tw_tag == f_ent));
          end
        end
      end
      for (h = g + 1; h < NUM_TAGS; h = h + 1) begin : g_pair
        always @* begin
          if (rst_n && !f_init) begin
            h_ent_differ :
            assert (!(f_fl_valid[g] && f_fl_valid[h] && f_ent == u_dut.u_free.fs_mem_q[h]));
          end
        end
      end
    end
  endgenerate

endmodule
