// bnf_sched_knobs: traffic and backpressure settings of one scheduler test. Percentages are
// chances per cycle or per item; weights choose among command kinds.
class bnf_sched_knobs;
  // commands
  int n_cmds         = 400;  // commands submitted per traffic phase
  int cmd_pct        = 60;  // chance per cycle that a command is offered
  int max_tags       = NUM_TAGS;  // tags in use at once
  int w_hrd          = 40;  // host read
  int w_brd          = 15;  // background read
  int w_wr           = 20;  // program (host or background ring)
  int w_er           = 10;  // erase
  int w_maint        = 5;  // reset, read ID, read status, get and set features
  int n_blocks       = 64;  // blocks drawn per die
  int die_lo         = 0;
  int die_hi         = NDIE - 1;
  // staging (DMA)
  int stg_start_max  = 20;  // first report this many cycles at most after insertion
  int stg_gap_max    = 20;  // cycles between reports of one program
  int stg_err_pct    = 0;  // programs whose staging fails
  // aborts
  int abort_pct      = 0;  // commands aborted at a random time after acceptance
  int abort_dly_max  = 300;
  int abort_done_pct = 0;  // chance that a done on cs_done_* meets an abort of its tag
  int abort_rr_pct   = 0;  // chance that a tag is aborted soon after one of its re-reads
  // re-reads
  int rr_pct         = 0;  // reads that get re-reads
  int rr_max         = 2;  // re-reads per such read
  int rr_gap_max     = 100;
  int rr_soft_pct    = 30;
  // codeword reports (rc_cw_*) of reads with a done of status OK
  int cw_dly_max     = 40;  // cycles from the done (and the last re-read) to the first report
  int cw_gap_max     = 10;  // cycles between the reports of one read
  int cw_ready_pct   = 70;
  // sequencers
  int op_ready_pct   = 70;
  int dur_min        = 5;
  int dur_max        = 60;
  int fail_pct       = 10;  // dones with a failure status
  int rq_pct         = 0;  // first reads answered with the requeue report (die given back)
  int offline_pm     = 0;  // dones (per mille) that take their die offline
  int done_gap_max   = 3;
  int ctx_tail_max   = 3;  // context still busy after a done
  int spont_pct      = 0;  // chance per cycle that an idle context turns busy
  int spont_max      = 20;
  // suspend and resume (cfg_susp_en, cfg_susp_reads, cfg_susp_time; sequencer behaviour)
  int sp_en          = 0;
  int sp_reads       = 8;
  int sp_time        = 1024;  // units of 64 cycles
  int sp_cross_pct   = 0;  // suspends that find the operation finishing (susp_done 1)
  int sp_lat_max     = 20;  // cycles from a suspend or resume to its done
  // cycles from a program's or erase's acceptance to its busy wait (data-in and command phases;
  // a suspend is acted on only in the busy wait), drawn from [pe_pre_min, pe_pre_max]
  int pe_pre_min     = 0;
  int pe_pre_max     = 0;
  // report sinks
  int done_ready_pct = 70;
  int drop_ready_pct = 70;
  int free_ready_pct = 70;
  // configuration and run
  int age_limit      = 2048;
  int resets         = 0;  // resets in the middle of traffic
  int max_cycles     = 400000;  // watchdog
endclass
