// bnf_tlm_pred: the reference model's prediction of one command's completion.
//
// status and, where chk_info is set, word 1 of the entry (under info_mask); for reads the
// failed-codeword mask and, per codeword of the command, its outcome (status, tier, most
// iterations, flips, retry steps, CRC flag, the outer BCH step's flag and residual errors) and
// the sector data and host record expected in host memory; for programs the page image the die
// must hold afterwards. Completion word 3 [23:16] (member: the failing member index of a
// rebuild read, FFh when none; 00h for every other command); for a rebuild read its member
// list as fetched and the dies of its members' uncorrectable codewords (member reads carry tags
// of their own: not checked per codeword).
class bnf_tlm_pred;

  bnf_desc d;
  logic [7:0] status;
  bit chk_info;
  logic [31:0] info;
  logic [31:0] info_mask;
  logic [7:0] fail_mask;
  bit predictable;  // false: the die content is unknown (checked loosely)
  logic [7:0] member;  // completion word 3 [23:16]

  // Rebuild reads (Cross-die XOR parity): the member list and the members' decode history
  bit is_rebuild;
  int mem_die[$];
  int mem_row[$];
  int mem_code[$];
  int mem_uncorr_die[$];  // the die of every member codeword predicted uncorrectable

  // Reads, per codeword of the command
  int n_cw;
  logic [7:0] cw_status[];
  int cw_tier[];
  int cw_iter[];
  int cw_flips[];
  int cw_retry[];
  bit cw_crc[];
  byte unsigned exp_data[];  // n_cw * 2048
  byte unsigned exp_rec[];  // n_cw * 32
  // Outer BCH step (bnf_tlm_bch), per codeword of a read of a BCH-enabled code: corrected by
  // BCH, the residual errors of the first result the step checked (-1: none), and whether a
  // checked result had 1 .. t residual errors. Empty when no codeword was predicted.
  bit cw_bch[];
  int cw_resid[];
  bit cw_elig[];

  // Reads, the decode history of every codeword in decode order: the decoder runs, the
  // re-read requests and the array reads the die performs (the recovery ladder of the
  // Recovery controller page).
  int unsigned dec_hist[$];  // [31:28] codeword, [27:26] DK_*, [25] ok, [21:16] iter, [15:0] flips
  int unsigned rrd_hist[$];  // re-read request: [31:28] codeword, [8] soft, [3:0] oset
  int rd_off[$];  // array reads: the signed read offset of each
  logic [31:0] rd_feat[$];  // and the read-offset feature bytes in force
  int unsigned soft_t[8];  // soft decodes: bits per combiner table entry t = {b2, b1, b0}

  // Programs: the page image (PAGE_BYTES)
  byte unsigned page_img[];

  function new(bnf_desc d);
    this.d      = d;
    status      = ST_OK;
    chk_info    = 1'b0;
    info        = 32'h0;
    info_mask   = 32'hFFFF_FFFF;
    fail_mask   = 8'h00;
    predictable = 1'b1;
    member      = 8'h00;
    is_rebuild  = 1'b0;
    n_cw        = 0;
  endfunction

  function bit bch_of(int i);
    return i < cw_bch.size() ? cw_bch[i] : 1'b0;
  endfunction

  function int resid_of(int i);
    return i < cw_resid.size() ? cw_resid[i] : -1;
  endfunction

  function bit elig_of(int i);
    return i < cw_elig.size() ? cw_elig[i] : 1'b0;
  endfunction

  function string sprint();
    string s;
    s = $sformatf("status %02h", status);
    if (chk_info) s = {s, $sformatf(" info %08h/%08h", info, info_mask)};
    if (n_cw != 0) s = {s, $sformatf(" mask %02h", fail_mask)};
    if (is_rebuild) s = {s, $sformatf(" member %02h of %0d", member, mem_die.size())};
    for (int i = 0; i < n_cw; i++)
    s = {
      s,
      $sformatf(
          " [cw%0d %02h t%0d i%0d f%0d r%0d%s%s]",
          d.cw_start + i,
          cw_status[i],
          cw_tier[i],
          cw_iter[i],
          cw_flips[i],
          cw_retry[i],
          cw_crc[i] ? " crc" : "",
          (i < cw_bch.size() && cw_bch[i]) ? " bch" : ""
      )
    };
    return s;
  endfunction

endclass
