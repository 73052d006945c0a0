#!/usr/bin/env python3
# ============================================================================
# pnr_report.py : figures of the units laid out by make pnr
# ============================================================================
#
# Usage: pnr_report.py BUILD_DIR... (one build/pnr/<unit> folder each)
#
# Reads, per unit, the summary written at the end of the flow
# (syn/report_pnr.tcl: cells, area, utilization, unrouted nets, worst setup
# and hold slack per corner) and the violation count of the detailed
# router's last iteration, and prints one row per unit. Exits non-zero
# when a report is missing or a figure cannot be read, or when a unit
# misses a criterion (unrouted net, router violation, negative slack).

import os
import re
import sys

CORNERS = ("WC", "BC")
SUB = os.path.join("asap7", "hld_dfe", "base")
KEYS = ["top", "cells", "macros", "area_um2", "utilization_pct", "unrouted_nets"] + [
    f"{kind}_ws_{c}" for c in CORNERS for kind in ("setup", "hold")]
DRT = re.compile(r"Number of violations = (\d+)")


class Missing(Exception):
    pass


def read_summary(path):
    if not os.path.isfile(path):
        raise Missing(f"no report {path}")
    figures = {}
    with open(path) as f:
        for line in f:
            words = line.split()
            if len(words) != 2:
                raise Missing(f"unparsed line in {path}: {line.rstrip()}")
            figures[words[0]] = words[1]
    absent = [k for k in KEYS if k not in figures]
    if absent:
        raise Missing(f"{path} lacks {', '.join(absent)}")
    try:
        for k in KEYS[1:]:
            figures[k] = float(figures[k])
    except ValueError as e:
        raise Missing(f"unparsed figure in {path}: {e}")
    return figures


def read_drc(path):
    """Violations after the router's last iteration, from its log."""
    if not os.path.isfile(path):
        raise Missing(f"no log {path}")
    with open(path) as f:
        counts = DRT.findall(f.read())
    if not counts:
        raise Missing(f"no violation count in {path}")
    return int(counts[-1])


def main(dirs):
    if not dirs:
        print("pnr_report: no unit folder given")
        return 1
    head = (f"{'unit':<12} {'top':<22} {'cells':>7} {'area um2':>9} {'util%':>6}"
            + "".join(f" {k + ' ' + c:>9}" for c in CORNERS for k in ("WNS", "hold"))
            + f" {'DRC':>5} {'unrout':>6}  result")
    print(head)
    status = 0
    for d in dirs:
        unit = os.path.basename(os.path.normpath(d))
        try:
            fig = read_summary(os.path.join(d, "reports", SUB, "6_pnr_summary.rpt"))
            drc = read_drc(os.path.join(d, "logs", SUB, "5_2_route.log"))
        except Missing as e:
            print(f"{unit:<12} missing: {e}")
            status = 1
            continue
        slacks = [fig[f"{k}_ws_{c}"] for c in CORNERS for k in ("setup", "hold")]
        ok = drc == 0 and fig["unrouted_nets"] == 0 and min(slacks) >= 0
        status |= 0 if ok else 1
        print(f"{unit:<12} {fig['top']:<22} {fig['cells']:>7.0f} {fig['area_um2']:>9.1f}"
              f" {fig['utilization_pct']:>6.1f}"
              + "".join(f" {s:>9.1f}" for s in slacks)
              + f" {drc:>5} {fig['unrouted_nets']:>6.0f}  {'pass' if ok else 'MISS'}")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
