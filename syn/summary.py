#!/usr/bin/env python3
import json
import sys
from pathlib import Path

FIELDS = ("top", "cells", "registers", "area", "estimate_slack_ps", "estimate_startpoint",
          "estimate_endpoint", "estimate_levels", "slack_ps", "startpoint", "endpoint", "levels",
          "wall_s")


def read_unit(folder):
    path = Path(folder) / "summary.json"
    if not path.is_file():
        return None, [f"{path} is missing"]
    try:
        summary = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        return None, [f"{path} does not parse: {error}"]
    return summary, [f"{path} has no {field}" for field in FIELDS if field not in summary]


# A name without a pin is a port, timed against the constraints' port delays
def place(name):
    return name if "/" in name else f"{name} (port)"


def main(folders):
    if not folders:
        print("no units given", file=sys.stderr)
        return 1

    errors = []
    rows = []
    paths = []
    netlist_misses = []
    slacks = {}
    builds = []
    for folder in folders:
        unit = Path(folder).name
        summary, problems = read_unit(folder)
        errors += problems
        if summary is None or problems:
            rows.append((unit,) + ("-",) * 7 + ("missing",))
            continue
        slacks[unit] = float(summary["estimate_slack_ps"])
        if summary.get("blackboxes"):
            builds.append((unit, summary["blackboxes"].split()))

        slack = float(summary["estimate_slack_ps"])
        netlist_slack = float(summary["slack_ps"])
        verdict = "met" if slack >= 0 else "MISSED"
        if slack < 0:
            errors.append(f"{unit} misses the clock by {-slack:.0f} ps")
        if netlist_slack < 0:
            netlist_misses.append((unit, netlist_slack, place(summary["startpoint"]),
                                   place(summary["endpoint"]), summary["levels"]))

        rows.append((unit, f"{summary['cells']}", f"{summary['registers']}",
                     f"{float(summary['area']):.0f}", f"{slack:.0f}",
                     f"{summary['estimate_levels']}", f"{netlist_slack:.0f}",
                     f"{float(summary['wall_s']):.0f}", verdict))
        paths.append((unit, place(summary["estimate_startpoint"]),
                       place(summary["estimate_endpoint"])))

    header = ("unit", "cells", "registers", "area um2", "slack ps", "levels", "netlist ps",
              "wall s", "clock")
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    print()
    print("Worst paths:")
    for unit, start, end in paths:
        print(f"  {unit}: {start} -> {end}")

    # A top synthesized with units as black boxes is timed across the units by their models, and
    # inside them by the units' own runs, so its least slack is the lower of the two.
    if builds:
        print()
        print("Whole builds, with units as black boxes (each instance of a box counts as one "
              "cell above):")
    for unit, boxes in builds:
        missing = [box for box in boxes if box not in slacks]
        if missing:
            errors.append(f"{unit} needs the runs of {' '.join(missing)}")
            continue
        least, where = min((slacks[name], name) for name in [unit] + boxes)
        print(f"  {unit}: least slack {least:.0f} ps, in {where} "
              f"(own run {slacks[unit]:.0f} ps, "
              + ", ".join(f"inside {box} {slacks[box]:.0f} ps" for box in boxes) + ")")
        if least < 0:
            errors.append(f"{unit} misses the clock by {-least:.0f} ps as a whole")

    if netlist_misses:
        print()
        print("Negative slack in the netlist's own timing (ideal clock, wire load by area, "
              "no buffer trees):")
        for unit, slack, start, end, levels in netlist_misses:
            print(f"  {unit}: {slack:.0f} ps, {levels} levels, {start} -> {end}")

    sys.stdout.flush()
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
