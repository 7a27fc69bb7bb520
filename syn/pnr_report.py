#!/usr/bin/env python3
"""Read the reports of `make pnr` and print the layout summary of each unit.

Per unit (module laid out on its own): die and core area, standard-cell and macro area,
utilization, cell and macro counts, power at each corner (the flow's final report); router DRC
violations and antenna violations after detailed routing; per corner (WC, BC), check (setup,
hold) and clock the worst slack, the worst negative slack (WNS = min(worst, 0)), the total
negative slack (TNS) and the failing and timed endpoints, from the routed timing of
syn/pnr_sta.tcl, cross-checked against the flow's own worst slack of both corners.

Inputs, per unit U under --dir (build/pnr), F = U/logs/asap7/U/base, R = U/reports/asap7/U/base:
  F/2_1_floorplan.json     the flow's floorplan metrics: die and core area
  F/5_2_route.json         the flow's detailed-route metrics: DRC errors after the last iteration
  F/6_report.json          the flow's final metrics: area, utilization, counts, power, slack
  F/6_report.log           the final report's log: report_design_area
  R/6_finish.rpt           the final report: report_power per corner
  R/5_route_drc.rpt        the detailed router's violation list (empty when there is none)
  R/drt_antennas.log       check_antennas after detailed routing (the violators)
  F/5_2_route.log          the detailed-route log: check_antennas' summary lines
  U/sta/paths.tsv          syn/pnr_sta.tcl: every endpoint's worst slack per corner and check

Every module that bnf_top instantiates (rtl/top/bnf_top.v, each once) must have a layout, or
bnf_top must be laid out whole: a unit of bnf_top that is not among the units given, or whose
folder or reports are missing, is listed as having no layout and fails the report.

Exit status: 0 every unit of bnf_top routed clean (no DRC or antenna violation) with no negative
setup or hold slack at either corner; 2 a violation somewhere; 1 a unit of bnf_top has no
layout, or a report or section is missing or has a line this script can't parse (a check that
can't run fails).
"""

import argparse
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = (("max", "setup"), ("min", "hold"))
# The flow's worst slack and this script's per-endpoint worst may differ by rounding only.
SLACK_TOL_PS = 0.5


class ReportError(Exception):
    pass


def top_units(top_v):
    """Modules that bnf_top instantiates, each once, in the order of the file."""
    units = []
    with open(top_v) as f:
        for line in f:
            m = re.match(r"^\s*(bnf_\w+)\s*#\s*\(", line.split("//")[0])
            if m and m.group(1) not in units:
                units.append(m.group(1))
    if not units:
        raise ReportError(f"{top_v}: no unit instances found")
    return units


def read_json(path, keys):
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    try:
        with open(path) as f:
            d = json.load(f)
    except ValueError as e:
        raise ReportError(f"{path}: can't parse: {e}")
    miss = [k for k in keys if k not in d]
    if miss:
        raise ReportError(f"{path}: no {', '.join(miss)}")
    return d


def read_drc(path):
    """Violations in the detailed router's report: each a 'violation type:' line followed by
    its indented detail lines (sources, box, layer)."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    n = 0
    with open(path) as f:
        for ln, line in enumerate(f, 1):
            if not line.strip():
                continue
            if line.startswith("violation type:"):
                n += 1
            elif not (line[0].isspace() and n):
                raise ReportError(f"{path}:{ln}: can't parse: {line.strip()}")
    return n


def read_antenna(rpt, log):
    """Net and pin violations of the check_antennas after detailed routing: its summary lines
    (the last ones of the detailed-route log) and its report file (the violators, empty when
    there is none)."""
    for p in (rpt, log):
        if not os.path.isfile(p):
            raise ReportError(f"{p}: missing")
    nets = pins = None
    with open(log) as f:
        for line in f:
            m = re.search(r"\[INFO ANT-0002\] Found (\d+) net violations", line)
            if m:
                nets = int(m.group(1))
            m = re.search(r"\[INFO ANT-0001\] Found (\d+) pin violations", line)
            if m:
                pins = int(m.group(1))
    if nets is None or pins is None:
        raise ReportError(f"{log}: no check_antennas summary (ANT-0001/ANT-0002)")
    with open(rpt) as f:
        listed = sum(1 for line in f if line.strip())
    if listed and not nets and not pins:
        raise ReportError(f"{rpt}: lists violators but the summary says none")
    return nets, pins


def read_design_area(path):
    """report_design_area of the final report's log: 'Design area A um^2 U% utilization.'"""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    with open(path) as f:
        for line in f:
            m = re.match(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$", line.strip())
            if m:
                return float(m.group(1)), float(m.group(2))
    raise ReportError(f"{path}: no report_design_area line")


def read_power(path):
    """report_power per corner in the final report: the 'Total' row (watts) after 'Corner: C'
    in the 'finish report_power' section."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    power = {}
    section = False
    corner = None
    with open(path) as f:
        for line in f:
            s = line.strip()
            if s == "finish report_power":
                section = True
                continue
            if not section:
                continue
            if s.startswith("finish ") or s.startswith("===="):
                if power:
                    break
                continue
            m = re.match(r"^Corner: (\S+)$", s)
            if m:
                corner = m.group(1)
                continue
            if s.startswith("Total") and corner is not None:
                m = re.match(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%$", s)
                try:
                    power[corner] = float(m.group(4))
                except (AttributeError, ValueError):
                    raise ReportError(f"{path}: can't parse: {s}")
                corner = None
    for c in CORNERS:
        if c not in power:
            raise ReportError(f"{path}: no report_power total for corner {c}")
    return power


def read_paths(path):
    """{(corner, check, clock): {endpoint: slack}} and the endpoint counts from paths.tsv."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    eps = None
    ended = False
    paths = {}
    with open(path) as f:
        for n, line in enumerate(f, 1):
            fields = line.rstrip("\n").split("\t")
            if ended:
                raise ReportError(f"{path}:{n}: text after END")
            if fields[0] == "ENDPOINTS" and len(fields) == 4 and eps is None:
                try:
                    eps = tuple(int(x) for x in fields[1:])
                except ValueError:
                    raise ReportError(f"{path}:{n}: can't parse: {line.strip()}")
            elif fields[0] == "PATH" and len(fields) == 7 and eps is not None:
                _, corner, check, clock, slack, start, end = fields
                if corner not in CORNERS or check not in ("max", "min"):
                    raise ReportError(f"{path}:{n}: unknown corner or check: {line.strip()}")
                try:
                    slack = float(slack)
                except ValueError:
                    raise ReportError(f"{path}:{n}: can't parse: {line.strip()}")
                d = paths.setdefault((corner, check, clock), {})
                if end not in d or slack < d[end][0]:
                    d[end] = (slack, start)
            elif fields[0] == "END" and len(fields) == 1 and eps is not None:
                ended = True
            else:
                raise ReportError(f"{path}:{n}: can't parse: {line.strip()}")
    if eps is None:
        raise ReportError(f"{path}: no ENDPOINTS line")
    if not ended:
        raise ReportError(f"{path}: no END line (STA did not finish)")
    for corner in CORNERS:
        for check, cname in CHECKS:
            if not any(k[0] == corner and k[1] == check for k in paths):
                raise ReportError(f"{path}: no {cname} path timed at {corner}")
    return eps, paths


def unit_report(d, u, verbose_paths):
    """Print one unit; return (violations, row)."""
    f = os.path.join(d, u, "logs/asap7", u, "base")
    r = os.path.join(d, u, "reports/asap7", u, "base")
    fp = read_json(os.path.join(f, "2_1_floorplan.json"),
                   ["floorplan__design__die__area", "floorplan__design__core__area"])
    dr = read_json(os.path.join(f, "5_2_route.json"), ["detailedroute__route__drc_errors"])
    fin = read_json(os.path.join(f, "6_report.json"),
                    ["finish__design__instance__count__stdcell",
                     "finish__design__instance__area__stdcell",
                     "finish__design__instance__count__macros",
                     "finish__design__instance__area__macros",
                     "finish__design__instance__utilization",
                     "finish__timing__setup__ws", "finish__timing__hold__ws",
                     "finish__power__total"])
    drc = read_drc(os.path.join(r, "5_route_drc.rpt"))
    ant_nets, ant_pins = read_antenna(os.path.join(r, "drt_antennas.log"),
                                      os.path.join(f, "5_2_route.log"))
    area, util = read_design_area(os.path.join(f, "6_report.log"))
    power = read_power(os.path.join(r, "6_finish.rpt"))
    eps, paths = read_paths(os.path.join(d, u, "sta", "paths.tsv"))

    viol = []
    die = fp["floorplan__design__die__area"]
    core = fp["floorplan__design__core__area"]
    print(f"== {u}")
    print(f"   die {die:.1f} um^2, core {core:.1f} um^2; cells "
          f"{fin['finish__design__instance__count__stdcell']} "
          f"({fin['finish__design__instance__area__stdcell']:.1f} um^2), macros "
          f"{fin['finish__design__instance__count__macros']} "
          f"({fin['finish__design__instance__area__macros']:.1f} um^2); design area "
          f"{area:.0f} um^2, utilization {util:.0f} %")
    print("   power " + ", ".join(f"{c} {power[c] * 1e3:.3f} mW" for c in CORNERS))
    dre = dr["detailedroute__route__drc_errors"]
    print(f"   router DRC violations {drc} (report), {dre} (metrics); antenna violations "
          f"{ant_nets} nets, {ant_pins} pins")
    if drc != dre:
        raise ReportError(f"{u}: DRC report lists {drc} violations, metrics say {dre}")
    if drc:
        viol.append(f"{u}: {drc} router DRC violations")
    if ant_nets or ant_pins:
        viol.append(f"{u}: antenna violations on {ant_nets} nets ({ant_pins} pins)")

    timed = len({e for k, dd in paths.items() if k[1] == "max" and k[0] == "WC" for e in dd})
    print(f"   endpoints: {eps[0]} flop data/async pins, {eps[1]} macro inputs, {eps[2]} outputs;"
          f" {timed} timed for setup at WC")
    row = {"unit": u, "die": die, "cells": fin["finish__design__instance__count__stdcell"],
           "macros": fin["finish__design__instance__count__macros"], "util": util,
           "drc": drc, "ant": ant_nets, "power": power, "t": {}}
    worst_all = {"max": None, "min": None}
    for corner in CORNERS:
        for check, cname in CHECKS:
            for clock in sorted(c for (co, ch, c) in paths if co == corner and ch == check):
                dd = paths[(corner, check, clock)]
                sl = sorted((s, sp, e) for e, (s, sp) in dd.items())
                worst = sl[0][0]
                wns = min(0.0, worst)
                tns = sum(x[0] for x in sl if x[0] < 0)
                nf = sum(1 for x in sl if x[0] < 0)
                row["t"][(corner, cname, clock)] = (worst, wns, tns, nf, len(sl))
                if worst_all[check] is None or worst < worst_all[check]:
                    worst_all[check] = worst
                print(f"   {corner} {cname:5s} {clock:10s} worst {worst:9.1f}  WNS {wns:9.1f}  "
                      f"TNS {tns:11.1f}  failing {nf:6d} / {len(sl):6d}")
                if nf:
                    viol.append(f"{u} {corner} {cname} {clock}: WNS {wns:.1f} ps, TNS "
                                f"{tns:.1f} ps, {nf} failing endpoints")
                    for s, sp, e in sl[:verbose_paths]:
                        if s >= 0:
                            break
                        print(f"      {s:9.1f}  {sp}  ->  {e}")
    for check, key in (("max", "finish__timing__setup__ws"), ("min", "finish__timing__hold__ws")):
        if abs(fin[key] - worst_all[check]) > SLACK_TOL_PS:
            raise ReportError(f"{u}: flow's {key} {fin[key]:.2f} ps, routed STA worst "
                              f"{worst_all[check]:.2f} ps: the two timings disagree")
    return viol, row


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--dir", default="build/pnr")
    ap.add_argument("--cfg", default="boot")
    ap.add_argument("--paths", type=int, default=10, help="failing paths listed per clock")
    ap.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    ap.add_argument("units", nargs="+")
    a = ap.parse_args()

    errors, viol, rows = [], [], []
    print(f"pnr_report: {a.cfg}, units {' '.join(a.units)}")
    try:
        need = top_units(os.path.join(a.root, "rtl/top/bnf_top.v"))
    except (OSError, ReportError) as e:
        errors.append(str(e))
        need = []
    if "bnf_top" in a.units:
        need = ["bnf_top"]  # the whole top laid out as one covers every unit
    not_run = [u for u in need if u not in a.units]
    for u in not_run:
        errors.append(f"{u}: no layout (a unit of bnf_top that this run did not lay out)")
    for u in a.units:
        if not os.path.isdir(os.path.join(a.dir, u)):
            print(f"== {u}\n   ERROR no layout: {os.path.join(a.dir, u)} missing")
            errors.append(f"{u}: no layout ({os.path.join(a.dir, u)} missing)")
            continue
        try:
            v, row = unit_report(a.dir, u, a.paths)
        except ReportError as e:
            print(f"== {u}\n   ERROR {e}")
            errors.append(str(e))
            continue
        viol += v
        rows.append(row)

    print()
    print(f"== summary ({a.cfg}; slack in ps, worst = least slack)")
    for r in rows:
        t = r["t"]
        def w(corner, cname):
            return min((v[0] for k, v in t.items() if k[0] == corner and k[1] == cname),
                       default=float("nan"))
        print(f"{r['unit']:18s} cells {r['cells']:7d} macros {r['macros']:3d} die "
              f"{r['die']:9.1f} um^2 util {r['util']:3.0f} %  DRC {r['drc']}  antenna {r['ant']}"
              f"  setup WC {w('WC', 'setup'):7.1f} BC {w('BC', 'setup'):7.1f}"
              f"  hold WC {w('WC', 'hold'):6.1f} BC {w('BC', 'hold'):6.1f}")

    no_layout = [u for u in need if u in not_run or u not in [r["unit"] for r in rows]]
    if no_layout:
        print(f"units of bnf_top with no layout result ({len(no_layout)} of {len(need)}): "
              f"{' '.join(no_layout)}")
    if errors:
        print()
        for e in errors:
            print(f"pnr_report: ERROR {e}")
        print("pnr_report: FAILED (a unit of bnf_top has no layout, or a report is missing or "
              "unreadable)")
        return 1
    if viol:
        print()
        for v in viol:
            print(f"pnr_report: VIOLATION {v}")
        print("pnr_report: FAILED (violations)")
        return 2
    print(f"pnr_report: every unit of bnf_top ({len(need)}) routed with no DRC or antenna "
          "violation and no negative setup or hold slack at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
