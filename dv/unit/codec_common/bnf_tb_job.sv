// One job of a codec unit test: its code, the slot whose words it may write (the encoder's
// slot, the bit-flip decoder's slot, the min-sum decoder's write-back slot), its tag or
// recovery context, the slot as it was before the job, the model's expected slot contents and
// which words the unit must write (each exactly once), the read request it must make, and the
// model's expected result fields.
class bnf_tb_job;
  typedef bit [W-1:0] word_t;

  int unsigned idx;
  int unsigned code;
  int unsigned slot;
  int unsigned id;  // encoder tag or decoder ctx
  string kind;
  bit is_soft;
  int unsigned nerr;
  bit exp_ok;
  int unsigned exp_iter;
  int unsigned exp_flips;
  word_t orig[WPS];
  word_t exp[WPS];
  bit exp_wr[WPS];
  int exp_rreq_len;  // words expected to be read from word 0, minus one; -1: none
  bit rreq_may_stop;  // the reads may end early (an aborted job): a prefix of the requests
  longint accept_cycle;
  longint done_cycle;
  longint valid_cycle;  // first cycle of the result's valid
  longint prev_done_cycle;  // the handshake of the unit's previous result, -1 for none

  function new(int unsigned idx, int unsigned code, int unsigned slot, int unsigned id);
    this.idx = idx;
    this.code = code;
    this.slot = slot;
    this.id = id;
    kind = "";
    exp_rreq_len = -1;
    accept_cycle = -1;
    done_cycle = -1;
    valid_cycle = -1;
    prev_done_cycle = -1;
  endfunction

  // Records the slot as it is now; expects it unchanged until told otherwise.
  function void snapshot(bnf_tb_buf_mem mem);
    for (int w = 0; w < WPS; w++) begin
      orig[w] = mem.read_word(slot, w);
      exp[w] = orig[w];
      exp_wr[w] = 1'b0;
    end
  endfunction

  // Expects words first .. first+n-1 to be written with the words of model workspace ws.
  function void expect_words(int ws, int first, int n);
    for (int w = first; w < first + n; w++) begin
      exp[w] = bnf_tb_ws::get_word(ws, w);
      exp_wr[w] = 1'b1;
    end
  endfunction

  function string describe();
    return $sformatf("job %0d (%s, code %0d, slot %0d, id %0d)", idx, kind, code, slot, id);
  endfunction
endclass
