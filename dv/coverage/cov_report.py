#!/usr/bin/env python3
"""Read-out of the functional coverage of the top-level tests.

Reads a Verilator coverage database (the merged file that `make cov-top-<cfg>` or
`make coverage` writes) and prints, for every covergroup declared in bnf_cov.sv, the bins hit of
the total per covergroup and per coverpoint and cross, each bin with its hit count, then the
bins that were not hit. Exits non-zero when a line of the database cannot be parsed, when a
covergroup of bnf_cov.sv has no point in the database (a group that was never constructed is a
hole in the coverage, not something to skip), when an ignore_bins of a cross in bnf_cov.sv
cannot be read or names a bin the database does not have, and when a bin declared ignored or
illegal was hit (the reason given for it is wrong, or the design broke a rule).

Database format (Verilator's "SystemC::Coverage-3"): comment lines start with '#'; every other
line is  C '<fields>' <count>  where <fields> is a list of key-value pairs, each pair opened by
the byte 0x01 and its key separated from its value by the byte 0x02. Covergroup bins carry
t=covergroup, page=v_covergroup/__vlAnonCG_<group>, bin=<bin name>, and
h=__vlAnonCG_<group>.<coverpoint or cross>.<bin name>; coverpoint ignore_bins and illegal_bins
carry bin_type=ignore or bin_type=illegal; cross bins carry cross=1 and Cb=<the bin of each
crossed coverpoint, comma-separated, in the order of the cross>.

Ignored cross bins: Verilator 5.052 does not implement the explicit bins of a cross (it warns
COVERIGN and counts every combination), so this script reads the ignore_bins of each cross from
bnf_cov.sv itself, in the one form the file uses:
    ignore_bins <name> = binsof(<coverpoint>.<bin>) && binsof(<coverpoint>.<bin>) ... ;
(a coverpoint left out of the conjunction matches any of its bins), and leaves the cross bins
they match out of the totals, listed apart with the reason written above them in the source.
"""

import argparse
import os
import re
import sys

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")
GROUP_RE = re.compile(r"^\s*covergroup\s+(\w+)\b")
CROSS_RE = re.compile(r"^\s*(\w+)\s*:\s*cross\s+([\w\s,]+?)\s*(\{|;)")
IGNORE_RE = re.compile(r"^\s*ignore_bins\s+(\w+)\s*=\s*(.*);\s*$")
TERM_RE = re.compile(r"^binsof\s*\(\s*(\w+)\.(\w+)\s*\)$")
PAGE_PREFIX = "v_covergroup/__vlAnonCG_"
HIER_PREFIX = "__vlAnonCG_"
DEFAULT_SOURCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "bnf_cov.sv")


class ParseError(Exception):
    pass


def declared_groups(path):
    """The covergroup names of the SystemVerilog file, in declaration order."""
    names = []
    with open(path, encoding="utf-8") as f:
        for line in f:
            m = GROUP_RE.match(line)
            if m:
                names.append(m.group(1))
    return names


def declared_ignores(path):
    """{(group, cross): [(name, {coverpoint: bin}, reason)]} of the ignore_bins of the crosses of
    the SystemVerilog file, the reason being the comment lines just above each one."""
    out = {}
    group = cross = None
    points = []
    comment = []
    stmt = ""
    with open(path, encoding="utf-8") as f:
        for lineno, line in enumerate(f, 1):
            text = line.strip()
            m = GROUP_RE.match(line)
            if m:
                group, cross = m.group(1), None
                continue
            if text.startswith("endgroup"):
                group = cross = None
                continue
            m = CROSS_RE.match(line)
            if m and group:
                cross = m.group(1) if m.group(3) == "{" else None
                points = [p.strip() for p in m.group(2).split(",")]
                comment = []
                continue
            if cross is None:
                continue
            if text.startswith("//"):
                comment.append(text[2:].strip())
                continue
            if text == "}":
                cross = None
                continue
            stmt = (stmt + " " + text).strip()
            if not stmt.endswith(";"):
                if not stmt.startswith("ignore_bins"):
                    raise ParseError(f"{path}:{lineno}: cross {cross}: cannot read {text!r}")
                continue
            m = IGNORE_RE.match(stmt)
            if not m:
                raise ParseError(f"{path}:{lineno}: cross {cross}: cannot read {stmt!r}")
            spec = {}
            for term in m.group(2).split("&&"):
                t = TERM_RE.match(term.strip())
                if not t or t.group(1) not in points or t.group(1) in spec:
                    raise ParseError(f"{path}:{lineno}: ignore_bins {m.group(1)}: term "
                                     f"{term.strip()!r} is not binsof(<point of the cross>.<bin>)")
                spec[t.group(1)] = t.group(2)
            if not comment:
                raise ParseError(f"{path}:{lineno}: ignore_bins {m.group(1)} without a reason "
                                 "(a comment above it)")
            out.setdefault((group, cross), []).append((m.group(1), spec, " ".join(comment),
                                                       points))
            stmt = ""
            comment = []
    return out


def parse_fields(text, lineno):
    if not text.startswith("\x01"):
        raise ParseError(f"line {lineno}: the fields do not start with a key separator")
    fields = {}
    for pair in text[1:].split("\x01"):
        if "\x02" not in pair:
            raise ParseError(f"line {lineno}: field {pair!r} has no value separator")
        key, value = pair.split("\x02", 1)
        if key in fields:
            raise ParseError(f"line {lineno}: key {key!r} appears twice")
        fields[key] = value
    return fields


def read_bins(path):
    """{group: {(point, bin): [count, is_cross, bin type, component bins]}} of the covergroup
    points of the database; bin type is 'bin', 'ignore' or 'illegal'."""
    groups = {}
    with open(path, encoding="utf-8", errors="strict") as f:
        for lineno, raw in enumerate(f, 1):
            line = raw.rstrip("\n")
            if line.startswith("#"):
                continue
            m = LINE_RE.match(line)
            if not m:
                raise ParseError(f"line {lineno}: not a coverage point: {line[:80]!r}")
            fields = parse_fields(m.group(1), lineno)
            count = int(m.group(2))
            if fields.get("t") != "covergroup":
                continue
            page = fields.get("page", "")
            hier = fields.get("h", "")
            name = fields.get("bin")
            if not page.startswith(PAGE_PREFIX) or name is None:
                raise ParseError(f"line {lineno}: covergroup point without group or bin name")
            group = page[len(PAGE_PREFIX):]
            head = f"{HIER_PREFIX}{group}."
            if not hier.startswith(head) or not hier.endswith("." + name):
                raise ParseError(f"line {lineno}: hierarchy {hier!r} does not name "
                                 f"group {group} and bin {name}")
            point = hier[len(head):len(hier) - len(name) - 1]
            if not point or "." in point:
                raise ParseError(f"line {lineno}: no coverpoint or cross name in {hier!r}")
            kind = fields.get("bin_type", "bin")
            if kind not in ("bin", "ignore", "illegal"):
                raise ParseError(f"line {lineno}: unknown bin_type {kind!r}")
            is_cross = fields.get("cross") == "1"
            comps = fields["Cb"].split(",") if is_cross and "Cb" in fields else []
            if is_cross and not comps:
                raise ParseError(f"line {lineno}: cross bin without its coverpoint bins (Cb)")
            key = (point, name)
            prev = groups.setdefault(group, {}).get(key)
            if prev is not None:
                # one point per bin in a merged database; add repeats of a bin all the same
                prev[0] += count
            else:
                groups[group][key] = [count, is_cross, kind, comps]
    return groups


def evaluate(db, source=DEFAULT_SOURCE):
    """The covergroups of the database against the source: {group: [(point, bin, count,
    is_cross, state, reason)]} in the source's group order, state being 'bin', 'ignore' or
    'illegal'; and the problems (a group without points, an ignore_bins that matches nothing,
    a hit of an ignored or illegal bin)."""
    declared = declared_groups(source)
    if not declared:
        raise ParseError(f"no covergroup declared in {source}")
    ignores = declared_ignores(source)
    groups = read_bins(db)
    problems = [f"no points for {g} (never constructed)" for g in declared if g not in groups]
    out = {}
    for g in declared:
        rows = []
        for (p, b), (count, is_cross, kind, comps) in groups.get(g, {}).items():
            state, reason = kind, ""
            for name, spec, why, points in ignores.get((g, p), []):
                if len(points) != len(comps):
                    raise ParseError(f"{g}.{p}: the database crosses {len(comps)} points, the "
                                     f"source {len(points)}")
                if all(comps[points.index(cp)] == bn for cp, bn in spec.items()):
                    state, reason = "ignore", f"{name}: {why}"
            rows.append((p, b, count, is_cross, state, reason))
            if state != "bin" and count > 0:
                problems.append(f"{g}.{p}.{b}: declared {state} ({reason or 'in the group'}) "
                                f"but hit {count} time(s)")
        for (cg, p), decls in ignores.items():
            if cg != g or g not in groups:
                continue
            for name, spec, _, _ in decls:
                if not any(r[0] == p and r[4] == "ignore" and r[5].startswith(name + ":") for r in rows):
                    problems.append(f"{g}.{p}: ignore_bins {name} matches no bin")
        rows.sort(key=lambda r: (r[3], r[0], r[1]))
        out[g] = rows
    return out, problems


def main():
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("database", help="coverage database (merged .dat)")
    ap.add_argument("--source", default=DEFAULT_SOURCE,
                    help="the covergroup source (default: bnf_cov.sv beside this script)")
    ap.add_argument("--group", action="append", default=[],
                    help="print only this covergroup (repeatable); all are still checked")
    args = ap.parse_args()
    try:
        declared = declared_groups(args.source)
        for g in args.group:
            if g not in declared:
                raise ParseError(f"{g} is not a covergroup of {args.source}")
        groups, problems = evaluate(args.database, args.source)
    except (OSError, UnicodeDecodeError, ParseError) as e:
        print(f"COVERAGE REPORT FAILED: {args.database}: {e}")
        return 1
    total = hit = n_ign = 0
    for g, rows in groups.items():
        counted = [r for r in rows if r[4] == "bin"]
        n_hit = sum(1 for r in counted if r[2] > 0)
        total += len(counted)
        hit += n_hit
        n_ign += len(rows) - len(counted)
        if args.group and g not in args.group:
            continue
        if not rows:
            print(f"{g}: NO POINTS IN THE DATABASE (never constructed)")
            print()
            continue
        print(f"{g}: {n_hit} of {len(counted)} bins hit"
              + (f" ({len(rows) - len(counted)} ignored)" if len(rows) > len(counted) else ""))
        for p in sorted({(r[3], r[0]) for r in rows}):
            pr = [r for r in counted if (r[3], r[0]) == p]
            print(f"  {'cross' if p[0] else 'point'} {p[1]}: "
                  f"{sum(1 for r in pr if r[2] > 0)} of {len(pr)}")
        width = max(len(f"{r[0]}.{r[1]}") for r in rows)
        for p, b, count, _, state, reason in rows:
            tag = "" if state == "bin" else f"  ({state}: {reason})" if reason else f"  ({state})"
            print(f"  {p + '.' + b:<{width}}  {count:>9}{tag}")
        unhit = [f"{r[0]}.{r[1]}" for r in counted if r[2] == 0]
        print(f"  unhit ({len(unhit)}){':' if unhit else ': none'}")
        for u in unhit:
            print(f"    {u}")
        print()
    n_with = sum(1 for rows in groups.values() if rows)
    print(f"covergroups: {len(declared)} declared, {n_with} with points; "
          f"bins: {hit} of {total} hit ({n_ign} ignored or illegal, not counted)")
    for p in problems:
        print(f"COVERAGE REPORT FAILED: {p}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
