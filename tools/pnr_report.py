#!/usr/bin/env python3

import re
import sys
from pathlib import Path

DRC_LINES = (
    re.compile(r"violation type: \S.*"),
    re.compile(r"\s+srcs:( \S+)*"),
    re.compile(r"\s+bbox = \([-\d.]+, [-\d.]+\) - \([-\d.]+, [-\d.]+\) on Layer \S+"),
)
ROUTE_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
FIGURE = re.compile(r"(\w+) (?:(\w+) )?(-?\d+(?:\.\d+)?)")
TOTALS = ("nets", "routed_nets", "cells", "macros", "hold_buffers", "hold_buffers_inputs", "hold_buffers_outputs",
          "hold_buffers_registers", "area", "insertion_min", "insertion_max")
SLACKS = ("setup_wns", "setup_tns", "setup_worst_slack", "hold_wns", "hold_tns", "hold_worst_slack")
INSERTIONS = ("flop_insertion_min", "flop_insertion_max", "macro_insertion_min", "macro_insertion_max")
RESET_SLACKS = ("recovery_worst_slack", "removal_worst_slack")


def fail(message):
    sys.exit(f"error: {message}")


def read(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text().splitlines()


def drc_count(reports):
    lines = [line for line in read(reports / "5_route_drc.rpt") if line.strip()]
    if len(lines) % 3:
        fail(f"5_route_drc.rpt has {len(lines)} lines, not whole violations of three")
    for number, line in enumerate(lines):
        if not DRC_LINES[number % 3].fullmatch(line):
            fail(f"5_route_drc.rpt: cannot read line {number + 1}: {line}")
    return len(lines) // 3


def route_count(logs):
    counts = [int(m.group(1)) for line in read(logs / "5_2_route.log") if (m := ROUTE_COUNT.search(line))]
    if not counts:
        fail("5_2_route.log gives no violation count")
    return counts[-1]


def figures(reports, corners, reset):
    per_corner = SLACKS + INSERTIONS + (RESET_SLACKS if reset else ())
    wanted = [(name, None) for name in TOTALS] + [(name, c) for c in corners for name in per_corner]
    values = {}
    for line in read(reports / "6_signoff.rpt"):
        match = FIGURE.fullmatch(line)
        if not match or match.groups()[:2] not in wanted:
            fail(f"6_signoff.rpt: cannot read line: {line}")
        name, corner, value = match.groups()
        values[(name, corner)] = float(value)
    missing = [" ".join(filter(None, key)) for key in wanted if key not in values]
    if missing:
        fail("6_signoff.rpt lacks " + ", ".join(missing))
    return values


def main():
    arguments = sys.argv[1:]
    reset = arguments[:1] == ["--reset"]
    if reset:
        arguments = arguments[1:]
    if len(arguments) < 3:
        fail("usage: pnr_report.py [--reset] REPORTS_DIR LOGS_DIR CORNER...")
    reports, logs, corners = Path(arguments[0]), Path(arguments[1]), arguments[2:]
    drc = drc_count(reports)
    last = route_count(logs)
    if drc != last:
        fail(f"5_route_drc.rpt lists {drc} violations and the route log ends at {last}")
    values = figures(reports, corners, reset)

    nets, routed = int(values[("nets", None)]), int(values[("routed_nets", None)])
    print(f"routed nets      {routed} of {nets}")
    print(f"DRC violations   {drc}")
    print(f"cells            {int(values[('cells', None)])}")
    print(f"macros           {int(values[('macros', None)])}")
    print(f"hold buffers     {int(values[('hold_buffers', None)])}"
          f" ({int(values[('hold_buffers_inputs', None)])} behind inputs,"
          f" {int(values[('hold_buffers_outputs', None)])} toward outputs,"
          f" {int(values[('hold_buffers_registers', None)])} between registers)")
    print(f"area             {values[('area', None)]:.1f} um2")
    print(f"clock at flops   {values[('insertion_min', None)]:.1f} to {values[('insertion_max', None)]:.1f} ps, all corners")
    for corner in corners:
        v = {name: values[(name, corner)] for name in INSERTIONS}
        print(f"clock at {corner:6}  flops {v['flop_insertion_min']:.1f} to {v['flop_insertion_max']:.1f} ps,"
              f" macros {v['macro_insertion_min']:.1f} to {v['macro_insertion_max']:.1f} ps")
    print("corner  setup WNS  setup TNS  hold WNS  hold TNS  (ps; worst setup, hold slack)")
    for corner in corners:
        v = {name: values[(name, corner)] for name in SLACKS}
        print(f"{corner:6} {v['setup_wns']:10.1f} {v['setup_tns']:10.1f} {v['hold_wns']:9.1f} {v['hold_tns']:9.1f}"
              f"  ({v['setup_worst_slack']:+.1f}, {v['hold_worst_slack']:+.1f})")
    if reset:
        print("corner  reset recovery  reset removal  (ps, worst slack at the flops)")
        for corner in corners:
            print(f"{corner:6} {values[('recovery_worst_slack', corner)]:+15.1f}"
                  f" {values[('removal_worst_slack', corner)]:+14.1f}")

    checked = ("setup_wns", "hold_wns") + (RESET_SLACKS if reset else ())
    negative = [c for c in corners for name in checked if values[(name, c)] < 0]
    if routed != nets or drc or negative:
        print("error: the layout is not clean", file=sys.stderr)
        sys.exit(2)


if __name__ == "__main__":
    main()
