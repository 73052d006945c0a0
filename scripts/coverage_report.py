#!/usr/bin/env python3
# ============================================================================
# coverage_report.py : RTL coverage figures and cover point check
# ============================================================================

import argparse
import os
import re
import sys
from collections import defaultdict

TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)$")
HARNESS = re.compile(r"^    cover (.+?) +(\d+)$")


def fail(message):
    print(f"coverage: {message}")
    return 1


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------

def read_points(path):
    """Points of verilator_coverage data, counts summed over the hierarchy.

    The page names the module with its parameters. Only cover properties keep
    the module, without its parameters, so every parameter set of a module
    adds to the same source point.
    """
    points = defaultdict(int)
    with open(path, encoding="utf-8") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
            module = fields.get("page", "").split("/")[-1].split("__")[0] if fields["t"] == "user" else ""
            key = (fields["f"], int(fields["l"]), int(fields.get("n", 0)), fields["t"], module,
                   fields.get("o", ""))
            points[key] += int(match.group(2))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            columns = text.split("\t")
            if len(columns) != 3 or not columns[2].strip():
                raise ValueError(f"{path}:{number}: needs file, lines and a reason")
            first, _, last = columns[1].partition("-")
            rules.append({"file": columns[0], "first": int(first), "last": int(last or first),
                          "reason": columns[2], "where": f"{path}:{number}", "used": 0})
    return rules


def read_harness(path):
    counts = {}
    with open(path, encoding="utf-8") as covers:
        for number, text in enumerate(covers, 1):
            match = HARNESS.match(text.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            counts[match.group(1)] = int(match.group(2))
    return counts


def read_plan(path):
    """Cover point names in the second column of the plan's cover point table."""
    names = []
    cell = ""
    section = False
    with open(path, encoding="utf-8") as plan:
        for text in plan:
            if re.match(r"^\d+\. Cover points$", text.strip()):
                section = True
            elif section and re.match(r"^\d+\. ", text.strip()):
                break
            elif section and text.startswith("|"):
                cell += " " + text.split("|")[2].strip()
            elif section and text.startswith("+"):
                names += re.findall(r"``([^`]+)``", cell)
                cell = ""
    return names


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def row(name, figures):
    lines_hit, lines, branches_hit, branches = figures
    return (f"  {name:<38} {lines_hit:5d}/{lines:<5d} {percent(lines_hit, lines):6.1f} %"
            f"   {branches_hit:5d}/{branches:<5d} {percent(branches_hit, branches):6.1f} %")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--harness", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    try:
        points = read_points(args.data)
        rules = read_exclusions(args.exclusions)
        harness = read_harness(args.harness)
        plan = read_plan(args.plan)
    except (OSError, ValueError, KeyError) as error:
        return fail(f"cannot read the inputs, {error}")
    failed = 0

    # RTL points, exclusions applied
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    excluded = []
    for (source, line, column, kind, page, what), count in sorted(points.items()):
        if not source.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        rule = next((r for r in rules if r["file"] == source and r["first"] <= line <= r["last"]), None)
        if rule:
            rule["used"] += 1
            excluded.append(f"{source}:{line} {kind} {what}  ({rule['reason']})")
            continue
        slot = 0 if kind == "line" else 2
        per_file[source][slot + 1] += 1
        if count:
            per_file[source][slot] += 1
        else:
            missed.append(f"{source}:{line}:{column} {kind} {what}")
    if not per_file:
        return fail(f"no RTL point in {args.data}")
    for rule in rules:
        if not rule["used"]:
            print(f"coverage: exclusion {rule['where']} matches no point")
            failed = 1

    # cover properties of the bound checkers, summed over instances
    properties = defaultdict(int)
    for (source, line, column, kind, page, what), count in points.items():
        if kind == "user" and source.startswith("dv/checkers/"):
            properties[f"{page}.{what}"] += count

    # ------------------------------------------------------------------------
    # Report
    # ------------------------------------------------------------------------
    report = []
    heading = f"  {'unit':<38} {'lines':>21}   {'branches':>21}"
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for source, figures in per_file.items():
        for index in range(4):
            per_unit[os.path.dirname(source)][index] += figures[index]
            total[index] += figures[index]

    report.append("RTL coverage per unit folder")
    report.append(heading)
    report += [row(unit, per_unit[unit]) for unit in sorted(per_unit)]
    report.append(row("total", total))
    report.append("")
    report.append("RTL coverage per file")
    report.append(heading)
    report += [row(source, per_file[source]) for source in sorted(per_file)]
    report.append("")

    report.append("Cover properties of the bound checkers")
    for name in sorted(properties):
        report.append(f"  {name:<60} {properties[name]:10d}{'' if properties[name] else '  MISSED'}")
    report.append("")
    report.append("Cover points of the testbench")
    for name in sorted(harness):
        report.append(f"  {name:<60} {harness[name]:10d}{'' if harness[name] else '  MISSED'}")
    report.append("")

    # verdicts
    verdicts = []
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    if line_figure < TARGET:
        verdicts.append(f"line coverage {line_figure:.1f} % is below {TARGET:.0f} %")
    if branch_figure < TARGET:
        verdicts.append(f"branch coverage {branch_figure:.1f} % is below {TARGET:.0f} %")
    if not properties:
        verdicts.append("no cover property of the bound checkers in the data")
    if not harness:
        verdicts.append(f"no testbench cover point in {args.harness}")
    if not plan:
        verdicts.append(f"no cover point named in the cover point table of {args.plan}")
    for name in plan:
        if name not in properties and name not in harness:
            verdicts.append(f"cover point {name} of the plan is not in the data")
    for name, count in list(properties.items()) + list(harness.items()):
        if count == 0:
            verdicts.append(f"cover point {name} missed")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "report.txt"), "w", encoding="utf-8") as text:
        text.write("\n".join(report) + "\n")
    with open(os.path.join(args.out, "missed.txt"), "w", encoding="utf-8") as text:
        text.write("\n".join(missed) + ("\n" if missed else ""))
    with open(os.path.join(args.out, "excluded.txt"), "w", encoding="utf-8") as text:
        text.write("\n".join(excluded) + ("\n" if excluded else ""))

    print("\n".join(report))
    print(f"coverage: {len(excluded)} points excluded, {len(missed)} missed, listed in {args.out}")
    for verdict in verdicts:
        print(f"coverage: FAIL, {verdict}")
    if verdicts or failed:
        return 1
    print(f"coverage: lines {line_figure:.1f} %, branches {branch_figure:.1f} %, "
          f"{len(properties) + len(harness)} cover points hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
