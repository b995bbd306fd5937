#!/usr/bin/env python3
"""Layout summary from the flow's reports."""

from __future__ import annotations

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_LINE = re.compile(
    r"^corner (?P<corner>\w+) (?P<check>setup|hold) worst_slack_ps (?P<worst>-?[\d.]+) "
    r"total_negative_slack_ps (?P<total>-?[\d.]+)$"
)
RESET_LINE = re.compile(
    r"^corner (?P<corner>\w+) reset (worst_slack_ps (?P<worst>-?[\d.]+) )?"
    r"endpoints (?P<count>\d+) of (?P<outputs>\d+)$"
)
COUNT_KEYS = ("signal_nets", "unrouted_nets", "hold_buffers", "reset_paths_without_clear_arcs")
COUNT_LINE = re.compile(rf"^(?P<key>{'|'.join(COUNT_KEYS)}) (?P<value>\d+)$")

METRICS = {
    "std_cells": "finish__design__instance__count__stdcell",
    "std_area": "finish__design__instance__area__stdcell",
    "macros": "finish__design__instance__count__macros",
    "macro_area": "finish__design__instance__area__macros",
    "die_area": "finish__design__die__area",
    "fill_cells": "finish__design__instance__count__class:fill_cell",
    "tap_cells": "finish__design__instance__count__class:tap_cell",
    "sequential": "finish__design__instance__count__class:sequential_cell",
}
ROUTE_METRICS = {
    "drc_errors": "detailedroute__route__drc_errors",
    "antenna_nets": "detailedroute__antenna__violating__nets",
}


class ReportError(Exception):
    """A report, section or line is missing or unreadable."""


def load_json(path: Path) -> dict:
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    try:
        return json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path.name} is not valid JSON: {error}") from error


def pick(metrics: dict, keys: dict[str, str], source: str) -> dict[str, float]:
    values = {}
    for name, key in keys.items():
        if key not in metrics:
            raise ReportError(f"{source} has no {key}")
        values[name] = float(metrics[key])
    return values


def read_corners(
    path: Path,
) -> tuple[dict[tuple[str, str], tuple[float, float]], dict[str, tuple[float | None, int, int]], dict[str, int]]:
    """Setup and hold slack and the reset path figure (slack, outputs reached, outputs) per corner, and the counts."""
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    slacks = {}
    resets = {}
    counts = {}
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip():
            continue
        corner = CORNER_LINE.match(line)
        reset = RESET_LINE.match(line)
        count = COUNT_LINE.match(line)
        if corner:
            key = (corner["corner"], corner["check"])
            slacks[key] = (float(corner["worst"]), float(corner["total"]))
        elif reset and (reset["worst"] is None) == (reset["count"] == "0"):
            worst = None if reset["worst"] is None else float(reset["worst"])
            resets[reset["corner"]] = (worst, int(reset["count"]), int(reset["outputs"]))
        elif count:
            counts[count["key"]] = int(count["value"])
        else:
            raise ReportError(f"{path.name} line {number} not understood: {line!r}")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                raise ReportError(f"{path.name} has no {check} figure at {corner}")
        if corner not in resets:
            raise ReportError(f"{path.name} has no reset path figure at {corner}")
    for key in COUNT_KEYS:
        if key not in counts:
            raise ReportError(f"{path.name} has no {key} line")
    return slacks, resets, counts


def read_clock(path: Path) -> tuple[dict[str, tuple[float, float]], int]:
    """Rising-edge insertion delay range per corner and the sink count of the clock tree."""
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    latencies = {}
    sinks = None
    corner = None
    edge = None
    for line in path.read_text().splitlines():
        heading = re.match(r"^Clock latency at (\w+)$", line)
        if heading:
            corner = heading[1]
            edge = None
            continue
        if re.match(r"^\s*(rise|fall) -> (rise|fall)\s*$", line):
            edge = line.split()[0]
            continue
        total = re.match(r"^\s*(-?[\d.]+)\s+(-?[\d.]+) latency$", line)
        if total and corner and edge == "rise":
            latencies[corner] = (float(total[1]), float(total[2]))
            continue
        count = re.match(r"^clock_sinks (\d+)$", line)
        if count:
            sinks = int(count[1])
    for corner in CORNERS:
        if corner not in latencies:
            raise ReportError(f"{path.name} has no rising-edge clock latency at {corner}")
    if sinks is None:
        raise ReportError(f"{path.name} has no clock_sinks line")
    return latencies, sinks


def count_drc_entries(path: Path) -> int:
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    return sum(1 for line in path.read_text().splitlines() if line.startswith("violation type"))


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--corner-report", type=Path, required=True)
    parser.add_argument("--clock-report", type=Path, required=True)
    parser.add_argument("--design", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--sizes", required=True, help="size parameters as text, or none")
    args = parser.parse_args()

    try:
        finish = pick(load_json(args.logs / "6_report.json"), METRICS, "6_report.json")
        route = pick(load_json(args.logs / "5_2_route.json"), ROUTE_METRICS, "5_2_route.json")
        drc_entries = count_drc_entries(args.reports / "5_route_drc.rpt")
        slacks, resets, counts = read_corners(args.corner_report)
        latencies, sinks = read_clock(args.clock_report)
    except ReportError as error:
        print(f"pnr_report: {args.build} {args.design}: {error}", file=sys.stderr)
        return 2

    # The flow's standard cell count leaves out fill cells but includes tap cells
    logic_cells = int(finish["std_cells"] - finish["tap_cells"])
    if args.sizes == "none":
        print(f"Layout of {args.design} ({args.build.upper()} build)")
    else:
        print(f"Layout of {args.design} ({args.build.upper()} build, {args.sizes})")
    print(f"  standard cells            {int(finish['std_cells']):>10} "
          f"({logic_cells} without tap cells, {int(finish['sequential'])} sequential, "
          f"{int(finish['fill_cells'])} fill cells besides)")
    print(f"  macros                    {int(finish['macros']):>10}")
    print(f"  standard cell area        {finish['std_area']:>10.1f} um^2")
    print(f"  macro area                {finish['macro_area']:>10.1f} um^2")
    print(f"  die area                  {finish['die_area']:>10.1f} um^2")
    print(f"  router DRC violations     {int(route['drc_errors']):>10} ({drc_entries} in the DRC report)")
    print(f"  antenna violating nets    {int(route['antenna_nets']):>10}")
    print(f"  unrouted signal nets      {counts['unrouted_nets']:>10} of {counts['signal_nets']}")
    share = 100.0 * counts["hold_buffers"] / logic_cells if logic_cells else 0.0
    print(f"  hold buffers              {counts['hold_buffers']:>10} ({share:.1f}% of the cells without tap cells)")
    for corner in CORNERS:
        low, high = latencies[corner]
        print(f"  clock insertion at {corner:<2}    {low:>6.1f} to {high:.1f} ps over {sinks} sinks, after clock tree synthesis")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst, total = slacks[(corner, check)]
            print(f"  {check:<5} at {corner:<2} worst slack {worst:>10.1f} ps, total negative {total:.1f} ps")
    for corner in CORNERS:
        worst, endpoints, outputs = resets[corner]
        if worst is None:
            print(f"  reset at {corner:<2} no path found from rst_n through the clear arcs to {outputs} outputs")
        else:
            print(f"  reset at {corner:<2} worst slack {worst:>10.1f} ps, from rst_n through the clear arcs "
                  f"to {endpoints} of {outputs} outputs")
    print(f"  reset paths with the clear arcs off {counts['reset_paths_without_clear_arcs']:>4}")

    failures = []
    if route["drc_errors"] != 0 or drc_entries != 0:
        failures.append("router DRC violations")
    if counts["unrouted_nets"] != 0:
        failures.append("unrouted nets")
    for (corner, check), (worst, _) in sorted(slacks.items()):
        if worst < 0.0:
            failures.append(f"negative {check} slack at {corner}")
    for corner, (worst, _, _) in sorted(resets.items()):
        if worst is None:
            failures.append(f"no reset path timed at {corner}")
        elif worst < 0.0:
            failures.append(f"negative reset path slack at {corner}")
    if failures:
        print(f"  result                    FAIL ({', '.join(failures)})")
        return 1
    print("  result                    PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
