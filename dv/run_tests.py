#!/usr/bin/env python3
"""Run the project's self-checking tests and print 'N passed, N failed'.

Each test is a make target test-<name> (unit tests from dv/unit/*/unit.mk, model tests from
dv/model/model.mk, top-level tests from dv/tests/top.mk). A test passes when its target exits 0
and its log has a 'TEST PASSED' line and no 'TEST FAILED' line. Tests named in
dv/known_failures.txt (the README's known-issues list gives the reason) still run and are
reported, but do not count as failures; one that passes is reported so it can leave the list.
Shared simulation models are built first (make target 'prebuild'), then the tests run in
parallel. Logs go to <build>/logs/<name>.log. Lines starting with 'MEASURE' are collected.
"""
import argparse
import concurrent.futures
import os
import subprocess
import sys
import time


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


def run_one(make, build, name, timeout):
    log = os.path.join(build, 'logs', name + '.log')
    start = time.time()
    try:
        with open(log, 'w') as f:
            rc = subprocess.run([make, '--no-print-directory', 'BUILD=' + build, 'test-' + name],
                                stdout=f, stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        rc = 'timeout'
    with open(log, errors='replace') as f:
        text = f.read()
    ok = rc == 0 and 'TEST PASSED' in text and 'TEST FAILED' not in text
    measures = [l.strip() for l in text.splitlines() if l.startswith('MEASURE')]
    why = ''
    if not ok:
        fails = [l.strip() for l in text.splitlines() if 'TEST FAILED' in l or '%Error' in l]
        why = fails[0] if fails else ('exit %s' % rc)
    return name, ok, why, measures, time.time() - start


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--make', default='make')
    ap.add_argument('--build', default='build')
    ap.add_argument('--jobs', type=int, default=max(1, (os.cpu_count() or 2) // 2))
    ap.add_argument('--timeout', type=int, default=1800, help='seconds per test')
    ap.add_argument('tests', nargs='*')
    args = ap.parse_args()
    make = args.make.split()[0]
    os.makedirs(os.path.join(args.build, 'logs'), exist_ok=True)
    if not args.tests:
        print('no tests found')
        print('0 passed, 1 failed')
        return 1
    pre = subprocess.run([make, '--no-print-directory', 'BUILD=' + args.build, 'prebuild'],
                         stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(args.build, 'logs', 'prebuild.log'), 'w') as f:
        f.write(pre.stdout)
    if pre.returncode != 0:
        print('prebuild failed: see %s/logs/prebuild.log' % args.build)
    known = read_known('dv/known_failures.txt')
    passed, failed, known_failed, results = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as ex:
        futs = [ex.submit(run_one, make, args.build, t, args.timeout) for t in args.tests]
        for fut in concurrent.futures.as_completed(futs):
            name, ok, why, measures, secs = fut.result()
            results.append((name, ok, why, measures, secs))
            tag = 'PASS' if ok else ('KNOWN-FAIL' if name in known else 'FAIL')
            print('%-10s %-40s %6.1fs %s' % (tag, name, secs, '' if ok else why), flush=True)
            (passed if ok else (known_failed if name in known else failed)).append(name)
    for name, ok, why, measures, secs in sorted(results):
        for m in measures:
            print('%s  (test-%s)' % (m, name))
    for name in sorted(passed):
        if name in known:
            print('note: %s is in dv/known_failures.txt but passed' % name)
    if known_failed:
        print('known failures (listed in the README known issues, not counted): %s'
              % ' '.join(sorted(known_failed)))
    print('%d passed, %d failed' % (len(passed), len(failed)))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
