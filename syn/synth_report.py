#!/usr/bin/env python3
"""Read the reports of `make synth` and print the synthesis and timing summary.

Per unit (module synthesized on its own) and corner: cell count, area, macros; per clock and
check (setup, hold) the worst negative slack (WNS), total negative slack (TNS), failing and timed
endpoints; the worst setup paths per clock (startpoint, endpoint, slack, and the RTL register
names behind them), and the worst hold paths when hold fails. Then the total of the design: each
unit counted as many times as bnf_top instantiates it.

Inputs, per unit U under --dir (build/synth):
  U/reports/asap7/U/base/synth_stat.txt   Yosys `stat` of the flow's synthesis
  U/sta/paths_<corner>.tsv                syn/synth_sta.tcl: one line per endpoint and check

Every module that bnf_top instantiates must have been synthesized, or bnf_top whole: a unit of
bnf_top that is not among the units given, or whose reports are missing, is listed as having
no result and fails the report.

Exit status: 0 every unit of bnf_top synthesized and all timed endpoints meet setup and hold at
every corner; 2 timing fails somewhere (the clocks are targets); 1 a unit of bnf_top has no
result, or a report is missing or has a line this script can't parse (a check that can't run
fails).
"""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = (("max", "setup"), ("min", "hold"))


class ReportError(Exception):
    pass


def read_stat(path):
    """Cell count, area (um^2), sequential area share, macros {type: count} from Yosys stat."""
    if not os.path.isfile(path):
        raise ReportError(f"{path}: missing")
    cells = area = seq_pct = None
    macros = {}
    in_top = False
    with open(path) as f:
        for line in f:
            s = line.strip()
            if s.startswith("=== "):
                in_top = True
                continue
            if not in_top:
                continue
            m = re.match(r"^(\d+)\s+(\S+)\s+cells$", s)
            if m:
                cells = int(m.group(1))
                continue
            m = re.match(r"^(\d+)\s+\S+\s+((fakeram|fakeregfile)\w*)$", s)
            if m:
                macros[m.group(2)] = macros.get(m.group(2), 0) + int(m.group(1))
                continue
            m = re.match(r"^Chip area for module '\\?(\S+)': ([0-9.]+)$", s)
            if m:
                area = float(m.group(2))
                continue
            m = re.match(r"^of which used for sequential elements: [0-9.]+ \(([0-9.]+)%\)$", s)
            if m:
                seq_pct = float(m.group(1))
    if cells is None or area is None:
        raise ReportError(f"{path}: no cell count or chip area (stat section missing)")
    return {"cells": cells, "area": area, "seq_pct": seq_pct, "macros": macros}


def read_paths(path):
    """Endpoint counts and {(check, clock): {endpoint: (slack, startpoint, stages)}} from the
    STA TSV; stages is (logic levels, slowest stage ps, its cell, its fan-out) or None."""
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
            elif fields[0] == "PATH" and len(fields) == 10 and eps is not None:
                _, check, clock, slack, start, end, lv, sd, scell, sfo = fields
                if check not in ("max", "min"):
                    raise ReportError(f"{path}:{n}: unknown check {check}")
                try:
                    slack = float(slack)
                    stage = None if lv == "-" else (int(lv), float(sd), scell, int(sfo))
                except ValueError:
                    raise ReportError(f"{path}:{n}: can't parse: {line.strip()}")
                d = paths.setdefault((check, clock), {})
                if end not in d or slack < d[end][0]:
                    d[end] = (slack, start, stage)
            elif fields[0] == "END" and len(fields) == 1 and eps is not None:
                ended = True
            else:
                raise ReportError(f"{path}:{n}: can't parse: {line.strip()}")
    if eps is None:
        raise ReportError(f"{path}: no ENDPOINTS line")
    if not ended:
        raise ReportError(f"{path}: no END line (STA did not finish)")
    for check in ("max", "min"):
        if sum(eps) > 0 and not any(ch == check for ch, _ in paths):
            raise ReportError(f"{path}: {sum(eps)} endpoints but no {check} path timed "
                              "(no clock reaches them?)")
    return eps, paths


def rtl_name(pin):
    """Netlist pin -> RTL signal: flop cells keep the register name plus a $_DFF..._ suffix."""
    inst, _, port = pin.rpartition("/")
    if not inst:
        return pin + " (port)"
    inst = re.sub(r"\$_[A-Z0-9_]+_$", "", inst)
    inst = re.sub(r"\$\w+\$\d+$", "", inst)
    if re.search(r"\.u_mem$", inst):
        return f"{inst}.{port} (macro)"
    return inst


def instance_counts(top_v, cfg_vh):
    """How many times bnf_top instantiates each module (generate loops over a parameter)."""
    cfg = {}
    with open(cfg_vh) as f:
        for line in f:
            m = re.match(r"^\s*localparam\s+integer\s+(\w+)\s*=\s*(\d+)\s*;", line)
            if m:
                cfg[m.group(1)] = int(m.group(2))
    with open(top_v) as f:
        lines = f.readlines()
    counts = {}
    loops = []  # stack of (multiplier, begin depth)
    depth = 0
    for line in lines:
        code = line.split("//")[0]
        m = re.search(r"\bfor\s*\(\s*\w+\s*=\s*0\s*;\s*\w+\s*<\s*(\w+)\s*;.*\bbegin\b", code)
        m_inst = re.match(r"^\s*(bnf_\w+)\s*#\s*\(", code)
        if m_inst:
            mult = 1
            for k, _ in loops:
                mult *= k
            counts[m_inst.group(1)] = counts.get(m_inst.group(1), 0) + mult
        for tok in re.findall(r"\bbegin\b|\bend\b", code):
            if tok == "begin":
                depth += 1
                if m:
                    bound = m.group(1)
                    k = cfg.get(bound, int(bound) if bound.isdigit() else None)
                    if k is None:
                        raise ReportError(f"{top_v}: loop bound {bound} not in {cfg_vh}")
                    loops.append((k, depth))
                    m = None
            else:
                if loops and loops[-1][1] == depth:
                    loops.pop()
                depth -= 1
    return counts


def fold(name):
    """RTL name with bit and generate indices folded, to group the paths of one bus."""
    return re.sub(r"\[\d+\]", "[*]", rtl_name(name))


def stage_txt(stage):
    if stage is None:
        return ""
    lv, sd, cell, fo = stage
    if lv == 0:
        return "  (0 levels: flop output straight to the endpoint)"
    return (f"  ({lv} levels; slowest stage {sd:.0f} ps, "
            f"{cell.replace('_ASAP7_75t_R', '')} fan-out {fo})")


def fmt_slack(x):
    return f"{x:9.1f}"


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--dir", default="build/synth")
    ap.add_argument("--cfg", default="enterprise")
    ap.add_argument("--paths", type=int, default=20, help="worst paths listed per clock")
    ap.add_argument("--root", default=os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    ap.add_argument("units", nargs="+")
    a = ap.parse_args()

    errors = []
    failing = []
    try:
        counts = instance_counts(os.path.join(a.root, "rtl/top/bnf_top.v"),
                                 os.path.join(a.root, f"rtl/include/bnf_cfg_{a.cfg}.vh"))
    except (OSError, ReportError) as e:
        errors.append(str(e))
        counts = {}
    counts["bnf_top"] = 1
    if "bnf_top" in a.units:
        need = ["bnf_top"]  # the whole top synthesized as one covers every unit
    else:
        need = [u for u in counts if u != "bnf_top"]
    not_run = [u for u in need if u not in a.units]
    for u in not_run:
        errors.append(f"{u}: no result (a unit of bnf_top that this run did not synthesize)")
    done = []

    total = {"cells": 0, "area": 0.0, "macros": {}}
    # (corner, check, clock) -> [wns, tns, failing, endpoints] over the whole design
    tot_t = {}
    table = []
    for u in a.units:
        k = counts.get(u, 1)
        print(f"== {u} (x{k} in bnf_top, {a.cfg})")
        try:
            st = read_stat(os.path.join(a.dir, u, "reports/asap7", u, "base/synth_stat.txt"))
        except ReportError as e:
            errors.append(str(e))
            print(f"   ERROR {e}")
            continue
        mac = ", ".join(f"{n} x{c}" for n, c in sorted(st["macros"].items())) or "none"
        seq = f", {st['seq_pct']:.0f} % sequential" if st["seq_pct"] is not None else ""
        print(f"   cells {st['cells']}, area {st['area']:.1f} um^2{seq}; macros: {mac}")
        total["cells"] += k * st["cells"]
        total["area"] += k * st["area"]
        for n, c in st["macros"].items():
            total["macros"][n] = total["macros"].get(n, 0) + k * c
        row = {"unit": u, "k": k, "cells": st["cells"], "area": st["area"],
               "macros": sum(st["macros"].values()), "t": {}}
        for corner in CORNERS:
            try:
                eps, paths = read_paths(os.path.join(a.dir, u, "sta", f"paths_{corner}.tsv"))
            except ReportError as e:
                errors.append(str(e))
                print(f"   ERROR {e}")
                continue
            timed = len({e for (ch, _), d in paths.items() if ch == "max" for e in d})
            print(f"   {corner}: endpoints {eps[0]} flop D, {eps[1]} macro inputs, "
                  f"{eps[2]} outputs; {timed} timed, {sum(eps) - timed} not timed "
                  "(constant, or no clocked start)")
            for check, cname in CHECKS:
                clocks = sorted(c for (ch, c) in paths if ch == check)
                for clock in clocks:
                    d = paths[(check, clock)]
                    sl = sorted((s, st_, e, sg) for e, (s, st_, sg) in d.items())
                    wns = min(0.0, sl[0][0])
                    tns = sum(x[0] for x in sl if x[0] < 0)
                    nf = sum(1 for x in sl if x[0] < 0)
                    row["t"][(corner, cname, clock)] = (wns, tns, nf, len(sl), sl[0][0])
                    # the PHY clock of each adapter instance is one of phy_clk_<c>
                    tclock = re.sub(r"^phy_clk_\d+$", "phy_clk_*", clock) if k > 1 else clock
                    tt = tot_t.setdefault((corner, cname, tclock), [0.0, 0.0, 0, 0])
                    tt[0] = min(tt[0], wns)
                    tt[1] += k * tns
                    tt[2] += k * nf
                    tt[3] += k * len(sl)
                    print(f"   {corner} {cname:5s} {clock:10s} WNS {fmt_slack(wns)}  "
                          f"TNS {tns:11.1f}  failing {nf:6d} / {len(sl):6d}  "
                          f"(worst slack {sl[0][0]:.1f})")
                    if nf:
                        failing.append(f"{u} {corner} {cname} {clock}: WNS {wns:.1f} ps, "
                                       f"{nf} failing endpoints")
                    if cname == "setup" or nf:
                        for s, sp, ep, sg in sl[:a.paths]:
                            if cname == "hold" and s >= 0:
                                break
                            print(f"      {s:9.1f}  {sp}  ->  {ep}{stage_txt(sg)}")
                            print(f"                 [{rtl_name(sp)}  ->  {rtl_name(ep)}]")
                    if nf:
                        groups = {}
                        for s, sp, ep, sg in sl:
                            if s >= 0:
                                break
                            g = groups.setdefault((fold(sp), fold(ep)), [0, s, sg])
                            g[0] += 1
                            if g[2] is None:
                                g[2] = sg
                        print(f"      failing endpoints by register pair (indices folded), "
                              f"{len(groups)} pairs:")
                        for (fs, fe), (cnt, w, sg) in sorted(groups.items(),
                                                             key=lambda x: x[1][1])[:a.paths]:
                            print(f"      {w:9.1f} x{cnt:<5d} {fs}  ->  {fe}{stage_txt(sg)}")
        table.append(row)
        if all(c in {k[0] for k in row["t"]} for c in CORNERS):
            done.append(u)

    print()
    print(f"== summary ({a.cfg}; slack in ps; worst = least slack, WNS = min(worst, 0); "
          "per unit synthesized once)")
    print(f"{'unit':18s} {'x':>2s} {'cells':>8s} {'area um2':>10s} {'mac':>4s}  "
          f"{'corner/check/clock':22s} {'worst':>9s} {'WNS':>9s} {'TNS':>11s} {'fail/endpoints':>16s}")
    for r in table:
        first = True
        for key in sorted(r["t"], key=lambda x: (CORNERS.index(x[0]), x[1] != "setup", x[2])):
            wns, tns, nf, ne, worst = r["t"][key]
            lead = (f"{r['unit']:18s} {r['k']:2d} {r['cells']:8d} {r['area']:10.1f} "
                    f"{r['macros']:4d}") if first else " " * 45
            print(f"{lead}  {'/'.join(key):22s} {worst:9.1f} {wns:9.1f} {tns:11.1f} "
                  f"{nf:7d} / {ne:6d}")
            first = False
        if first:
            print(f"{r['unit']:18s} {r['k']:2d} {r['cells']:8d} {r['area']:10.1f} "
                  f"{r['macros']:4d}  (no timing)")
    mac = ", ".join(f"{n} x{c}" for n, c in sorted(total["macros"].items())) or "none"
    print(f"total (each unit x its instance count): {total['cells']} cells, "
          f"{total['area']:.1f} um^2; macros: {mac}")
    for key in sorted(tot_t, key=lambda x: (CORNERS.index(x[0]), x[1] != "setup", x[2])):
        wns, tns, nf, ne = tot_t[key]
        print(f"total {'/'.join(key):22s} WNS {wns:9.1f}  TNS {tns:12.1f}  failing {nf} / {ne}")

    no_result = [u for u in need if u not in done]
    if no_result:
        print(f"units of bnf_top with no synthesis or timing result ({len(no_result)} of "
              f"{len(need)}): {' '.join(no_result)}")
    if errors:
        print()
        for e in errors:
            print(f"synth_report: ERROR {e}")
        print("synth_report: FAILED (a unit of bnf_top has no result, or a report is missing "
              "or unreadable)")
        return 1
    if failing:
        print()
        for f in failing:
            print(f"synth_report: TIMING {f}")
        print("synth_report: timing FAILED")
        return 2
    print(f"synth_report: every unit of bnf_top ({len(need)}) synthesized; all timed endpoints "
          "meet setup and hold at WC and BC")
    return 0


if __name__ == "__main__":
    sys.exit(main())
