// progress_same_die: a first read that does not fit gives its die back to the re-reads of that
// die.
//
// Die scheduler, "Reads in recovery" (requeue); Channel sequencer, "Arbitration and
// interleaving" (slot reservation). The case of progress_lane with the first read on die 1,
// the die whose reads fill the pool with codewords that wait for re-reads of die 1. The first
// read is submitted right behind the pages' reads, so it is the last read of their cache-read
// chain and meets the full pool before any re-read of die 1 has run (Die scheduler, C2, C4;
// submitted later, it would wait behind those re-reads, R8, until they had freed slots): the die
// is busy with the first read while its reservation is refused, and the re-reads of die 1 can
// only run once the first read gives the die back (done with the requeue report, requeued at
// its queue's head without a completion) and repeats its array read after them. Every command
// must complete within MAX_CYCLES, with its data and decode history checked by the
// scoreboard, as in progress_lane; the test fails if no requeue happened (the case was not
// built) or if a requeued read was completed more than once.
class bnf_test_progress_same_die extends bnf_test_progress_lane;

  function new(bnf_env env);
    super.new(env, "progress_same_die", 1);
  endfunction

  // The first read repeats its array read once per time it gives its die back; the scoreboard
  // accepts those repeats of its own read (and only of it).
  virtual task body();
    env.sb.max_first_repeats = 1000;
    super.body();
    $display("MEASURE %s repeated first-read array reads %0d", name, env.sb.n_first_repeats);
  endtask

endclass
