// bnf_sched_cmd: one command as the queue manager sends it (qm_cmd_*), with the testbench's
// plan for it: staging timing and failure, abort time and re-reads.
class bnf_sched_cmd;
  int        tag;
  int        ring;
  int        kind;
  int        die;
  bit [19:0] row;
  int        cws;
  int        cwc;
  int        code;
  bit [ 7:0] faddr;
  bit [31:0] fdata;
  bit        nopair;
  bit        nocache;
  // plan
  int        stg_start;  // cycles after acceptance to the first staging report
  int        stg_gap;  // cycles between staging reports at most
  int        stg_err_at;  // staging fails after this many codewords (-1: never)
  int        abort_dly;  // cycles after acceptance to the abort (-1: never)
  int        n_rr;  // re-reads after the read operation
endclass
