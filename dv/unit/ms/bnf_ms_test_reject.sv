// ms_reject: codes that the node pipeline cannot decode are rejected by the decoder's code-table
// copy ("Layered min-sum decoder (bnf_ldpc_ms)", "Code-table checks"), and a job on a rejected
// code ends at once without a decode and without a hang. Code cb (the last resident code) is
// loaded three times with a changed image: (1) one layer's valid entry names the block column of
// another valid entry of the same layer and lane, (2) header word 2 gives four pairs per
// iteration (n_row = 4 * CPC), (3) an entry names a block column at BC_MAX or above (when the
// column field reaches it). After each load ms_code_reject must be set for cb only; hard jobs on
// cb must end with ok = 0, iter = 0 and nothing written, while jobs on the other codes decode as
// the reference model does. Then the original image is loaded again: ms_code_reject must clear
// and jobs on every code (cb included) must match the model.
class bnf_ms_test_reject extends bnf_ms_test_base;
  int cb;
  bit rejected;  // cb's image in the unit is a rejected one
  bit [31:0] saved[CTAB_WORDS];
  int unsigned n_rej_jobs;

  function new(virtual bnf_tb_ctl_if ctl, virtual bnf_tb_ctab_if ctab_vif,
               virtual bnf_tb_buf_if buf_vif, virtual bnf_tb_hs_if job_vif,
               virtual bnf_tb_hs_if res_vif, virtual bnf_tb_llr_if llr_vif);
    super.new("ms_reject", ctl, ctab_vif, buf_vif, job_vif, res_vif, llr_vif);
  endfunction

  virtual function void pick(int unsigned k, output int c, output string kind, output bit is_soft,
                             output int unsigned nerr);
    c = (k % 2 == 0) ? cb : $urandom_range(NUM_CODES - 1);
    kind = "random";
    is_soft = 1'b0;
    nerr = $urandom_range(ms_errors(c), 0);
  endfunction

  virtual function bnf_tb_job make_job(int unsigned k, int unsigned slot, int unsigned id);
    bnf_tb_job j = super.make_job(k, slot, id);
    if (rejected && j.code == cb) begin
      // no decode: ok = 0, iter = 0, nothing written
      j.kind = {j.kind, ", code rejected"};
      j.exp_ok = 1'b0;
      j.exp_iter = 0;
      for (int w = 0; w < WPS; w++) begin
        j.exp[w] = j.orig[w];
        j.exp_wr[w] = 1'b0;
      end
      n_rej_jobs++;
    end
    return j;
  endfunction

  // Loads cb's current image (codes.img[cb]) and checks the reject flags.
  task load_and_check(bit exp_rej, string what);
    load_code(cb);
    repeat (4) @(negedge ctl.clk);
    for (int c = 0; c < NUM_CODES; c++) begin
      n_checks++;
      if (ctl.code_reject[c] != ((c == cb) && exp_rej))
        fail($sformatf("%s: ms_code_reject = %b", what, ctl.code_reject[NUM_CODES-1:0]));
    end
    rejected = exp_rej;
  endtask

  // Finds two valid entries of one layer in the same lane; returns the second's index, -1 if none.
  function int find_pair(output int first);
    int layer_start = 0;
    first = -1;
    for (int e = 0; e < int'(codes.n_row[cb]); e++) begin
      bit [31:0] ent = codes.row_entry(cb, e);
      if (ent[30]) begin
        for (int f = layer_start; f < e; f++) begin
          bit [31:0] prev = codes.row_entry(cb, f);
          if (prev[30] && (f % CPC) == (e % CPC)) begin
            first = f;
            return e;
          end
        end
      end
      if (ent[31]) layer_start = e + 1;
    end
    return -1;
  endfunction

  virtual task body();
    int e1;
    int e2;
    set_stalls(10, 4);
    cb = NUM_CODES - 1;
    start();
    if (n_fail != 0) return;
    saved = codes.img[cb];
    // (1) a block column twice in one layer
    e2 = find_pair(e1);
    if (e2 < 0) begin
      fail("no layer with two valid entries in one lane");
      return;
    end
    codes.img[cb][CTAB_ROW_BASE+e2][17:8] = codes.img[cb][CTAB_ROW_BASE+e1][17:8];
    load_and_check(1'b1, $sformatf("entry %0d repeats the column of entry %0d", e2, e1));
    run_jobs(4 * NUM_CODES);
    // (2) four pairs per iteration
    codes.img[cb] = saved;
    codes.img[cb][2][11:0] = 12'(4 * CPC);
    load_and_check(1'b1, "four pairs per iteration");
    run_jobs(4);
    // (3) a block column beyond BC_MAX, where the 10-bit field reaches one
    if (BC_MAX < 1024) begin
      codes.img[cb] = saved;
      codes.img[cb][CTAB_ROW_BASE+e2][17:8] = 10'(BC_MAX + (e2 % CPC));
      load_and_check(1'b1, "a column at or above BC_MAX");
      run_jobs(4);
    end
    // the original image: accepted again, decoded as the model does
    codes.img[cb] = saved;
    load_and_check(1'b0, "original image");
    run_jobs(4 * NUM_CODES);
    report();
    $display("INFO: ms_reject: %0d jobs on rejected images", n_rej_jobs);
    n_checks++;
    if (n_rej_jobs < 6) fail($sformatf("only %0d jobs ran on rejected images", n_rej_jobs));
    if (n_ok == 0) fail("no job succeeded");
  endtask
endclass
