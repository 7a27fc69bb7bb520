#!/usr/bin/env bash
# Runs the tests of one codec unit testbench build: run_tests.sh <binary> <cfg> <run flags>
# <test:seed>... Each run must exit with status 0 and print "TEST PASSED: <test>"; the script
# prints one summary line per run and exits non-zero when any run failed. A run that takes more
# than RUN_TIMEOUT seconds (default 900) is stopped and counts as failed (the testbench's cycle
# watchdog should end a hang long before).
set -u
bin=$1
cfg=$2
flags=$3
shift 3
fails=0
limit=${RUN_TIMEOUT:-900}
for ts in "$@"; do
  test=${ts%%:*}
  seed=${ts##*:}
  log=$(dirname "$bin")/${test}_${seed}.log
  # shellcheck disable=SC2086
  timeout "$limit" "$bin" $flags +verilator+seed+"$seed" +test="$test" >"$log" 2>&1
  rc=$?
  [ $rc -eq 124 ] && echo "TEST FAILED: $test: stopped after $limit s" >>"$log"
  line=$(grep -E "^TEST (PASSED|FAILED): " "$log" | tail -n 1)
  grep -E "^MEASURE " "$log"
  if [ $rc -eq 0 ] && [ "$line" = "TEST PASSED: $test" ]; then
    echo "$cfg seed $seed: $line"
  else
    echo "$cfg seed $seed: ${line:-TEST FAILED: $test: exit status $rc without a TEST line} ($log)"
    fails=$((fails + 1))
  fi
done
exit $((fails != 0))
