// The resident codes of the configuration under test: reads each code-table image
// (dv/tests/cases/codes_<cfg>_<n>.hex), loads it into the reference model, and checks the image
// header and the model's fields against the resident-code table of "LDPC codec: formats and
// algorithms". Also an H*c check of its own (h_zero) from the image.
class bnf_tb_codes;
  int unsigned z_log2[NUM_CODES];
  int unsigned z[NUM_CODES];
  int unsigned m_b[NUM_CODES];
  int unsigned n_b[NUM_CODES];
  int unsigned k_b[NUM_CODES];
  int unsigned n_col[NUM_CODES];
  int unsigned n_row[NUM_CODES];
  int unsigned img_len[NUM_CODES];
  bit [31:0] img[NUM_CODES][CTAB_WORDS];
  string path[NUM_CODES];

  // Resident-code table of "LDPC codec: formats and algorithms": M_b and N_b of code n.
  static function int unsigned spec_m_b(int c);
`ifdef BNF_CFG_BOOT
    return (c == 0) ? 56 : 48;
`else
    return 14 - 2 * c;
`endif
  endfunction

  static function int unsigned spec_n_b(int c);
`ifdef BNF_CFG_BOOT
    return (c == 0) ? 576 : 568;
`else
    return 144 - 2 * c;
`endif
  endfunction

  function int unsigned info_words(int c);
    return k_b[c] * z[c] / W;
  endfunction

  function int unsigned cw_words(int c);
    return n_b[c] * z[c] / W;
  endfunction

  function int unsigned info_bits(int c);
    return k_b[c] * z[c];
  endfunction

  function int unsigned cw_bits(int c);
    return n_b[c] * z[c];
  endfunction

  // Reads one image file; returns "" or the reason it is not usable.
  function string read_image(int c);
    int fd;
    string line;
    bit [31:0] word;
    int n;
    fd = $fopen(path[c], "r");
    if (fd == 0) return $sformatf("cannot open %s", path[c]);
    n = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() >= 2 && line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", word) != 1) continue;
      if (n >= CTAB_WORDS) begin
        $fclose(fd);
        return $sformatf("%s holds more than %0d words", path[c], CTAB_WORDS);
      end
      img[c][n] = word;
      n++;
    end
    $fclose(fd);
    img_len[c] = n;
    if (n != CTAB_WORDS)
      return $sformatf("%s holds %0d words, the image format has %0d", path[c], n, CTAB_WORDS);
    return "";
  endfunction

  // Loads every resident code; returns "" or the first problem found.
  function string load_all(string dir);
    string why;
    for (int c = 0; c < NUM_CODES; c++) begin
      path[c] = $sformatf("%s/codes_%s_%0d.hex", dir, CFG_NAME, c);
      why = read_image(c);
      if (why != "") return why;
      if (bnf_m_load_code(c, path[c]) != 0) return $sformatf("reference model refused %s", path[c]);
      z_log2[c] = bnf_m_code_field(c, 0);
      m_b[c] = bnf_m_code_field(c, 1);
      n_b[c] = bnf_m_code_field(c, 2);
      k_b[c] = bnf_m_code_field(c, 3);
      n_col[c] = bnf_m_code_field(c, 4);
      n_row[c] = bnf_m_code_field(c, 5);
      z[c] = 1 << z_log2[c];
      why = check_fields(c);
      if (why != "") return why;
    end
    return "";
  endfunction

  function string check_fields(int c);
    bit [31:0] h0 = img[c][0];
    bit [31:0] h1 = img[c][1];
    bit [31:0] h2 = img[c][2];
    if (z[c] != Z_MAX)
      return $sformatf("code %0d: Z = %0d, the resident codes have %0d", c, z[c], Z_MAX);
    if (m_b[c] != spec_m_b(c) || n_b[c] != spec_n_b(c) || k_b[c] != n_b[c] - m_b[c])
      return $sformatf(
          "code %0d: M_b %0d N_b %0d K_b %0d differ from the resident-code table",
          c,
          m_b[c],
          n_b[c],
          k_b[c]
      );
    if (32'(h0[3:0]) != z_log2[c] || 32'(h0[15:8]) != m_b[c] || 32'(h0[25:16]) != n_b[c] ||
        32'(h1[9:0]) != k_b[c] || 32'(h1[27:16]) != n_col[c] || 32'(h2[11:0]) != n_row[c])
      return $sformatf("code %0d: image header differs from the model's fields", c);
    // information columns of weight 3 or 4 (weight 3 where a layer's ROW_W_MAX = 64 edges
    // cannot hold weight 4), the parity part 3 + 2 * (M_b - 1) circulants
    if (n_col[c] > 4 * k_b[c] + 3 + 2 * (m_b[c] - 1) || n_col[c] < 3 * k_b[c] + 3 + 2 *
        (m_b[c] - 1))
      return $sformatf("code %0d: %0d circulants do not fit the code structure", c, n_col[c]);
    if (n_row[c] < n_col[c] || (CPC == 2 && n_row[c] % 2 != 0) || (CPC == 1 &&
        n_row[c] != n_col[c]))
      return $sformatf(
          "code %0d: %0d row-major entries do not fit %0d circulants", c, n_row[c], n_col[c]
      );
    return "";
  endfunction

  // H*c = 0 for the codeword in model workspace ws, computed here from the column-major entries
  // of the image (independent of the model): block row i's syndrome is the XOR of rot(c_j, s)
  // over its circulants (i, j, s), rot(v, s)[r] = v[(r + s) mod Z].
  function bit h_zero(int c, int ws);
    bit [Z_MAX-1:0] syn[BR_MAX];
    bit [Z_MAX-1:0] v;
    bit [2*Z_MAX-1:0] vv;
    bit [31:0] ent;
    int unsigned wpc = z[c] / 32;
    for (int i = 0; i < BR_MAX; i++) syn[i] = '0;
    for (int e = 0; e < n_col[c]; e++) begin
      ent = img[c][CTAB_COL_BASE+e];
      for (int k = 0; k < Z_MAX / 32; k++) begin
        v[32*k+:32] = bnf_m_ws_get(ws, 32'(ent[23:14]) * wpc + k);
      end
      vv = {v, v} >> ent[7:0];
      // a block row outside the code makes the image unusable
      if (int'(ent[13:8]) >= BR_MAX) return 1'b0;
      syn[int'(ent[13:8])] ^= vv[Z_MAX-1:0];
    end
    for (int i = 0; i < BR_MAX; i++) if (syn[i] != '0) return 1'b0;
    return 1'b1;
  endfunction

  function bit [31:0] row_entry(int c, int e);
    return img[c][CTAB_ROW_BASE+e];
  endfunction

  // Block columns of layer i (valid row-major entries only).
  function void layer_cols(int c, int i, ref int cols[$]);
    int layer = 0;
    bit [31:0] ent;
    cols.delete();
    for (int e = 0; e < n_row[c]; e++) begin
      ent = row_entry(c, e);
      if (layer == i && ent[30]) cols.push_back(int'(ent[17:8]));
      if (ent[31]) layer++;
    end
  endfunction

  // Number of pairs of consecutive layers (i, i+1) that share a block column.
  function int shared_layer_pairs(int c);
    int a[$];
    int b[$];
    int n = 0;
    bit hit;
    for (int i = 0; i + 1 < m_b[c]; i++) begin
      layer_cols(c, i, a);
      layer_cols(c, i + 1, b);
      hit = 0;
      foreach (a[x]) foreach (b[y]) if (a[x] == b[y]) hit = 1;
      n += hit;
    end
    return n;
  endfunction
endclass
