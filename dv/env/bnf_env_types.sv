// Types shared by the environment classes (included into bnf_env_pkg before the classes).

// Die states reported to the coverage class by the NAND die model
typedef enum int {
  DS_IDLE       = 0,  // ready, no operation
  DS_READ       = 1,  // array read (page or multi-plane)
  DS_CACHE      = 2,  // cache read: array busy while the cache register is output
  DS_PROGRAM    = 3,  // array program
  DS_ERASE      = 4,  // block erase
  DS_SUSPENDING = 5,  // suspend requested, not yet reached
  DS_SUSPENDED  = 6,  // program or erase suspended
  DS_RESET      = 7,  // reset (FFh) running
  DS_FEATURE    = 8,  // get or set features running
  DS_STUCK      = 9,  // stuck busy until a reset (fault injection)
  DS_PLANE_WAIT = 10  // first plane of a multi-plane command accepted (tDBSY)
} bnf_die_state_e;

// Error pattern of the NAND die model's reads
typedef enum int {
  ERR_ZERO   = 0,  // every read returns the stored bits
  ERR_RELIAB = 1,  // per-bit reliability against an offset-dependent threshold
  ERR_FIXED  = 2   // exactly n errors per codeword region at the offsets given
} bnf_err_mode_e;

// Failed-die modes of the NAND die model (bnf_nand_err::set_die_fail), for the cross-die XOR
// parity tests: a failed die either returns reads far beyond every decoder tier or never ends
// an array operation
typedef enum int {
  DF_NONE   = 0,  // the die works
  DF_UNCORR = 1,  // every bit of every read is replaced by noise: no tier corrects a codeword
  DF_STUCK  = 2   // every array operation holds ready/busy low until a die reset
} bnf_die_fail_e;

// Suspend events reported to the coverage class by the NAND die model (with the operation
// kind, DS_PROGRAM or DS_ERASE, or DS_IDLE for a suspend that found nothing running)
typedef enum int {
  SE_HELD     = 0,  // the die reached the suspended state
  SE_CROSS    = 1,  // the suspend crossed the operation's completion
  SE_BY_COUNT = 2,  // resume after SUSP_LIMIT reads
  SE_BY_TIME  = 3,  // resume after the SUSP_LIMIT time
  SE_DRAINED  = 4,  // resume before either limit (no read left to serve)
  SE_REREAD   = 5,  // a read at a non-default offset while suspended
  SE_SOFT     = 6,  // three reads of one page at three offsets while suspended
  SE_RESET    = 7   // a die reset (time-out) while suspended
} bnf_susp_event_e;

// Cache-read commands seen by the NAND die model (coverage)
typedef enum int {
  CF_FIRST  = 0,  // 31h after a page read: the chain opens
  CF_NEXT   = 1,  // 31h with the chain open (sequential)
  CF_RANDOM = 2,  // 00h-address-31h (random)
  CF_LAST   = 3   // 3Fh: the chain closes
} bnf_cache_form_e;

// Multi-plane operation kinds (coverage)
typedef enum int {
  MK_PROG  = 0,
  MK_READ  = 1,
  MK_ERASE = 2
} bnf_mp_kind_e;

// What ended a cache-read chain in a test (coverage)
typedef enum int {
  CB_PROGRAM = 0,  // a program to the die became due
  CB_SUSPEND = 1,  // a read that suspended a program of the die followed the chain
  CB_ABORT   = 2   // the chain's successor was aborted
} bnf_chain_break_e;
