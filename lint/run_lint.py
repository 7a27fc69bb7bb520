#!/usr/bin/env python3
"""make lint: Verilator -Wall and slang on each configuration, Verible format check.

Verilator lints the RTL (rtl/bnf.f) with the waivers of lint/verilator.vlt, and the top-level
testbench (dv/tb/tb.f: environment, tests, reference model, covergroups) with the RTL and every
bound checker, with the waivers of lint/verilator_tb.vlt added, and every unit testbench model of
`make test` with the sources and options of its own build (the waivers of
lint/verilator_unit.vlt added); slang elaborates the
RTL together with the bound checkers (dv/checkers/checkers.f) with the flags of lint/slang.flags;
verible-verilog-format --verify checks every RTL, checker and testbench source against the
project style (lint/verible.flags). Every waiver in those files carries its reason. Any tool
missing, any error or any file that would be reformatted fails the target. The checks are
independent and run in parallel (--jobs at a time, the configurations' checks first); each
prints one line when it ends.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys

# Options of a simulation build that a lint run drops: code generation, build parallelism and
# the build's own warning switches (the lint runs -Wall with the waiver files instead).
BUILD_ONLY = {'--cc', '--exe', '--main', '--build', '-Wno-fatal', '-Wno-UNUSEDSIGNAL',
              '-Wno-UNUSEDPARAM', '-Wno-DECLFILENAME'}
BUILD_ONLY_ARG = {'-j', '--output-groups', '-Mdir', '-CFLAGS', '-LDFLAGS', '-o'}


def cfg_gflags(cfg):
    flags = []
    with open('rtl/include/bnf_cfg_%s.vh' % cfg) as f:
        for line in f:
            m = re.match(r'\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;', line)
            if m:
                flags.append('-G%s=%s' % m.groups())
    return flags


def flag_file(path):
    """Flags one per line; '#' starts a comment (the reason)."""
    out = []
    with open(path) as f:
        for line in f:
            line = line.split('#', 1)[0].strip()
            if line:
                out.extend(line.split())
    return out


def run(name, cmd, log):
    res = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    with open(log, 'w') as f:
        f.write(' '.join(cmd) + '\n' + res.stdout)
    ok = res.returncode == 0
    out = 'lint %-34s %s' % (name, 'passed' if ok else 'FAILED (see %s)' % log)
    if not ok:
        out += '\n' + '\n'.join(res.stdout.splitlines()[:40])
    print(out, flush=True)
    return ok


def unit_lint_checks(build, out):
    """One Verilator -Wall check per unit testbench model: the model's build command as
    `make -n` prints it (so the lint reads exactly the sources, defines and parameters that the
    tests run), turned into a lint run."""
    mdir = os.path.join(build, 'lint', 'unit_models')
    res = subprocess.run(['make', '-s', '--no-print-directory', 'print-unit-models',
                          'BUILD=' + mdir], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                         text=True)
    models = res.stdout.split()
    if res.returncode != 0 or not models:
        raise SystemExit('lint: no unit testbench models listed (make print-unit-models): '
                         'FAILED\n' + res.stdout)
    checks = []
    for model in models:
        dry = subprocess.run(['make', '-n', '-B', '--no-print-directory', 'BUILD=' + mdir,
                              model], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             text=True)
        text = dry.stdout.replace('\\\n', ' ')
        cmd = None
        for line in text.splitlines():
            toks = line.strip().split(None, 1)
            if toks and os.path.basename(toks[0]) == 'verilator':
                cmd = line.split(' > ', 1)[0].split(' && ', 1)[0]
                break
        if dry.returncode != 0 or cmd is None:
            raise SystemExit('lint: no Verilator command in the build of %s: FAILED\n%s' %
                             (model, dry.stdout[-2000:]))
        toks = shlex.split(cmd)[1:]
        args, skip = [], False
        for t in toks:
            if skip:
                skip = False
            elif t in BUILD_ONLY_ARG:
                skip = True
            elif t in BUILD_ONLY or re.search(r'\.(cpp|cc|c|so|a)$', t):
                pass
            else:
                args.append(t)
        rel = os.path.relpath(model, mdir)
        name = rel.replace('/', '_')
        checks.append(('verilator -Wall unit tb %s' % os.path.dirname(rel),
                       ['verilator', '--lint-only', '-Wall', 'lint/verilator.vlt',
                        'lint/verilator_tb.vlt', 'lint/verilator_unit.vlt'] + args,
                       os.path.join(out, 'verilator_unit_%s.log' % name)))
    return checks


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument('--build', default='build')
    ap.add_argument('--config', action='append', required=True)
    ap.add_argument('--jobs', type=int, default=os.cpu_count() or 2)
    args = ap.parse_args()
    out = os.path.join(args.build, 'lint')
    os.makedirs(out, exist_ok=True)
    for tool in ('verilator', 'slang', 'verible-verilog-format'):
        if shutil.which(tool) is None:
            print('lint: %s not found: FAILED' % tool)
            return 1
    checks = []
    for cfg in args.config:
        g = cfg_gflags(cfg)
        checks.append(('verilator -Wall (%s)' % cfg,
                       ['verilator', '--lint-only', '-Wall', '-Irtl/include', '--top-module',
                        'bnf_top', 'lint/verilator.vlt', '-F', 'rtl/bnf.f'] + g,
                       os.path.join(out, 'verilator_%s.log' % cfg)))
        checks.append(('verilator -Wall testbench (%s)' % cfg,
                       ['verilator', '--lint-only', '-Wall', '--timing', '--assert',
                        '--timescale', '1ns/1fs', '-Irtl/include', '--top-module', 'bnf_tb',
                        'lint/verilator.vlt', 'lint/verilator_tb.vlt', '-F', 'rtl/bnf.f',
                        '-F', 'dv/checkers/checkers.f', '-F', 'dv/tb/tb.f'] +
                       (['-DBNF_CFG_BOOT'] if cfg == 'boot' else []),
                       os.path.join(out, 'verilator_tb_%s.log' % cfg)))
        gs = [x for p in g for x in ('-G', p[2:])]
        checks.append(('slang (%s)' % cfg,
                       ['slang', '-Irtl/include', '--top', 'bnf_top'] +
                       flag_file('lint/slang.flags') +
                       ['-F', 'rtl/bnf.f', '-F', 'dv/checkers/checkers.f'] + gs,
                       os.path.join(out, 'slang_%s.log' % cfg)))
    checks += unit_lint_checks(args.build, out)
    srcs = sorted(set(glob.glob('rtl/**/*.v', recursive=True) +
                      glob.glob('rtl/**/*.vh', recursive=True) +
                      glob.glob('dv/**/*.sv', recursive=True) +
                      glob.glob('dv/**/*.svh', recursive=True)))
    checks.append(('verible-verilog-format --verify',
                   ['verible-verilog-format', '--verify', '--inplace'] +
                   flag_file('lint/verible.flags') + srcs,
                   os.path.join(out, 'verible_format.log')))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as ex:
        oks = list(ex.map(lambda c: run(*c), checks))
    ok = all(oks)
    return 0 if ok else 1


if __name__ == '__main__':
    sys.exit(main())
