// bnf_cov: functional coverage of the top-level tests (--coverage-user).
//
// Sampled by the environment: descriptor opcodes by ring, completion status, die states, decoder
// outcomes (tier and iteration bucket, from the reference model's prediction that the
// completion then confirmed), AXI responses by direction, PHY command bytes, suspend events
// (program or erase suspended, crossing its completion, resumed by count, by time or drained,
// re-read, soft read and die reset while suspended), multi-plane operations with a plane
// failure, cache-read commands, chain ends and time-outs with a chain open; the crosses of
// command kind by die state, recovery tier by code, and suspend by operation by read class.
// The values are read from the coverage database (verilator_coverage), not from
// get_coverage().
class bnf_cov;

  // Command kinds of cg_cmd_die: the first command byte of an operation, from the die model
  localparam int CK_READ = 0;  // 00h (page, cache or multi-plane read setup)
  localparam int CK_PROG = 1;  // 80h
  localparam int CK_ERASE = 2;  // 60h
  localparam int CK_STATUS = 3;  // 70h, 78h
  localparam int CK_RESET = 4;  // FFh
  localparam int CK_OTHER = 5;  // 90h, EEh, EFh
  localparam int CK_SUSPEND = 6;  // the suspend opcode
  localparam int CK_RESUME = 7;  // the resume opcode
  // Die states of cg_cmd_die, in this order of precedence
  localparam int CD_SUSPENDED = 0;  // a program or erase suspended
  localparam int CD_CHAIN = 1;  // a cache-read chain open
  localparam int CD_BUSY = 2;  // an array operation running
  localparam int CD_IDLE = 3;
  // Read classes of cg_susp_rd, for a read served while a program or erase is suspended
  localparam int RC_FIRST = 0;  // a read at the default offset
  localparam int RC_REREAD = 1;  // a read at a retry offset
  localparam int RC_SOFT = 2;  // the third read of a soft read (three offsets of one row)

  covergroup cg_desc with function sample (int opc, int ring);
    cp_opc: coverpoint opc {
      bins read = {1};
      bins prog = {2};
      bins erase = {3};
      bins reset = {4};
      bins read_id = {5};
      bins read_status = {6};
      bins get_features = {7};
      bins set_features = {8};
      bins unknown = {[9 : 255], 0};
    }
    cp_ring: coverpoint ring {bins ring[] = {[0 : 3]};}
    x_opc_ring: cross cp_opc, cp_ring;
  endgroup

  covergroup cg_cpl with function sample (int status);
    cp_status: coverpoint status {
      bins ok = {8'h00};
      bins invalid = {8'h01};
      bins fetch_err = {8'h02};
      bins host_rd_err = {8'h03};
      bins host_wr_err = {8'h04};
      bins prog_fail = {8'h05};
      bins erase_fail = {8'h06};
      bins timeout = {8'h07};
      bins uncorr = {8'h08};
      bins int_data_err = {8'h09};
      bins aborted = {8'h0A};
      bins die_offline = {8'h0B};
    }
  endgroup

  covergroup cg_die with function sample (int state);
    cp_state: coverpoint state {
      bins idle = {DS_IDLE};
      bins read = {DS_READ};
      bins cache = {DS_CACHE};
      bins prog = {DS_PROGRAM};
      bins erase = {DS_ERASE};
      bins suspending = {DS_SUSPENDING};
      bins suspended = {DS_SUSPENDED};
      bins reset = {DS_RESET};
      bins feature = {DS_FEATURE};
      bins stuck = {DS_STUCK};
      bins plane_wait = {DS_PLANE_WAIT};
    }
  endgroup

  covergroup cg_dec with function sample (int tier, int iter);
    cp_tier: coverpoint tier {
      bins bit_flip = {0}; bins hard_min_sum = {1}; bins retry = {2}; bins soft_ms = {3};
    }
    cp_iter: coverpoint iter {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 3]};
      bins some = {[4 : 9]};
      bins many = {[10 : 63]};
    }
    x_tier_iter: cross cp_tier, cp_iter{
      // A min-sum decode succeeds at the end of an iteration, with iter = k + 1 >= 1 (Layered
      // min-sum decoder page, the decision); only a failed result has zero iterations, and
      // this group samples corrected codewords only.
      ignore_bins hard_ms_none = binsof (cp_tier.hard_min_sum) && binsof (cp_iter.none);
      // As above, for the soft min-sum decode.
      ignore_bins soft_ms_none = binsof (cp_tier.soft_ms) && binsof (cp_iter.none);
    }
  endgroup

  // Recovery ladder, from the per-codeword checks: the tier each codeword ended at with its
  // outcome (0 corrected, 1 uncorrectable, 2 CRC mismatch after a zero syndrome; only soft
  // decoding ends uncorrectable), the retry steps a codeword went through (and whether its last
  // step corrected it), and the combiner table entries that soft decodes used.
  covergroup cg_rcv with function sample (int tier, int outcome);
    cp_end: coverpoint 3 * tier + outcome {
      bins bit_flip_ok = {0};
      bins bit_flip_crc = {2};
      bins hard_min_sum_ok = {3};
      bins hard_min_sum_crc = {5};
      bins retry_ok = {6};
      bins retry_crc = {8};
      bins soft_ok = {9};
      bins soft_uncorr = {10};
      bins soft_crc = {11};
    }
  endgroup

  covergroup cg_ladder with function sample (int step, bit corrected);
    cp_step: coverpoint step {bins step[] = {[1 : 8]};}
    cp_corrected: coverpoint corrected {bins passed = {0}; bins corrected = {1};}
  endgroup

  covergroup cg_soft_llr with function sample (int t);
    cp_entry: coverpoint t {bins entry[] = {[0 : 7]};}
  endgroup

  covergroup cg_axi with function sample (int is_write, int resp);
    cp_dir: coverpoint is_write {bins read = {0}; bins write = {1};}
    cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
    x_dir_resp: cross cp_dir, cp_resp;
  endgroup

  covergroup cg_phy with function sample (int cmd);
    cp_cmd: coverpoint cmd {
      bins read_setup = {8'h00};
      bins read_confirm = {8'h30};
      bins cache_seq = {8'h31};
      bins cache_end = {8'h3F};
      bins mp_read = {8'h32};
      bins col_change = {8'h05};
      bins col_change_enh = {8'h06};
      bins col_confirm = {8'hE0};
      bins prog_setup = {8'h80};
      bins prog_confirm = {8'h10};
      bins mp_prog = {8'h11};
      bins erase_setup = {8'h60};
      bins erase_confirm = {8'hD0};
      bins reset = {8'hFF};
      bins read_id = {8'h90};
      bins status = {8'h70};
      bins status_enh = {8'h78};
      bins get_features = {8'hEE};
      bins set_features = {8'hEF};
      bins suspend = {8'h84};
      bins resume = {8'hD2};
    }
  endgroup

  // The recovery-ladder groups.
  function void new_rcv_groups();
    cg_rcv = new();
    cg_ladder = new();
    cg_soft_llr = new();
  endfunction

  // Suspend and resume, from the die model: operation kind crossed with the event
  covergroup cg_susp with function sample (int kind, int ev);
    cp_kind: coverpoint kind {bins prog = {DS_PROGRAM}; bins erase = {DS_ERASE};}
    cp_ev: coverpoint ev {
      bins held = {SE_HELD};
      bins cross_cpl = {SE_CROSS};
      bins by_count = {SE_BY_COUNT};
      bins by_time = {SE_BY_TIME};
      bins drained = {SE_DRAINED};
      bins reread = {SE_REREAD};
      bins soft_read = {SE_SOFT};
      bins reset = {SE_RESET};
    }
    x_kind_ev: cross cp_kind, cp_ev;
  endgroup

  // Error log fill level when the error_log test reads it, and whether records were dropped.
  covergroup cg_log with function sample (int fill, bit dropped);
    cp_fill: coverpoint fill {bins empty = {0}; bins partial = {[1 : 15]}; bins full = {16};}
    cp_drop: coverpoint dropped {bins none = {0}; bins dropped = {1};}
  endgroup

  // Where a command was aborted (the stages of bnf_tlm_abort) and its completion status.
  covergroup cg_abort with function sample (int stage, int status);
    cp_stage: coverpoint stage {
      bins ring = {0};
      bins predecessor = {1};
      bins queued = {2};
      bins data_out = {3};
      bins staging = {4};
      bins reread = {5};
      bins completed = {6};
    }
    cp_status: coverpoint status {bins ok = {8'h00}; bins aborted = {8'h0A};}
  endgroup

  // Multi-plane operations, from the die model (read, program, erase) and the multi-plane
  // tests (a read plane that needed the recovery ladder): kind crossed with a plane failure
  covergroup cg_mp with function sample (int kind, bit plane_fail);
    cp_kind: coverpoint kind {
      bins prog = {MK_PROG}; bins read = {MK_READ}; bins erase = {MK_ERASE};
    }
    cp_fail: coverpoint plane_fail {bins none = {0}; bins one_plane = {1};}
    x_kind_fail: cross cp_kind, cp_fail;
  endgroup

  // Cache-read commands, from the die model
  covergroup cg_cache with function sample (int form);
    cp_form: coverpoint form {
      bins first = {CF_FIRST};
      bins next = {CF_NEXT};
      bins random = {CF_RANDOM};
      bins last = {CF_LAST};
    }
  endgroup

  // What ended a cache-read chain (the cache-read test)
  covergroup cg_cache_brk with function sample (int cause);
    cp_cause: coverpoint cause {
      bins by_program = {CB_PROGRAM}; bins by_suspend = {CB_SUSPEND}; bins by_abort = {CB_ABORT};
    }
  endgroup

  // A die reset (after a ready/busy time-out) with a cache-read chain open, from the die model:
  // whether the next page was in the cache register and whether the array was still reading
  covergroup cg_cache_to with function sample (bit in_cache, bit array_busy);
    cp_in_cache: coverpoint in_cache {bins empty = {0}; bins next_page = {1};}
    cp_array: coverpoint array_busy {bins idle = {0}; bins reading = {1};}
  endgroup

  // Command kind by die state, from the die model at each operation's first command byte.
  covergroup cg_cmd_die with function sample (int kind, int dstate);
    cp_kind: coverpoint kind {
      bins read = {CK_READ};
      bins prog = {CK_PROG};
      bins erase = {CK_ERASE};
      bins status = {CK_STATUS};
      bins reset = {CK_RESET};
      bins other = {CK_OTHER};
      bins suspend = {CK_SUSPEND};
      bins resume = {CK_RESUME};
    }
    cp_dstate: coverpoint dstate {
      bins suspended = {CD_SUSPENDED};
      bins chain_open = {CD_CHAIN};
      bins busy = {CD_BUSY};
      bins idle = {CD_IDLE};
    }
    // The combinations that no correct run makes (Verilator 5.052 does not implement the
    // explicit bins of a cross and counts them all; dv/coverage/cov_report.py reads these
    // declarations, leaves the bins out of the totals and fails when one of them is hit).
    x_kind_dstate: cross cp_kind, cp_dstate{
      // Only reads (default, retry and soft offsets), status, resume, reset and the set features
      // of a read offset go to a die whose program or erase is suspended (Die scheduler and
      // Channel sequencer pages, suspend and resume): a program or erase there would be a
      // second array operation under a suspended one.
      ignore_bins prog_suspended = binsof (cp_kind.prog) && binsof (cp_dstate.suspended);
      // As above, for an erase.
      ignore_bins erase_suspended = binsof (cp_kind.erase) && binsof (cp_dstate.suspended);
      // While the array is busy the die takes only status and reset, and the suspend of a
      // program or erase (ONFI; the command subset has no cache program).
      ignore_bins prog_busy = binsof (cp_kind.prog) && binsof (cp_dstate.busy);
      // As above, for an erase.
      ignore_bins erase_busy = binsof (cp_kind.erase) && binsof (cp_dstate.busy);
      // As above, for a read setup outside a cache-read chain.
      ignore_bins read_busy = binsof (cp_kind.read) && binsof (cp_dstate.busy);
      // As above, for read ID and get or set features.
      ignore_bins other_busy = binsof (cp_kind.other) && binsof (cp_dstate.busy);
      // The sequencer closes a cache-read chain left open (3Fh and its busy wait) before any
      // other operation on the die (Channel sequencer page, "Cache reads").
      ignore_bins prog_chain = binsof (cp_kind.prog) && binsof (cp_dstate.chain_open);
      // As above, for an erase.
      ignore_bins erase_chain = binsof (cp_kind.erase) && binsof (cp_dstate.chain_open);
      // As above, for read ID and get or set features.
      ignore_bins other_chain = binsof (cp_kind.other) && binsof (cp_dstate.chain_open);
      // As above, for a suspend: a chain holds reads only, and reads are never suspended.
      ignore_bins suspend_chain = binsof (cp_kind.suspend) && binsof (cp_dstate.chain_open);
      // At most one suspend per operation, and none while one is held.
      ignore_bins suspend_suspended = binsof (cp_kind.suspend) && binsof (cp_dstate.suspended);
      // A resume follows a suspend of the same die before any other array operation: with the
      // operation suspended, or idle after a suspend that crossed its completion.
      ignore_bins resume_busy = binsof (cp_kind.resume) && binsof (cp_dstate.busy);
      // As above: no cache-read chain opens between a suspend and its resume.
      ignore_bins resume_chain = binsof (cp_kind.resume) && binsof (cp_dstate.chain_open);
    }
  endgroup

  // Recovery tier by code, from the per-codeword checks: the tier each codeword ended at and
  // the code of its command.
  covergroup cg_tier_code with function sample (int tier, int code);
    cp_tier: coverpoint tier {
      bins bit_flip = {0}; bins hard_min_sum = {1}; bins retry = {2}; bins soft_ms = {3};
    }
    // The configuration's resident codes: two at boot-2ch, four at enterprise-8ch
    cp_code: coverpoint code {
      bins code[] = {[0 : NUM_CODES - 1]};
    }
    x_tier_code: cross cp_tier, cp_code;
  endgroup

  // Suspend by operation by read class, from the die model at each read served while a
  // program or erase is suspended: the suspended operation, the read's class, and whether it
  // is the suspend's first read or a later one.
  covergroup cg_susp_rd with function sample (int kind, int cls, bit later);
    cp_kind: coverpoint kind {bins prog = {DS_PROGRAM}; bins erase = {DS_ERASE};}
    cp_cls: coverpoint cls {
      bins first = {RC_FIRST}; bins reread = {RC_REREAD}; bins soft_read = {RC_SOFT};
    }
    cp_pos: coverpoint later {bins first_read = {0}; bins later_read = {1};}
    x_kind_cls_pos: cross cp_kind, cp_cls, cp_pos{
      // The soft-read class is the third of three reads of one row at three offsets, so it is
      // never the first read of a suspend.
      ignore_bins soft_first_prog = binsof(cp_kind.prog) && binsof(cp_cls.soft_read) &&
          binsof(cp_pos.first_read);
      // As above, under a suspended erase.
      ignore_bins soft_first_erase = binsof(cp_kind.erase) && binsof(cp_cls.soft_read) &&
          binsof(cp_pos.first_read);
    }
  endgroup

  // The cross-coverage groups of a NAND controller's sign-off.
  function void new_cross_groups();
    cg_cmd_die   = new();
    cg_tier_code = new();
    cg_susp_rd   = new();
  endfunction

  // The multi-plane and cache-read groups.
  function void new_mp_groups();
    cg_mp = new();
    cg_cache = new();
    cg_cache_brk = new();
    cg_cache_to = new();
  endfunction

  function new();
    cg_susp = new();
    cg_desc = new();
    cg_cpl  = new();
    cg_die  = new();
    cg_dec  = new();
    cg_axi  = new();
    cg_phy  = new();
    new_rcv_groups();
    // the groups of the error-log and abort tests
    begin : g_err_groups
      cg_log   = new();
      cg_abort = new();
    end
    new_mp_groups();
    new_cross_groups();
  endfunction

endclass
