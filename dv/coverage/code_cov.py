#!/usr/bin/env python3
"""Code coverage of the RTL: lines and branches per unit and in total, and the covergroups.

For each configuration (--cfg <name>), lists its tests and their models (make cov-list-<cfg>),
builds the models (make with BUILD set to the coverage build folder and VL_SIM with
--coverage-line), runs every test (or those that match an --only pattern) as `make test` runs
it (make run-<test>: same seeds, arguments and time limit), one make per test so that each
test's databases land in a folder of their own, then reads the run folders of all the tests of
the configuration and merges their databases with verilator_coverage -write into
<build>/<cfg>.dat, then all configurations into <build>/all.dat. --report-only runs nothing and
reads the run folders that the last runs left.

The report reads the merged databases (Verilator's "SystemC::Coverage-3" text format) and keeps
the points of type line and branch whose file is under rtl/. A point is one block or branch of
the source (file, line, column, kind): it is covered when any instance of its module hit it in
any run. Branch points are the t=branch points (if/else arms, ternary arms) and the line points
of an if or case arm (kinds if, else, elsif, case); a source line is a line that a point's S
field names, covered when a covered point names it. Points on a line inside a range of the
exclusions file, and the lines they name, are counted as excluded and left out of the totals.
A unit is an RTL folder, or, in a folder that holds several modules of the Integration page's
unit table, one of those modules with the files named after it (the rest of the folder is
<folder>/shared). verilator_coverage also writes the RTL points annotated on the sources
(--annotate) and prints its own per-instance summary. The covergroups are read by
cov_report.py (bins hit per group, coverpoint and cross; ignored cross bins from the source).
Fails under --min percent of lines or branches in total or in any unit, on a test that failed
(other than a known failure), on a test that wrote no database (a known failure included), on
a test of the configuration not run, on a database line it cannot parse, on a malformed
exclusion, and on any covergroup problem (a group never constructed, an ignored bin hit).
"""

import argparse
import concurrent.futures
import fnmatch
import glob
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))
import run_tests  # noqa: E402  (durations, known failures and the verdict of a test log)
sys.path.insert(0, HERE)
import cov_report  # noqa: E402  (the covergroup points of a database)

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")
EXCL_RE = re.compile(r"^(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")
RANGE_RE = re.compile(r"^(\d+)(?:-(\d+))?$")
# Kinds of the line points: a block, or an arm of an if or case statement (the arms of an if
# whose else is another if, and the case items, are line points, not branch points)
LINE_KINDS = ("block",)
ARM_KINDS = ("if", "else", "elsif", "case")
SUMMARY_RE = re.compile(r"^\s*(line|branch)\s*:")


class CovError(Exception):
    pass


def parse_fields(text, where):
    if not text.startswith("\x01"):
        raise CovError(f"{where}: the fields do not start with a key separator")
    fields = {}
    for pair in text[1:].split("\x01"):
        if "\x02" not in pair:
            raise CovError(f"{where}: field {pair!r} has no value separator")
        key, value = pair.split("\x02", 1)
        fields[key] = value
    return fields


def parse_lines(spec, where):
    """The line numbers of an S field: '4-5,11'."""
    out = set()
    for part in spec.split(","):
        m = RANGE_RE.match(part)
        if not m:
            raise CovError(f"{where}: cannot parse line list {spec!r}")
        lo = int(m.group(1))
        hi = int(m.group(2) or lo)
        out.update(range(lo, hi + 1))
    return out


def read_rtl_points(path):
    """{(file, line, column, type, kind): [count, lines]} of the RTL line and branch points,
    summed over instances, and the raw database lines of those points."""
    points = {}
    raw = []
    with open(path, encoding="utf-8", errors="strict") as f:
        for lineno, text in enumerate(f, 1):
            text = text.rstrip("\n")
            if text.startswith("#"):
                continue
            where = f"{path}:{lineno}"
            m = LINE_RE.match(text)
            if not m:
                raise CovError(f"{where}: not a coverage point: {text[:80]!r}")
            fields = parse_fields(m.group(1), where)
            if fields.get("t") not in ("line", "branch"):
                continue
            name = os.path.normpath(fields.get("f", ""))
            if os.path.isabs(name):
                name = os.path.relpath(name)
            if not name.startswith("rtl/"):
                continue
            for key in ("l", "n", "o"):
                if key not in fields:
                    raise CovError(f"{where}: point without field {key!r}")
            if fields["t"] == "line" and fields["o"] not in LINE_KINDS + ARM_KINDS:
                raise CovError(f"{where}: line point of unknown kind {fields['o']!r}")
            lines = parse_lines(fields["S"], where) if fields.get("S") else set()
            key = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
            entry = points.setdefault(key, [0, set()])
            entry[0] += int(m.group(2))
            entry[1] |= lines
            raw.append(text)
    return points, raw


def read_exclusions(path):
    """[(file, first, last, reason)] of the exclusions file; '#' starts a comment."""
    out = []
    with open(path, encoding="utf-8") as f:
        for lineno, text in enumerate(f, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            m = EXCL_RE.match(text)
            if not m:
                raise CovError(f"{path}:{lineno}: expected 'rtl/<file>:<first>[-<last>] reason'")
            name, lo = m.group(1), int(m.group(2))
            hi = int(m.group(3) or lo)
            if not os.path.isfile(name):
                raise CovError(f"{path}:{lineno}: no file {name}")
            with open(name, encoding="utf-8") as src:
                length = sum(1 for _ in src)
            if hi < lo or hi > length:
                raise CovError(f"{path}:{lineno}: lines {lo}-{hi} not inside {name}")
            out.append((name, lo, hi, m.group(4)))
    return out


def excluded(excl, name, line):
    return any(name == f and lo <= line <= hi for f, lo, hi, _ in excl)


def is_branch(key):
    return key[3] == "branch" or key[4] in ARM_KINDS


# The units of the Integration page's table of bnf_top's modules ("Synthesis and timing"): a
# row is  ``bnf_<module>``  <instances>  <parameters>
UNIT_ROW_RE = re.compile(r"^``(bnf_\w+)``\s+(\d+|``\w+``)\s+\S")


def read_units(page):
    """{folder: [module names]} of the folders that hold more than one unit of the Integration
    page's table; a folder with one unit or none is one unit (the folder)."""
    by_folder = {}
    with open(page, encoding="utf-8") as f:
        for text in f:
            m = UNIT_ROW_RE.match(text)
            if not m:
                continue
            found = glob.glob(os.path.join("rtl", "*", m.group(1) + ".v"))
            if len(found) != 1:
                raise CovError(f"{page}: unit {m.group(1)} has no single file rtl/*/{m.group(1)}.v")
            by_folder.setdefault(found[0].split("/")[1], []).append(m.group(1))
    if not by_folder:
        raise CovError(f"{page}: no unit table (rows ``bnf_<module>``)")
    return {d: sorted(ms, key=len, reverse=True) for d, ms in by_folder.items() if len(ms) > 1}


UNITS = {}


def unit_of(name):
    """The unit of an RTL file: its folder (rtl/<folder>/), or in a folder that holds several
    units of the Integration page, the unit module whose name the file's name starts with
    (bnf_ldpc_ms_node.v: bnf_ldpc_ms), and <folder>/shared for the modules that several of
    those units instantiate (the code table, the column packing)."""
    parts = name.split("/")
    if len(parts) <= 2:
        return "(top)"
    folder = parts[1]
    if folder not in UNITS:
        return folder
    base = os.path.splitext(parts[-1])[0]
    for mod in UNITS[folder]:
        if base == mod or base.startswith(mod + "_"):
            return folder + "/" + mod
    return folder + "/shared"


def summarize(points, excl):
    """Per unit: [lines hit, lines, branches hit, branches], the excluded counts, the uncovered
    lines per file and the exclusions that matched."""
    units = {}
    line_hit = {}
    n_excl_pts = 0
    excl_lines = set()
    used = set()
    for key, (count, lines) in points.items():
        name, line = key[0], key[1]
        if excluded(excl, name, line):
            n_excl_pts += 1
            excl_lines.update((name, ln) for ln in lines)
            used.update(i for i, e in enumerate(excl) if e[0] == name and e[1] <= line <= e[2])
            continue
        u = units.setdefault(unit_of(name), [0, 0, 0, 0])
        if is_branch(key):
            u[3] += 1
            u[2] += count > 0
        for ln in lines:
            if excluded(excl, name, ln):
                excl_lines.add((name, ln))
                continue
            line_hit[(name, ln)] = line_hit.get((name, ln), False) or count > 0
    uncovered = {}
    excl_lines -= set(line_hit)
    for (name, ln), hit in line_hit.items():
        u = units[unit_of(name)]
        u[1] += 1
        u[0] += hit
        if not hit:
            uncovered.setdefault(name, []).append(ln)
    return units, n_excl_pts, len(excl_lines), uncovered, used


def pct(a, b):
    return 100.0 * a / b if b else 100.0


def areas(uncovered, limit):
    """The largest runs of uncovered lines (a gap of up to 3 lines joins two runs)."""
    runs = []
    for name, lines in uncovered.items():
        lines = sorted(lines)
        start = prev = lines[0]
        count = 1
        for ln in lines[1:]:
            if ln - prev > 3:
                runs.append((count, name, start, prev))
                start, count = ln, 0
            prev = ln
            count += 1
        runs.append((count, name, start, prev))
    runs.sort(key=lambda r: (-r[0], r[1], r[2]))
    out = []
    for count, name, lo, hi in runs[:limit]:
        with open(name, encoding="utf-8", errors="replace") as f:
            src = f.read().splitlines()
        first = src[lo - 1].strip() if lo <= len(src) else ""
        out.append((count, name, lo, hi, first[:60]))
    return out


def covergroup_report(label, db, outdir):
    """Prints the covergroups of the database (cov_report.py): bins hit of total per
    covergroup and per coverpoint and cross, the ignored bins apart, then every bin not hit;
    writes every bin with its count to covergroups_<label>.txt. Every configuration runs
    top-level tests, so a database without covergroup points fails, as does any problem that
    cov_report.py finds (a group never constructed, an ignored bin hit)."""
    try:
        groups, problems = cov_report.evaluate(db)
    except (OSError, UnicodeDecodeError, cov_report.ParseError) as e:
        raise CovError(f"covergroup read-out of {db}: {e}")
    if not any(groups.values()):
        raise CovError(f"{db}: no covergroup point (no top-level run wrote its database)")
    out = os.path.join(outdir, f"covergroups_{label}.txt")
    res = subprocess.run([sys.executable, cov_report.__file__, db], capture_output=True,
                         text=True)
    with open(out, "w", encoding="utf-8") as f:
        f.write(res.stdout)
    unhit = []
    tot = [0, 0, 0]
    print(f"  covergroups ({'group, point or cross':<28} bins hit of total, ignored):")
    for g, rows in groups.items():
        counted = [r for r in rows if r[4] == "bin"]
        n_hit = sum(1 for r in counted if r[2] > 0)
        tot = [tot[0] + n_hit, tot[1] + len(counted), tot[2] + len(rows) - len(counted)]
        print(f"    {g:<32} {n_hit:>4} of {len(counted):<4} {len(rows) - len(counted):>3}")
        for is_cross, p in sorted({(r[3], r[0]) for r in rows}):
            pr = [r for r in counted if (r[3], r[0]) == (is_cross, p)]
            kind = "cross" if is_cross else "point"
            print(f"      {kind} {p:<24} {sum(1 for r in pr if r[2] > 0):>4} of {len(pr):<4}")
            unhit += [f"{g}.{p}.{r[1]}" for r in pr if r[2] == 0]
    print(f"    {'total':<32} {tot[0]:>4} of {tot[1]:<4} {tot[2]:>3}")
    print(f"  covergroup bins not hit ({len(unhit)}){':' if unhit else ': none'}")
    for u in unhit:
        print(f"    {u}")
    print(f"  every bin with its count, the ignored ones with their reasons: {out}")
    if problems or res.returncode != 0:
        for p in problems:
            print(f"  covergroup problem: {p}")
        raise CovError(f"covergroup read-out of {db} failed (see {out})")
    return unhit


def report(label, db, excl, outdir, n_areas, unit_min):
    """Prints one database's figures; returns (lines %, branches %) of the total and the units
    under unit_min percent of lines or branches."""
    points, raw = read_rtl_points(db)
    if not points:
        raise CovError(f"{db}: no line or branch point of the RTL")
    units, n_excl_pts, n_excl_lines, uncovered, used = summarize(points, excl)
    print(f"== code coverage, {label} ({db})")
    print(f"  {'unit':<24} {'lines':>19} {'branches':>19}")
    tot = [0, 0, 0, 0]
    low = []
    for u in sorted(units):
        lh, lt, bh, bt = units[u]
        tot = [a + b for a, b in zip(tot, units[u])]
        flag = ""
        if pct(lh, lt) < unit_min or pct(bh, bt) < unit_min:
            low.append(f"rtl/{u} ({label}): lines {pct(lh, lt):.1f}%, branches "
                       f"{pct(bh, bt):.1f}%")
            flag = f"  UNDER {unit_min:g}%"
        print(f"  rtl/{u:<20}{lh:>7}/{lt:<6} {pct(lh, lt):5.1f}%"
              f"{bh:>7}/{bt:<6} {pct(bh, bt):5.1f}%{flag}")
    # A unit of the RTL with no point at all: no run of this database simulated it
    for u in sorted({unit_of(f) for f in glob.glob("rtl/*/*.v")} - set(units)):
        low.append(f"rtl/{u} ({label}): no line or branch point (no run simulated it)")
        print(f"  rtl/{u:<20}{'no points':>19}{'':>20}  NOT SIMULATED")
    lp, bp = pct(tot[0], tot[1]), pct(tot[2], tot[3])
    print(f"  {'total':<24}{tot[0]:>7}/{tot[1]:<6} {lp:5.1f}%{tot[2]:>7}/{tot[3]:<6} {bp:5.1f}%")
    print(f"  excluded: {n_excl_pts} points and {n_excl_lines} lines, by "
          f"{len(used)} of {len(excl)} exclusions")
    for i, (f, lo, hi, why) in enumerate(excl):
        if i not in used:
            print(f"  note: exclusion {f}:{lo}-{hi} matches no point of this database")
    # verilator_coverage's own view of the same RTL points: per instance, no exclusions
    rtl_db = os.path.join(outdir, f"{label}_rtl.dat")
    with open(rtl_db, "w", encoding="utf-8") as f:
        f.write("# SystemC::Coverage-3\n")
        f.write("\n".join(raw) + "\n")
    ann = os.path.join(outdir, f"annotate_{label}")
    shutil.rmtree(ann, ignore_errors=True)
    res = subprocess.run(["verilator_coverage", "--annotate-points", "--annotate", ann, rtl_db],
                         capture_output=True, text=True)
    if res.returncode != 0:
        raise CovError(f"verilator_coverage could not read {rtl_db}: {res.stderr.strip()}")
    for ln in res.stdout.splitlines():
        if SUMMARY_RE.match(ln):
            print(f"  verilator_coverage, per instance, {ln.strip()}")
    print(f"  annotated sources: {ann}")
    if n_areas:
        print(f"  largest uncovered areas (uncovered lines, file:lines, first line):")
        for count, name, lo, hi, first in areas(uncovered, n_areas):
            print(f"    {count:>4}  {name}:{lo}-{hi}  {first}")
    uncovered_list = os.path.join(outdir, f"uncovered_{label}.txt")
    with open(uncovered_list, "w", encoding="utf-8") as f:
        for name in sorted(uncovered):
            f.write(f"{name}: {' '.join(str(n) for n in sorted(uncovered[name]))}\n")
    print(f"  every uncovered line: {uncovered_list}")
    covergroup_report(label, db, outdir)
    print()
    return lp, bp, low


def run_make(args, targets, log, jobs):
    cmd = [args.make, "--no-print-directory", f"-j{jobs}", "BUILD=" + args.build,
           "VL_SIM=" + args.vl_sim, "VL_OPT_SLOW=" + args.opt_slow,
           "JOBS=%d" % args.jobs] + targets
    with open(log, "w") as f:
        return subprocess.run(cmd, stdout=f, stderr=subprocess.STDOUT).returncode


SLOTS = {"lock": threading.Lock(), "busy": 0}


def take_slot(args):
    """Waits for a free simulation slot: --jobs slots, less the simulations of an earlier run
    that are still going (--busy-pid)."""
    while True:
        with SLOTS["lock"]:
            outside = sum(1 for pid in args.busy_pid if os.path.exists(f"/proc/{pid}"))
            if SLOTS["busy"] + outside < max(1, args.jobs):
                SLOTS["busy"] += 1
                return
        time.sleep(5)


def run_test(args, test, cfg):
    """Runs one test with its databases in a folder of its own; returns that folder."""
    take_slot(args)
    try:
        return run_one_test(args, test, cfg)
    finally:
        with SLOTS["lock"]:
            SLOTS["busy"] -= 1


def run_one_test(args, test, cfg):
    folder = os.path.join(args.build, "runs", cfg, test)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    # One database per binary run (a unit test target may start its binary several times): the
    # name is the run's start time in nanoseconds, taken by the shell that starts the run. The
    # top-level runs name their own file later on the command line, which wins.
    flags = f"{args.run_flags} +verilator+coverage+file+{folder}/`date +%s%N`.dat"
    cmd = [args.make, "--no-print-directory", "BUILD=" + args.build, "VL_SIM=" + args.vl_sim,
           "RUN_FLAGS=" + flags, "TEST_TIMEOUT=%d" % args.timeout, "JOBS=1", "run-" + test]
    subprocess.run(cmd, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    return folder


def top_db(args, test, cfg):
    """The database a top-level test writes (dv/tests/top.mk names it)."""
    m = re.match(rf"^top-(.*)-{cfg}$", test)
    return os.path.join(args.build, "tb", cfg, "cov", m.group(1) + ".dat") if m else None


def list_tests(args, cfg):
    """{test: [files it runs from]} of one configuration (make cov-list-<cfg>)."""
    res = subprocess.run([args.make, "-s", "--no-print-directory", "BUILD=" + args.build,
                          f"cov-list-{cfg}"], capture_output=True, text=True)
    if res.returncode != 0:
        raise CovError(f"make cov-list-{cfg} failed: {res.stderr.strip()[:400]}")
    tests = {}
    for ln in res.stdout.splitlines():
        words = ln.split()
        if len(words) < 2:
            raise CovError(f"make cov-list-{cfg}: a test without a model: {ln!r}")
        tests[words[0]] = words[1:]
    if not tests:
        raise CovError(f"no tests for configuration {cfg}")
    return tests


def selected(args, test):
    if any(fnmatch.fnmatchcase(test, pat) for pat in args.skip):
        return False
    return not args.only or any(fnmatch.fnmatchcase(test, pat) for pat in args.only)


def run_cfg(args, cfg, tests):
    """Builds and runs the selected tests of one configuration (--only, default all); returns
    the problems of the builds. The models are built one at a time (the C++ compile of each
    takes --jobs), those of the longest tests first, and a test starts as soon as its models
    are built."""
    logs = os.path.join(args.build, "logs")
    os.makedirs(logs, exist_ok=True)
    dur = run_tests.read_durations(run_tests.DURATIONS, os.path.join(logs, "test_durations.txt"))
    order = [t for t in tests if selected(args, t)]
    if not order:
        raise CovError(f"no test of {cfg} matches --only {' '.join(args.only)}")
    if args.resume:
        done = [t for t in order if finished(args, t, cfg)]
        print(f"resume: {len(done)} test(s) of {cfg} kept from the last run: {' '.join(done)}",
              flush=True)
        order = [t for t in order if t not in done]
    # The unit tests first when asked (--unit-first: a run that may not finish then has every
    # unit's own tests), then the longest first, or the shortest first (--short-first: the most
    # tests in a run that may be cut short)
    sign = 1 if args.short_first else -1
    order.sort(key=lambda t: (args.unit_first and t.startswith("top-"),
                              sign * dur.get(t, run_tests.guess_duration(t)), t))
    models = []
    for t in order:
        models += [m for m in tests[t] if m not in models]
    for t in order:
        db = top_db(args, t, cfg)
        if db and os.path.exists(db):
            os.remove(db)
    problems, built, broken = [], set(), set()
    futures = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for m in models:
            log = os.path.join(logs, "model-" + m.replace("/", "_") + ".log")
            (broken if run_make(args, [m], log, 1) else built).add(m)
            if m in broken:
                print(f"FAIL       coverage model {m} failed to build (see {log})", flush=True)
            for t in [t for t in order if t not in futures]:
                if not all(x in built | broken for x in tests[t]):
                    if args.unit_first:
                        break  # in order: nothing starts before the tests ahead of it
                    continue
                if any(x in broken for x in tests[t]):
                    futures[t] = None
                    problems.append(f"{t}: its coverage model failed to build")
                else:
                    futures[t] = pool.submit(run_test, args, t, cfg)
        running = {f: t for t, f in futures.items() if f is not None}
        known = run_tests.read_known("dv/known_failures.txt")
        for fut in concurrent.futures.as_completed(running):
            t = running[fut]
            fut.result()
            ok, why, _, secs = run_tests.result(args.build, t, known)
            shown = "%6.1fs" % secs if secs is not None else "     - "
            tag = "PASS" if ok else ("KNOWN-FAIL" if t in known else "FAIL")
            print(f"{tag:<10} {t:<48} {shown} {why}", flush=True)
    return problems


def finished(args, test, cfg):
    """Whether the test's run of the last run is complete: its log has an exit status and it
    left a database (the run is read again by collect)."""
    log = os.path.join(args.build, "logs", test + ".log")
    folder = os.path.join(args.build, "runs", cfg, test)
    if not os.path.isdir(folder) or not os.path.exists(log):
        return False
    with open(log, errors="replace") as f:
        if not re.search(r"^RUN EXIT \d+ MS \d+$", f.read(), re.M):
            return False
    db = top_db(args, test, cfg)
    return bool(db and os.path.exists(db) or glob.glob(os.path.join(folder, "*.dat")))


def collect(args, cfg, tests):
    """The databases of the runs of one configuration in the build folder, the problems (a test
    that failed other than a known failure, a run that wrote no database) and the tests with no
    run (no run folder). Read after the runs and by --report-only alike, so the verdict of a
    report is that of the runs it reads."""
    known = run_tests.read_known("dv/known_failures.txt")
    dbs, problems, not_run, n_known = [], [], [], 0
    for t in sorted(tests):
        folder = os.path.join(args.build, "runs", cfg, t)
        if not os.path.isdir(folder):
            not_run.append(t)
            continue
        ok, why, _, _ = run_tests.result(args.build, t, known)
        db = top_db(args, t, cfg)
        found = [db] if db and os.path.exists(db) else sorted(
            glob.glob(os.path.join(folder, "*.dat")))
        if not ok and t not in known:
            problems.append(f"{t}: {why}")
        elif not ok:
            n_known += 1
        if not found:
            # A known failure writes its database too (the testbench writes it before $fatal).
            problems.append(f"{t}: wrote no coverage database")
        dbs += found
    print(f"== runs, {cfg}: {len(tests) - len(not_run)} of {len(tests)} tests run "
          f"({n_known} listed known failure(s)), {len(dbs)} database(s)")
    if not_run:
        print(f"  NOT RUN ({len(not_run)}): {' '.join(not_run)}")
    return dbs, problems, not_run


def merge(out, inputs):
    res = subprocess.run(["verilator_coverage", "-write", out] + inputs,
                         capture_output=True, text=True)
    if res.returncode != 0 or not os.path.exists(out):
        raise CovError(f"verilator_coverage -write {out} failed: {res.stderr.strip()[:400]}")


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("--make", default="make")
    ap.add_argument("--build", required=True, help="the coverage build folder")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--timeout", type=int, default=3600)
    ap.add_argument("--vl-sim", required=True, help="Verilator flags of the coverage models")
    ap.add_argument("--opt-slow", default="-O0", help="VL_OPT_SLOW of the coverage models")
    ap.add_argument("--run-flags", default="", help="RUN_FLAGS of make test")
    ap.add_argument("--cfg", action="append", default=[], help="configuration (repeatable)")
    ap.add_argument("--exclusions", required=True)
    ap.add_argument("--min", type=float, default=90.0)
    ap.add_argument("--areas", type=int, default=20, help="uncovered areas listed")
    ap.add_argument("--report-only", action="store_true",
                    help="report the databases of the last run; build and run nothing")
    ap.add_argument("--only", action="append", default=[],
                    help="run only the tests that match this pattern (repeatable); the "
                    "tests not run make the run partial, which is not a pass")
    ap.add_argument("--resume", action="store_true",
                    help="keep the finished runs of the last run and run the other tests")
    ap.add_argument("--busy-pid", action="append", type=int, default=[],
                    help="a simulation still going (of a run that was stopped): it holds one "
                    "of the --jobs slots until it ends (repeatable)")
    ap.add_argument("--short-first", action="store_true",
                    help="start the shortest tests first (default: the longest)")
    ap.add_argument("--unit-first", action="store_true",
                    help="run the unit tests before the top-level tests")
    ap.add_argument("--skip", action="append", default=[],
                    help="run no test that matches this pattern (repeatable): a test of a "
                    "stopped run that is still going, say; its run is read all the same")
    ap.add_argument("--units", default="doc/integration.rst",
                    help="the page whose table lists the units of bnf_top")
    args = ap.parse_args()
    args.make = args.make.split()[0]
    try:
        excl = read_exclusions(args.exclusions)
        UNITS.update(read_units(args.units))
        os.makedirs(args.build, exist_ok=True)
        merged, problems, partial = [], [], []
        for cfg in args.cfg:
            out = os.path.join(args.build, f"{cfg}.dat")
            tests = list_tests(args, cfg)
            if not args.report_only:
                problems += run_cfg(args, cfg, tests)
            dbs, probs, not_run = collect(args, cfg, tests)
            problems += probs
            if not_run:
                partial.append(f"{cfg}: {len(not_run)} of {len(tests)} tests not run")
            if not dbs:
                raise CovError(f"no coverage database from the tests of {cfg}")
            merge(out, dbs)
            merged.append((cfg, out))
        print()
        results = []
        for cfg, out in merged:
            results.append((cfg, report(cfg, out, excl, args.build, args.areas, args.min)))
        if len(merged) > 1:
            out = os.path.join(args.build, "all.dat")
            merge(out, [db for _, db in merged])
            results.append(("all", report("all", out, excl, args.build, args.areas,
                                          args.min)))
    except (OSError, UnicodeDecodeError, CovError) as e:
        print(f"COVERAGE FAILED: {e}")
        return 1
    label, (lp, bp, _) = results[-1]
    for p in problems:
        print(f"COVERAGE FAILED: test {p}")
    low = [u for _, (_, _, lows) in results for u in lows]
    for u in low:
        print(f"COVERAGE FAILED: unit under {args.min:g}%: {u}")
    for p in partial:
        print(f"COVERAGE INCOMPLETE: {p} (a partial run is not a pass)")
    verdict = lp >= args.min and bp >= args.min and not low and not problems and not partial
    print(f"code coverage ({label}): lines {lp:.1f}%, branches {bp:.1f}%, every unit at least "
          f"{args.min:g}% of each: {'passed' if verdict else 'FAILED'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
