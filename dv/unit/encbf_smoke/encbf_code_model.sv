// encbf_code_model: one code-table image and a small behavioural model of the encoder and the
// bit-flip decoder written from the Codec page ("Code structure", "Encoding", "Bit-flip
// decoding"), sequential and column by column, for the smoke test.
class encbf_code_model;
  bit [31:0] img[IMG_WORDS];
  int img_len;
  int z_log2;
  int z;
  int m_b;
  int n_b;
  int k_b;
  int n_col;
  int ncirc[BC_MAX];
  int crow[BC_MAX][CIRC_MAX];
  int cshift[BC_MAX][CIRC_MAX];

  // Reads a .hex image: "//" comment lines, then one 8-digit hex word per line.
  function string load(string path);
    int fd;
    string line;
    bit [31:0] w;
    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open %s", path);
    img_len = 0;
    while (!$feof(
        fd
    )) begin
      line = "";
      void'($fgets(line, fd));
      if (line.len() < 8) continue;
      if (line.substr(0, 1) == "//") continue;
      if ($sscanf(line, "%h", w) != 1) continue;
      if (img_len < IMG_WORDS) img[img_len] = w;
      img_len++;
    end
    $fclose(fd);
    if (img_len == 0) return $sformatf("%s holds no word", path);
    z_log2 = img[0][3:0];
    z = 1 << z_log2;
    m_b = img[0][15:8];
    n_b = img[0][25:16];
    k_b = img[1][9:0];
    n_col = img[1][27:16];
    if (z > Z_MAX || n_b > BC_MAX || m_b > BR_MAX || k_b != n_b - m_b)
      return $sformatf("%s: header outside this configuration", path);
    foreach (ncirc[j]) ncirc[j] = 0;
    for (int e = 0; e < n_col; e++) begin
      bit [31:0] ent = img[16+e];
      int col = ent[23:14];
      if (ncirc[col] >= CIRC_MAX)
        return $sformatf("%s: column %0d has too many circulants", path, col);
      crow[col][ncirc[col]]   = ent[13:8];
      cshift[col][ncirc[col]] = ent[7:0];
      ncirc[col]++;
    end
    return "";
  endfunction

  // rot(v, s)[r] = v[(r + s) mod Z], zero at and above Z.
  function colv_t rot(colv_t v, int s);
    colv_t o = '0;
    for (int r = 0; r < z; r++) o[r] = v[(r+s)%z];
    return o;
  endfunction

  function colv_t zmask();
    colv_t m = '0;
    for (int r = 0; r < z; r++) m[r] = 1'b1;
    return m;
  endfunction

  // Encoding by the recurrence of the Codec page; cw gets all N_b columns.
  function void encode(colv_t info[], ref colv_t cw[]);
    colv_t lambda[] = new[m_b];
    colv_t p0 = '0;
    int rmid = m_b / 2;
    cw = new[n_b];
    foreach (lambda[i]) lambda[i] = '0;
    for (int j = 0; j < k_b; j++) begin
      cw[j] = info[j] & zmask();
      for (int t = 0; t < ncirc[j]; t++) lambda[crow[j][t]] ^= rot(cw[j], cshift[j][t]);
    end
    foreach (lambda[i]) p0 ^= lambda[i];
    cw[k_b]   = p0;
    cw[k_b+1] = lambda[0] ^ rot(p0, 1);
    for (int t = 1; t <= m_b - 2; t++) begin
      cw[k_b+t+1] = lambda[t] ^ cw[k_b+t] ^ ((t == rmid) ? p0 : colv_t'(0));
    end
  endfunction

  function void syndrome(colv_t cw[], ref colv_t s[]);
    s = new[m_b];
    foreach (s[i]) s[i] = '0;
    for (int j = 0; j < n_b; j++) begin
      for (int t = 0; t < ncirc[j]; t++) s[crow[j][t]] ^= rot(cw[j], cshift[j][t]);
    end
  endfunction

  function int weight(colv_t s[]);
    int w = 0;
    foreach (s[i]) w += $countones(s[i]);
    return w;
  endfunction

  // Bit-flip decoding with BF_LAG = 4: column j sees the updates of columns 0 .. j - 5.
  function bit bf_decode(colv_t cin[], int max_iter, int thr_w[3], int thr_t[4], output int iter,
                         output int flips, ref colv_t cout[]);
    colv_t s[];
    colv_t f[] = new[n_b];
    int w;
    int t;
    cout = new[n_b];
    foreach (cout[j]) cout[j] = cin[j] & zmask();
    syndrome(cout, s);
    w = weight(s);
    iter = 0;
    flips = 0;
    while (w != 0) begin
      if (iter >= max_iter) break;
      iter++;
      t = (w >= thr_w[0]) ? thr_t[0] : (w >= thr_w[1]) ? thr_t[1] :
          (w >= thr_w[2]) ? thr_t[2] : thr_t[3];
      for (int j = 0; j < n_b; j++) begin
        int cnt [Z_MAX];
        int thr;
        if (j >= 5) apply(j - 5, f[j-5], s);
        foreach (cnt[k]) cnt[k] = 0;
        for (int c = 0; c < ncirc[j]; c++) begin
          colv_t un = rot(s[crow[j][c]], (z - cshift[j][c]) % z);
          for (int k = 0; k < z; k++) cnt[k] += un[k];
        end
        thr  = (t < ncirc[j]) ? t : ncirc[j];
        f[j] = '0;
        for (int k = 0; k < z; k++) f[j][k] = (cnt[k] >= thr);
        cout[j] ^= f[j];
        flips += $countones(f[j]);
      end
      for (int j = (n_b >= 5 ? n_b - 5 : 0); j < n_b; j++) apply(j, f[j], s);
      w = weight(s);
    end
    if (flips > 65535) flips = 65535;
    return (w == 0);
  endfunction

  function void apply(int j, colv_t fj, ref colv_t s[]);
    for (int c = 0; c < ncirc[j]; c++) s[crow[j][c]] ^= rot(fj, cshift[j][c]);
  endfunction
endclass
