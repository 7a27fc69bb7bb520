#!/usr/bin/env python3
"""Read-out of the functional coverage of the top-level tests.

Reads a Verilator coverage database (the merged file that `make cov-top-<cfg>` writes) and
prints, for every covergroup declared in bnf_cov.sv, each bin of its coverpoints and crosses
with its hit count, then the bins that were not hit. Exits non-zero when a line of the database
cannot be parsed, or when a covergroup of bnf_cov.sv has no point in the database (a group that
was never constructed is a hole in the coverage, not something to skip).

Database format (Verilator's "SystemC::Coverage-3"): comment lines start with '#'; every other
line is  C '<fields>' <count>  where <fields> is a list of key-value pairs, each pair opened by
the byte 0x01 and its key separated from its value by the byte 0x02. Covergroup bins carry
t=covergroup, page=v_covergroup/__vlAnonCG_<group>, bin=<bin name>, and
h=__vlAnonCG_<group>.<coverpoint or cross>.<bin name>; cross bins also carry cross=1.
"""

import argparse
import os
import re
import sys

LINE_RE = re.compile(r"^C '(.*)' (\d+)$")
GROUP_RE = re.compile(r"^\s*covergroup\s+(\w+)\b")
PAGE_PREFIX = "v_covergroup/__vlAnonCG_"
HIER_PREFIX = "__vlAnonCG_"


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
    """{group: {(point, bin): (count, is_cross)}} of the covergroup points of the database."""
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
            key = (point, name)
            is_cross = fields.get("cross") == "1"
            prev = groups.setdefault(group, {}).get(key)
            if prev is not None:
                # one point per bin in a merged database; add repeats of a bin all the same
                count += prev[0]
            groups[group][key] = (count, is_cross)
    return groups


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    ap = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    ap.add_argument("database", help="coverage database (merged .dat)")
    ap.add_argument("--source", default=os.path.join(here, "bnf_cov.sv"),
                    help="the covergroup source (default: bnf_cov.sv beside this script)")
    ap.add_argument("--group", action="append", default=[],
                    help="print only this covergroup (repeatable); all are still checked")
    args = ap.parse_args()

    declared = declared_groups(args.source)
    if not declared:
        print(f"COVERAGE REPORT FAILED: no covergroup declared in {args.source}")
        return 1
    for g in args.group:
        if g not in declared:
            print(f"COVERAGE REPORT FAILED: {g} is not a covergroup of {args.source}")
            return 1
    try:
        groups = read_bins(args.database)
    except (OSError, UnicodeDecodeError, ParseError) as e:
        print(f"COVERAGE REPORT FAILED: {args.database}: {e}")
        return 1

    missing = [g for g in declared if g not in groups]
    extra = sorted(g for g in groups if g not in declared)
    total = 0
    hit = 0
    for g in declared:
        bins = groups.get(g, {})
        n_hit = sum(1 for c, _ in bins.values() if c > 0)
        total += len(bins)
        hit += n_hit
        if args.group and g not in args.group:
            continue
        if not bins:
            print(f"{g}: NO POINTS IN THE DATABASE (never constructed)")
            print()
            continue
        print(f"{g}: {n_hit} of {len(bins)} bins hit")
        # coverpoints first, then crosses, each in name order
        keys = sorted(bins, key=lambda k: (bins[k][1], k[0], k[1]))
        width = max(len(f"{p}.{b}") for p, b in keys)
        for p, b in keys:
            print(f"  {p + '.' + b:<{width}}  {bins[(p, b)][0]:>9}")
        unhit = [f"{p}.{b}" for p, b in keys if bins[(p, b)][0] == 0]
        print(f"  unhit ({len(unhit)}){':' if unhit else ': none'}")
        for u in unhit:
            print(f"    {u}")
        print()
    for g in extra:
        print(f"note: covergroup {g} is in the database but not declared in {args.source}")
    print(f"covergroups: {len(declared)} declared, {len(declared) - len(missing)} with points; "
          f"bins: {hit} of {total} hit")
    if missing:
        print(f"COVERAGE REPORT FAILED: no points for {', '.join(missing)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
