// bnf_dec_mon_pkg: the decode events that the bound monitor bnf_dec_mon records for the
// scoreboard's per-codeword checks (bnf_dec_track). Recording is off until a test enables it.
package bnf_dec_mon_pkg;

  typedef enum int {
    DEV_ARRIVE = 0,  // ph_cw handshake: a codeword's read data is in a slot
    DEV_BF_RES = 1,  // bf_res handshake of a bit-flip decoder
    DEV_MS_JOB = 2,  // ms_job handshake (soft or hard job of a context)
    DEV_MS_RES = 3,  // ms_res handshake
    DEV_RC_RD  = 4,  // rc_rd handshake: a re-read request
    DEV_RC_CW  = 5   // rc_cw handshake: the codeword report
  } dev_kind_e;

  typedef struct {
    dev_kind_e       kind;
    int              unit;      // channel (arrival) or decoder (bit-flip result)
    int              tag;
    int              slot;
    int              cw;
    int              ctx;
    bit              rctx_vld;
    bit              ok;
    int              iter;
    int              flips;
    bit              is_soft;
    int              oset;
    int              status;
    int              tier;
    int              retry;
    bit              crc;
    longint unsigned cycle;
  } dev_t;

  bit enable = 1'b0;
  dev_t ev_q[$];

  // Ones counts of the codeword reports (bnf_ones_mon), recorded while ones_enable is set
  typedef struct {
    int              ch;
    int              ce;
    int              row;
    int              cw;
    bit              rctx_vld;
    int              ones;
    longint unsigned cycle;
  } ones_t;

  bit ones_enable = 1'b0;
  ones_t ones_q[$];

endpackage
