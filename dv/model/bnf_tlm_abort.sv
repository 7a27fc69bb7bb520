// bnf_tlm_abort: the reference model's prediction for a command aborted by command id.
//
// From the Queue manager page (sections Abort, Dispatch, Pieces and status) and the
// Interfaces page ("Abort broadcast"; "Status codes"): an aborted command completes exactly
// once with ABORTED. A read aborted before its array operation reached the die completes on
// the scheduler's ABORTED report alone: every codeword in the failed-codeword mask and word 1
// zero. A read aborted once its operation was on the die reports each codeword, ABORTED or,
// for a codeword that reached the host before the abort, OK: its mask and decode summary are
// not predictable, and its sector data is not checked. An aborted program is not programmed
// when it was aborted before its data went to the die. A command that is not open (still in
// its ring, or completed) is not found by the abort and runs as predicted.
class bnf_tlm_abort;

  // Stages at which a test aborts a command (also the coverage bins).
  localparam int STG_RING = 0;  // in the ring, not fetched: not found
  localparam int STG_PRED = 1;  // in the tag table, waiting for a same-block predecessor
  localparam int STG_QUEUED = 2;  // eligible, queued at a busy die
  localparam int STG_DATA_OUT = 3;  // read data-out on the PHY
  localparam int STG_STAGING = 4;  // program staging (host data read)
  localparam int STG_REREAD = 5;  // codewords in the decoders, a retry re-read queued
  localparam int STG_DONE = 6;  // already completed: not found

  // Changes the prediction p of a found command into its aborted completion; on_die tells
  // whether its array operation had reached the die.
  static function void expect_aborted(bnf_tlm_model m, bnf_tlm_pred p, bit on_die);
    bnf_desc d;
    d = p.d;
    p.status = ST_ABORTED;
    if (d.opc == DOP_READ) begin
      if (!on_die) begin
        m.fail_cmd(p, ST_ABORTED);
      end else begin
        p.chk_info    = 1'b0;
        p.predictable = 1'b0;
        foreach (p.cw_status[i]) p.cw_status[i] = ST_ABORTED;
      end
    end else if (d.opc == DOP_PROGRAM) begin
      p.chk_info = 1'b0;
      if (on_die) begin
        m.mark_unknown(d.die, int'(d.row));
      end else begin
        m.img.delete(m.key(d.die, int'(d.row)));
        if (m.unknown.exists(m.key(d.die, int'(d.row))))
          m.unknown.delete(m.key(d.die, int'(d.row)));
      end
    end else begin
      p.chk_info = 1'b0;
    end
  endfunction

endclass
