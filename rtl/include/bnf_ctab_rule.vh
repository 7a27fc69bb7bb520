// The code-table rule: which header values make a code usable (the LDPC codec page, sections
// "Code structure" and "Code-table image"). The register file applies the whole rule
// (f_ctab_code_ok) to each header word 0 written; the column-major copies apply its block
// structure part (f_ctab_geom_ok) and the min-sum copy its row-major part (f_ctab_nrow_ok),
// so no copy takes a code that the register file refuses.
//
// Include inside a module body. The configuration values are inputs: every caller passes its
// parameters, so the tools fold them and the functions are small compares on the header fields.
// Fields: header word 0 [3:0] z_log2, [15:8] m_b, [25:16] n_b; word 1 [9:0] k_b; word 2 [11:0]
// n_row, [19:16] bch_t.

// Block structure: Z within the configuration, 4 <= m_b <= BR_MAX, m_b < n_b <= BC_MAX,
// k_b = n_b - m_b, and m_b and n_b multiples of W / Z, so that the information part, the
// parity part and the codeword fill whole buffer words (the units' word counts and the channel
// sequencer's codeword length assume it).
function f_ctab_geom_ok(input [3:0] z_log2, input [7:0] m_b, input [9:0] n_b, input [9:0] k_b,
                        input integer log2_z_max, input integer log2_w, input integer br_max,
                        input integer bc_max);
  reg [31:0] zl;
  reg [31:0] mb;
  reg [31:0] nb;
  reg [31:0] kb;
  reg [31:0] cpw_mask;
  begin
    zl = {28'd0, z_log2};
    mb = {24'd0, m_b};
    nb = {22'd0, n_b};
    kb = {22'd0, k_b};
    // columns per buffer word minus one (zl <= log2_z_max <= log2_w where it is used)
    cpw_mask = (32'd1 << (log2_w - zl)) - 32'd1;
    f_ctab_geom_ok = (zl <= log2_z_max) && (mb >= 32'd4) && (mb <= br_max) && (nb > mb) &&
        (nb <= bc_max) && (kb == nb - mb) && ((mb & cpw_mask) == 32'd0) &&
        ((nb & cpw_mask) == 32'd0);
  end
endfunction

// Row-major section: more than 4 * CPC entries per iteration (the min-sum node pipeline's
// finalize buffer and lookahead), a multiple of CPC, and within CTAB_ROW_MAX entries.
function f_ctab_nrow_ok(input [11:0] n_row, input integer cpc, input integer row_max);
  reg [31:0] nr;
  begin
    nr = {20'd0, n_row};
    f_ctab_nrow_ok = (nr > 4 * cpc) && (nr <= row_max) && ((nr & (cpc - 1)) == 32'd0);
  end
endfunction

// Information part: K_b * Z is the sector's information part, 8 * info_bytes bits, or with an
// outer BCH code (bch_t > 0) 8 * bch_info_bytes bits (the LDPC codec page, "Sector and
// codeword"): the DMA stages and returns that many bytes, and the outer BCH syndromes wait for
// the last word of the BCH parity in each decoder's write-back.
function f_ctab_info_ok(input [3:0] z_log2, input [9:0] k_b, input [3:0] bch_t,
                        input integer info_bytes, input integer bch_info_bytes);
  reg [31:0] bits;
  begin
    bits = {22'd0, k_b} << z_log2;
    f_ctab_info_ok = (bits == 8 * ((bch_t != 4'd0) ? bch_info_bytes : info_bytes));
  end
endfunction

// The whole rule for a header word 0 (its fields z_log2, m_b, n_b) written after words 1 and 2
// of its code (k_b, n_row, bch_t). A bch_t above the configuration's BCH_T_MAX never gets this
// far: the register file refuses that word 2 and then the code's header word 0.
function f_ctab_code_ok(input [3:0] z_log2, input [7:0] m_b, input [9:0] n_b, input [9:0] k_b,
                        input [11:0] n_row, input [3:0] bch_t, input integer log2_z_max,
                        input integer log2_w, input integer br_max, input integer bc_max,
                        input integer cpc, input integer info_bytes, input integer bch_info_bytes);
  begin
    f_ctab_code_ok = f_ctab_geom_ok(z_log2, m_b, n_b, k_b, log2_z_max, log2_w, br_max, bc_max) &&
        f_ctab_nrow_ok(n_row, cpc, 4 * bc_max + 2 * br_max) &&
        f_ctab_info_ok(z_log2, k_b, bch_t, info_bytes, bch_info_bytes);
  end
endfunction
