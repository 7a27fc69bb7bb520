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
