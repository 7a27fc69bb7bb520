#!/usr/bin/env python3
"""Run the project's self-checking tests and print 'N passed, N failed'.

Each test is a make target test-<name> (unit tests from dv/unit/*/unit.mk, model tests from
dv/model/model.mk, top-level tests from dv/tests/top.mk). One make runs them all: the Makefile's
run-<name> target runs test-<name> with its output in <build>/logs/<name>.log once the
simulation models that test needs are built, so builds and test runs share the job slots (make's
job server when this runs under make -j, else --jobs). Tests start longest first, by the durations in dv/test_durations.txt (refreshed in
<build>/logs/test_durations.txt after every run). A test passes when its target exits 0 and its
log has a 'TEST PASSED' line and no 'TEST FAILED' line; a test whose model failed to build has
no log and fails. Tests named in dv/known_failures.txt (the README's known-issues list gives the
reason) still run and are reported, but do not count as failures; one that passes is reported so
it can leave the list. Lines starting with 'MEASURE' are collected.
"""
import argparse
import os
import re
import subprocess
import sys
import time

DURATIONS = 'dv/test_durations.txt'


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as f:
            for line in f:
                line = line.split('#', 1)[0].strip()
                if line:
                    name, _, why = line.partition(' ')
                    known[name] = why.strip()
    return known


def read_durations(*paths):
    """Seconds per test name; later files override earlier ones."""
    dur = {}
    for path in paths:
        if os.path.exists(path):
            with open(path) as f:
                for line in f:
                    parts = line.split('#', 1)[0].split()
                    if len(parts) == 2:
                        try:
                            dur[parts[0]] = float(parts[1])
                        except ValueError:
                            pass
    return dur


def guess_duration(name):
    """For a test without a listed duration: top-level enterprise runs are the longest."""
    if name.startswith('top-') and name.endswith('-enterprise'):
        return 60.0
    if name.startswith('top-'):
        return 15.0
    return 5.0


def result(build, name, known):
    log = os.path.join(build, 'logs', name + '.log')
    if not os.path.exists(log):
        return False, 'not run: its simulation model failed to build', [], None
    with open(log, errors='replace') as f:
        text = f.read()
    m = re.search(r'^RUN EXIT (\d+) MS (\d+)$', text, re.M)
    if not m:
        return False, 'no exit status (run interrupted)', [], None
    rc = int(m.group(1))
    secs = int(m.group(2)) / 1000.0
    ok = rc == 0 and 'TEST PASSED' in text and 'TEST FAILED' not in text
    measures = [l.strip() for l in text.splitlines() if l.startswith('MEASURE')]
    why = ''
    if not ok:
        fails = [l.strip() for l in text.splitlines() if 'TEST FAILED' in l or '%Error' in l]
        if rc == 124:
            why = 'stopped by the time limit'
        else:
            why = fails[0] if fails else ('exit %d' % rc)
    return ok, why, measures, secs


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--make', default='make')
    ap.add_argument('--build', default='build')
    ap.add_argument('--jobs', type=int, default=os.cpu_count() or 2,
                    help='job slots when not run under make -j')
    ap.add_argument('--timeout', type=int, default=3600,
                    help='wall-clock seconds per test (the Makefile explains the figure)')
    ap.add_argument('tests', nargs='*')
    args = ap.parse_args()
    make = args.make.split()[0]
    logs = os.path.join(args.build, 'logs')
    os.makedirs(logs, exist_ok=True)
    if not args.tests:
        print('no tests found')
        print('0 passed, 1 failed')
        return 1
    known = read_known('dv/known_failures.txt')
    dur = read_durations(DURATIONS, os.path.join(logs, 'test_durations.txt'))
    tests = sorted(set(args.tests), key=lambda t: (-dur.get(t, guess_duration(t)), t))
    for t in tests:
        log = os.path.join(logs, t + '.log')
        if os.path.exists(log):
            os.remove(log)
    cmd = [make, '--no-print-directory', '-k', 'BUILD=' + args.build,
           'TEST_TIMEOUT=%d' % args.timeout]
    if 'jobserver' not in os.environ.get('MAKEFLAGS', ''):
        cmd.append('-j%d' % max(1, args.jobs))
    cmd += ['run-' + t for t in tests]
    start = time.time()
    passed, failed, known_failed, results, reported = [], [], [], [], set()

    def report(name):
        ok, why, measures, secs = result(args.build, name, known)
        results.append((name, ok, why, measures, secs))
        reported.add(name)
        tag = 'PASS' if ok else ('KNOWN-FAIL' if name in known else 'FAIL')
        shown = '%6.1fs' % secs if secs is not None else '     - '
        print('%-10s %-48s %s %s' % (tag, name, shown, '' if ok else why), flush=True)
        (passed if ok else (known_failed if name in known else failed)).append(name)

    with open(os.path.join(logs, 'make.log'), 'w') as mlog:
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                errors='replace')
        for line in proc.stdout:
            mlog.write(line)
            m = re.match(r'^RUN DONE (\S+)$', line.strip())
            if m and m.group(1) in tests:
                report(m.group(1))
            elif 'TEST FAILED' in line or 'Error' in line:
                # A model that failed to build: its tests are reported at the end.
                print(line.rstrip(), flush=True)
        proc.wait()
    for t in tests:
        if t not in reported:
            report(t)
    for name, ok, why, measures, secs in sorted(results):
        for m in measures:
            print('%s  (test-%s)' % (m, name))
    for name in sorted(passed):
        if name in known:
            print('note: %s is in dv/known_failures.txt but passed' % name)
    if known_failed:
        print('known failures (listed in the README known issues, not counted): %s'
              % ' '.join(sorted(known_failed)))
    measured = read_durations(os.path.join(logs, 'test_durations.txt'))
    for name, ok, why, measures, secs in results:
        if secs is not None:
            measured[name] = secs
    with open(os.path.join(logs, 'test_durations.txt'), 'w') as f:
        f.write('# test  seconds (wall clock, measured by the last make test that ran it)\n')
        for name in sorted(measured):
            f.write('%s %.1f\n' % (name, measured[name]))
    print('tests and their builds took %.0f s' % (time.time() - start))
    print('%d passed, %d failed' % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
