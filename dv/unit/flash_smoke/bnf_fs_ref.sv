// bnf_fs_ref: reference functions of the flash smoke test, written from the page
// "LDPC codec: formats and algorithms": CRC-32 as zlib computes it, the randomizer sequence and
// the codeword column layout; and from the page "Channel sequencer": the outcome of a suspend
// ("Suspend and resume") and the die state word ("Die state output").
class bnf_fs_ref;

  // Status codes and operation kinds.
  `include "bnf_defs.vh"

  // zlib CRC-32 (reflected polynomial 0xEDB88320, initial 0xFFFFFFFF, final inversion) of the
  // first n bytes.
  static function bit [31:0] crc32(input bit [7:0] data[], input int n);
    bit [31:0] c;
    c = 32'hFFFF_FFFF;
    for (int i = 0; i < n; i++) begin
      c = c ^ {24'h0, data[i]};
      for (int k = 0; k < 8; k++) begin
        c = c[0] ? ((c >> 1) ^ 32'hEDB8_8320) : (c >> 1);
      end
    end
    return ~c;
  endfunction

  // Randomizer mask of n bytes for a codeword: a 23-bit Fibonacci LFSR, x^23 + x^18 + 1, output
  // s[22] then s <= {s[21:0], s[22] ^ s[17]}; seed = RAND_SEED ^ {row, cw}, zero replaced by 1.
  // Codeword bit b (byte b/8, bit b%8) takes output b.
  static function void prbs_mask(input bit [22:0] rand_seed, input bit [19:0] row,
                                 input bit [2:0] cw, input int n, ref bit [7:0] mask[]);
    bit [22:0] s;
    bit        o;
    s = rand_seed ^ {row, cw};
    if (s == 23'h0) s = 23'h1;
    mask = new[n];
    for (int i = 0; i < n; i++) begin
      mask[i] = 8'h00;
      for (int k = 0; k < 8; k++) begin
        o = s[22];
        s = {s[21:0], s[22] ^ s[17]};
        mask[i][k] = o;
      end
    end
  endfunction

  // Bytes per codeword: N_b << (z_log2 - 3).
  static function int cw_bytes(input int n_b, input int z_log2);
    return n_b << (z_log2 - 3);
  endfunction

  // A codeword: 2,076 random bytes, their CRC-32 (least significant byte first, bytes
  // 2076..2079), random parity up to nbytes; corrupt = 1 flips one data bit after the CRC.
  static function void make_cw(input int nbytes, input bit corrupt, ref bit [7:0] cw[]);
    bit [31:0] crc;
    cw = new[nbytes];
    for (int i = 0; i < nbytes; i++) cw[i] = 8'($urandom);
    crc = crc32(cw, 2076);
    for (int i = 0; i < 4; i++) cw[2076+i] = crc[8*i+:8];
    if (corrupt) cw[100] = cw[100] ^ 8'h10;
  endfunction

  // Outcome of an OPK_SUSPEND for a die whose active engine holds a program or erase. finished:
  // the operation ended before the engine acted on the suspend (or ended in a time-out);
  // rd_wait: the die's read-waiting flag (sd_rd_wait) as the sequencer sees it when the engine
  // acts, in its main busy wait with no data segment of the channel outstanding; sent_before:
  // the suspend command went to the bus for this suspend op before (an erase retried after a
  // time-out with its suspend unresolved); st: the status byte read after the suspend command,
  // with the suspend bit (susp_bit, cfg_stat_susp_bit) or the ready bit (6) set. Gives whether
  // the suspend command goes to the die (now), the suspend op's done (status, susp_done) and
  // whether the engine then holds the operation (a resume is needed). Finished: no command,
  // susp_done = 1. Read-waiting flag clear and no command sent before: withdrawn, no command,
  // ABORTED with susp_done = 0, the operation goes on in its busy wait. Otherwise the command;
  // the suspend bit holds the operation (OK, susp_done = 0), the ready bit means the suspend
  // crossed the operation's completion (OK, susp_done = 1).
  static function void susp_expect(input bit finished, input bit rd_wait, input bit sent_before,
                                   input bit [7:0] st, input int susp_bit, output bit sent,
                                   output bit [7:0] status, output bit susp_done, output bit held);
    sent      = 1'b0;
    status    = ST_OK;
    susp_done = 1'b0;
    held      = 1'b0;
    if (finished) begin
      susp_done = 1'b1;
    end else if (!rd_wait && !sent_before) begin
      status = ST_ABORTED;
    end else begin
      sent = 1'b1;
      if (st[susp_bit]) held = 1'b1;
      else if (st[6]) susp_done = 1'b1;
    end
  endfunction

  // Die state word of one die: [0] the active engine holds an operation, [4:1] its kind, [5] the
  // other engine holds one (suspended, its suspend being resolved, or its done pending after
  // the suspend), [9:6] its kind, [10] offline, [11] resume pending; kinds zero when not held.
  static function bit [15:0] die_state(input bit act, input bit [3:0] act_kind, input bit oth,
                                       input bit [3:0] oth_kind, input bit offline,
                                       input bit res_pend);
    return {4'h0, res_pend, offline, oth ? oth_kind : 4'h0, oth, act ? act_kind : 4'h0, act};
  endfunction

endclass
