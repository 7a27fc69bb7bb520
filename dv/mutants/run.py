#!/usr/bin/env python3
"""Run the mutant check (the Test plan page, "Mutants"): make mutants.

Usage: run.py --build DIR [--jobs N] [--par P] [--only ID,ID...] [--no-baseline] TABLE

For each row of TABLE (dv/mutants/mutants.tsv) the tree is copied into DIR/mutants/<id> with
git archive (the committed tree plus the uncommitted changes of tracked files, by
git stash create, so the product files are never edited); the row's line of its file must hold
exactly the row's old text (leading and trailing blanks aside), else the row is an ERROR; that
line is replaced by the new text with the old line's indentation. Then, in the copy, with its own
build folder, make builds the simulation models of the row's test (TEST_BIN_<name> of the
Makefile) and runs the test's make target under a wall-clock limit.

Result of a row: KILLED, the test failed (non-zero exit, a TEST FAILED line or no TEST PASSED
line; the testbench's cycle watchdog is a failure); SURVIVED, the test passed; ERROR, the copy,
the edit or the build failed, or the run hit the wall-clock limit (no kill: a failure of the
check). Before the mutants, each test named in the table runs once on an unmutated copy
(DIR/mutants/base, kept with its models while the tree is unchanged) and must pass, else its rows are ERROR (a kill by a test that fails anyway
proves nothing); a test listed in dv/known_failures.txt is an ERROR too.

The check passes when every row is KILLED, except at most two rows with a waiver (the table's
last column, its reason) that SURVIVED. A table without rows, a malformed row, a waiver without
a reason or more than two waivers fail the check. Results go to DIR/mutants/results.tsv and
each row's logs to DIR/mutants/<id>/mutant.log; a summary is printed.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys
import time

COLUMNS = ['id', 'file', 'line', 'class', 'old', 'new', 'config', 'test', 'result', 'waiver']
MAX_WAIVED = 2


def read_table(path):
    rows = []
    with open(path) as f:
        for n, line in enumerate(f, 1):
            line = line.rstrip('\n')
            if not line or line.startswith('#'):
                continue
            cols = line.split('\t')
            if cols[0] == 'id':
                if cols != COLUMNS:
                    sys.exit('%s:%d: header is not %s' % (path, n, ' '.join(COLUMNS)))
                continue
            if len(cols) != len(COLUMNS):
                sys.exit('%s:%d: %d columns, not %d' % (path, n, len(cols), len(COLUMNS)))
            row = dict(zip(COLUMNS, cols))
            if not row['test'].startswith('test-') or not row['line'].isdigit():
                sys.exit('%s:%d: malformed row' % (path, n))
            if row['class'] not in ('control', 'datapath'):
                sys.exit('%s:%d: class is control or datapath' % (path, n))
            rows.append(row)
    return rows


def sh(cmd, log, cwd=None, timeout=None, env=None):
    """Runs cmd (a list) with its output appended to log; returns the exit status (124 on the
    wall-clock limit)."""
    with open(log, 'a') as f:
        f.write('$ %s\n' % ' '.join(cmd))
        f.flush()
        p = subprocess.Popen(cmd, cwd=cwd, stdout=f, stderr=subprocess.STDOUT, env=env,
                             start_new_session=True)
        try:
            return p.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(p.pid, 9)
            p.wait()
            f.write('wall-clock limit of %d s reached\n' % timeout)
            return 124


def copy_tree(tree, dest, log):
    if os.path.exists(dest):
        shutil.rmtree(dest)
    os.makedirs(dest)
    archive = subprocess.run(['git', 'archive', tree], check=True, capture_output=True).stdout
    subprocess.run(['tar', '-x', '-C', dest], input=archive, check=True)
    with open(log, 'w') as f:
        f.write('copy of %s\n' % tree)


def apply(row, dest):
    path = os.path.join(dest, row['file'])
    if not os.path.exists(path):
        return 'no file %s' % row['file']
    with open(path) as f:
        lines = f.read().split('\n')
    n = int(row['line'])
    if n > len(lines) or lines[n - 1].strip() != row['old']:
        return 'line %d of %s is not the old text' % (n, row['file'])
    old = lines[n - 1]
    lines[n - 1] = old[:len(old) - len(old.lstrip())] + row['new']
    with open(path, 'w') as f:
        f.write('\n'.join(lines))
    return ''


def make_env(limit):
    env = dict(os.environ)
    # the unit testbenches' own per-run limit stays above this one, so that a hang is an ERROR
    env['RUN_TIMEOUT'] = str(limit + 120)
    env.pop('MAKEFLAGS', None)
    env.pop('MFLAGS', None)
    env.pop('MAKELEVEL', None)
    return env


def build_and_run(dest, test, jobs, limit, log):
    """Returns ('built', rc, text) or ('nobuild', rc, '')."""
    env = make_env(limit)
    bdir = os.path.join(dest, 'build')
    mk = ['make', '--no-print-directory', '-C', dest, 'BUILD=' + bdir, 'JOBS=%d' % jobs]
    name = test[len('test-'):]
    bins = subprocess.run(mk + ['-s', 'mutant-bin-' + name], capture_output=True, text=True,
                          env=env).stdout.split()
    if not bins:
        return 'nobuild', -1, 'no simulation model named for %s' % test
    rc = sh(mk + bins, log, timeout=limit, env=env)
    if rc != 0:
        return 'nobuild', rc, 'build failed' if rc != 124 else 'build hit the wall-clock limit'
    t0 = time.time()
    start = os.path.getsize(log)
    rc = sh(mk + [test], log, timeout=limit, env=env)
    with open(log, errors='replace') as f:
        f.seek(start)
        text = f.read()
    return 'built', rc, text, time.time() - t0


def verdict(res):
    if res[0] == 'nobuild':
        return 'ERROR', res[2]
    _, rc, text, secs = res
    if rc == 124:
        return 'ERROR', 'run hit the wall-clock limit'
    passed = rc == 0 and 'TEST PASSED' in text and 'TEST FAILED' not in text
    if passed:
        return 'SURVIVED', 'test passed in %.0f s' % secs
    why = [l.strip() for l in text.splitlines() if 'TEST FAILED' in l or '%Error' in l]
    return 'KILLED', '%s (%.0f s)' % ((why[0][:120] if why else 'exit status %d' % rc), secs)


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--build', required=True)
    ap.add_argument('--jobs', type=int, default=2)
    ap.add_argument('--par', type=int, default=1, help='rows run at a time')
    ap.add_argument('--only', default='')
    ap.add_argument('--limit', type=int, default=2400, help='wall-clock seconds per step')
    ap.add_argument('--no-baseline', action='store_true')
    ap.add_argument('table')
    a = ap.parse_args()

    rows = read_table(a.table)
    if not rows:
        sys.exit('mutants: FAILED: the table has no rows')
    waived = [r for r in rows if r['waiver'].strip() not in ('', '-')]
    if len(waived) > MAX_WAIVED:
        sys.exit('mutants: FAILED: %d waived rows, at most %d' % (len(waived), MAX_WAIVED))
    if a.only:
        ids = a.only.split(',')
        rows = [r for r in rows if r['id'] in ids]
        if len(rows) != len(ids):
            sys.exit('mutants: FAILED: unknown id in %s' % a.only)
    known = set()
    if os.path.exists('dv/known_failures.txt'):
        with open('dv/known_failures.txt') as f:
            known = {l.split()[0] for l in f if l.strip() and not l.startswith('#')}

    root = os.path.abspath(os.path.join(a.build, 'mutants'))
    os.makedirs(root, exist_ok=True)
    tree = subprocess.run(['git', 'stash', 'create'], capture_output=True,
                          text=True).stdout.strip() or 'HEAD'

    base_ok = {}
    tests = sorted({r['test'] for r in rows})
    for t in tests:
        if t[len('test-'):] in known:
            base_ok[t] = 'listed in dv/known_failures.txt'
    if not a.no_baseline:
        dest = os.path.join(root, 'base')
        log = os.path.join(dest + '.log')
        # the unmutated copy and its models are kept while the tree is the same
        tid = subprocess.run(['git', 'rev-parse', tree + '^{tree}'], capture_output=True,
                             text=True).stdout.strip()
        stamp = os.path.join(root, 'base.tree')
        if not (os.path.exists(stamp) and open(stamp).read() == tid and os.path.isdir(dest)):
            copy_tree(tree, dest, log)
            with open(stamp, 'w') as f:
                f.write(tid)
        for t in tests:
            if t in base_ok:
                continue
            v, why = verdict(build_and_run(dest, t, a.jobs, a.limit, log))
            print('baseline %-40s %s' % (t, 'passed' if v == 'SURVIVED' else 'FAILED: ' + why),
                  flush=True)
            if v != 'SURVIVED':
                base_ok[t] = 'the test fails on the unmutated tree (%s)' % why

    def one(row):
        dest = os.path.join(root, row['id'])
        log = os.path.join(root, row['id'] + '.log')
        if row['test'] in base_ok:
            return 'ERROR', base_ok[row['test']]
        copy_tree(tree, dest, log)
        err = apply(row, dest)
        if err:
            return 'ERROR', err
        return verdict(build_and_run(dest, row['test'], a.jobs, a.limit, log))

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=a.par) as pool:
        futs = {pool.submit(one, r): r for r in rows}
        for fu in concurrent.futures.as_completed(futs):
            r = futs[fu]
            try:
                results[r['id']] = fu.result()
            except Exception as e:  # a copy that fails is an ERROR of its row
                results[r['id']] = ('ERROR', 'runner: %s' % e)
            v, why = results[r['id']]
            print('%s %-8s %-36s %s' % (r['id'], v, r['test'], why), flush=True)
            # a killed mutant's copy is not needed again; keep the others to look at
            if v == 'KILLED':
                shutil.rmtree(os.path.join(root, r['id']), ignore_errors=True)

    fails = []
    count = {'KILLED': 0, 'SURVIVED': 0, 'ERROR': 0, 'WAIVED': 0}
    with open(os.path.join(root, 'results.tsv'), 'w') as f:
        f.write('id\tresult\ttest\twhy\n')
        for r in rows:
            v, why = results[r['id']]
            w = r['waiver'].strip() not in ('', '-')
            if v == 'SURVIVED' and w:
                v = 'WAIVED'
            count[v] += 1
            if v in ('SURVIVED', 'ERROR'):
                fails.append(r['id'])
            f.write('%s\t%s\t%s\t%s\n' % (r['id'], v, r['test'], why))
    print('mutants: %d rows: %d killed, %d survived, %d waived, %d errors' %
          (len(rows), count['KILLED'], count['SURVIVED'], count['WAIVED'], count['ERROR']))
    if fails:
        print('mutants: FAILED: %s' % ' '.join(fails))
        sys.exit(1)
    print('mutants: passed%s' % (' (rows %s only)' % a.only if a.only else ''))


if __name__ == '__main__':
    main()
