#!/usr/bin/env python3
# ============================================================================
# pnr_figures.py : figures and verdict of unit layouts
# ============================================================================
"""Collects the figures of one unit's layout run (build/pnr/UNIT) into
figures.txt and exits 1 unless the unit passes: the flow ended, every net is
routed, the router left no DRC violation, no setup or hold slack is negative
at either corner, and eqcheck exited 0. With --table, prints the figures of
all units as the reStructuredText table of doc/layout.rst, section 5, and
exits 1 if any unit failed or has none."""

import os
import re
import sys

CORNERS = ("wc", "bc")
SLACKS = [
    "%s_%s_%s_ps" % (corner, kind, figure)
    for corner in CORNERS
    for kind in ("setup", "hold")
    for figure in ("wns", "tns")
]


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def read_number(path):
    text = read_text(path)
    if text is None or not text.strip():
        return None
    return int(text.split()[0])


def router_violations(flow_dir, unit):
    """The last violation count of detailed routing, and the entries of the
    router's DRC report, which must agree."""
    log = read_text(os.path.join(flow_dir, "logs/asap7", unit, "base/5_2_route.log"))
    report = read_text(os.path.join(flow_dir, "reports/asap7", unit, "base/5_route_drc.rpt"))
    if log is None or report is None:
        return None
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", log)
    if not counts:
        return None
    logged = int(counts[-1])
    listed = len(re.findall(r"^\s*violation type:", report, re.MULTILINE))
    return max(logged, listed)


def collect(unit_dir, unit):
    figures = {"unit": unit}
    problems = []
    flow_dir = os.path.join(unit_dir, "flow")

    # Last commit of the RTL and macro models, marked if the tree differed
    commit = (read_text(os.path.join(unit_dir, "rtl_commit.txt")) or "").split()
    figures["rtl"] = "+".join(commit) if commit else None

    start = read_number(os.path.join(unit_dir, "start.txt"))
    synth_end = read_number(os.path.join(unit_dir, "synth_end.txt"))
    flow_end = read_number(os.path.join(unit_dir, "flow_end.txt"))
    eq_end = read_number(os.path.join(unit_dir, "eq_end.txt"))
    if None in (start, synth_end, flow_end, eq_end):
        problems.append("run incomplete")
    else:
        figures["synth_s"] = synth_end - start
        figures["flow_s"] = flow_end - synth_end
        figures["eq_s"] = eq_end - flow_end

    synth_log = read_text(os.path.join(unit_dir, "synth.log")) or ""
    match = re.search(r"\[FLOW-040\] (\d+) cells", synth_log)
    figures["synth_cells"] = int(match.group(1)) if match else None

    flow_rc = read_number(os.path.join(unit_dir, "flow_rc.txt"))
    figures["flow_rc"] = flow_rc
    if flow_rc != 0:
        problems.append("flow exit %s" % flow_rc)

    text = read_text(os.path.join(flow_dir, "reports/asap7", unit, "base/unit_figures.txt"))
    if text is None:
        problems.append("no layout figures")
    else:
        for line in text.splitlines():
            name, value = line.split()
            figures[name] = float(value)
        for name in SLACKS + ["cells", "unrouted_nets", "utilization_pct"]:
            if name not in figures:
                problems.append("figure %s missing" % name)
        if figures.get("unrouted_nets", 1) != 0:
            problems.append("%s unrouted nets" % figures.get("unrouted_nets"))
        for name in SLACKS:
            if name in figures and figures[name] < 0:
                problems.append("%s %.1f" % (name, figures[name]))

    drc = router_violations(flow_dir, unit)
    figures["drc"] = drc
    if drc is None:
        problems.append("no router DRC count")
    elif drc != 0:
        problems.append("%d router DRC violations" % drc)

    eq_rc = read_number(os.path.join(unit_dir, "eq_rc.txt"))
    figures["eq_rc"] = eq_rc
    verdicts = {0: "equivalent", 1: "not equivalent", 2: "no answer",
                3: "candidate refused", 4: "job refused", 5: "could not run"}
    figures["eq"] = verdicts.get(eq_rc, "not run")
    if eq_rc != 0:
        problems.append("eqcheck %s" % figures["eq"])

    figures["verdict"] = "pass" if not problems else "FAIL: " + "; ".join(problems)
    return figures


def write_figures(unit_dir, figures):
    with open(os.path.join(unit_dir, "figures.txt"), "w") as handle:
        for name, value in figures.items():
            handle.write("%s %s\n" % (name, value))


def read_figures(unit_dir):
    text = read_text(os.path.join(unit_dir, "figures.txt"))
    if text is None:
        return None
    figures = {}
    for line in text.splitlines():
        name, _, value = line.partition(" ")
        figures[name] = value
    return figures


def cell(figures, name, form="%s"):
    value = figures.get(name)
    if value in (None, "None"):
        return "-"
    try:
        return form % float(value)
    except (TypeError, ValueError):
        return str(value)


def table(build_dir, units):
    header = ["Unit", "RTL", "Cells", "Macros", "Area (um2)", "Util.", "Setup WC", "Hold WC",
              "Setup BC", "Hold BC", "Unrouted", "DRC", "Equivalence", "Time (s)", "Verdict"]
    rows = []
    failed = False
    for unit in units:
        figures = read_figures(os.path.join(build_dir, unit))
        if figures is None:
            rows.append([unit, "-"] + ["-"] * 12 + ["not run"])
            failed = True
            continue
        verdict = "pass" if figures.get("verdict") == "pass" else "fail"
        failed = failed or verdict != "pass"
        area = "-"
        if "cell_area_um2" in figures and "macro_area_um2" in figures:
            area = "%.0f" % (float(figures["cell_area_um2"]) + float(figures["macro_area_um2"]))
        slack = []
        for corner in CORNERS:
            for kind in ("setup", "hold"):
                slack.append("%s / %s" % (cell(figures, "%s_%s_wns_ps" % (corner, kind), "%.0f"),
                                          cell(figures, "%s_%s_tns_ps" % (corner, kind), "%.0f")))
        seconds = "-"
        if "synth_s" in figures:
            seconds = "%d" % sum(int(figures[k]) for k in ("synth_s", "flow_s", "eq_s"))
        utilization = cell(figures, "utilization_pct", "%.0f")
        if utilization != "-":
            utilization += "%"
        rows.append([unit, cell(figures, "rtl"), cell(figures, "cells", "%.0f"),
                     cell(figures, "macros", "%.0f"), area, utilization] + slack +
                    [cell(figures, "unrouted_nets", "%.0f"), cell(figures, "drc", "%.0f"),
                     figures.get("eq", "-"), seconds, verdict])

    widths = [max(len(row[i]) for row in rows + [header]) for i in range(len(header))]
    rule = " ".join("=" * width for width in widths)

    def line(row):
        return " ".join(text.ljust(width) for text, width in zip(row, widths)).rstrip()

    print(rule)
    print(line(header))
    print(rule)
    for row in rows:
        print(line(row))
    print(rule)
    return 1 if failed else 0


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--table":
        return table(sys.argv[2], sys.argv[3:])
    unit_dir, unit = sys.argv[1], sys.argv[2]
    figures = collect(unit_dir, unit)
    write_figures(unit_dir, figures)
    for name, value in figures.items():
        print("%-18s %s" % (name, value))
    return 0 if figures["verdict"] == "pass" else 1


if __name__ == "__main__":
    sys.exit(main())
