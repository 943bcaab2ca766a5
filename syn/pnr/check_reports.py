#!/usr/bin/env python3
"""Pass or fail one layout run from the reports of the flow."""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
LIMITS = {"max_slew": "max-slew", "max_capacitance": "max-capacitance", "max_fanout": "max-fanout"}
AREA_GROUPS = {"macros": "macro", "cells": "standard-cell", "physical": "tap and filler"}


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def parse_final_checks(text):
    slacks = {}
    nets = None
    unrouted_names = []
    areas = {}
    limits = {}
    for line in text.splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] == "slack" and len(words) >= 4:
            corner, check, value = words[1], words[2], words[3]
            if value == "none":
                raise ReportError(f"no {check} path at corner {corner}")
            try:
                slacks[(corner, check)] = (float(value), " ".join(words[4:]))
            except ValueError:
                raise ReportError(f"unparsed slack line: {line}")
        elif words[0] == "limits" and len(words) in (4, 5) and words[2] in LIMITS:
            corner, check = words[1], words[2]
            if (corner, check) in limits:
                raise ReportError(f"second {LIMITS[check]} count for {corner}: {line}")
            try:
                limits[(corner, check)] = (int(words[3]), " ".join(words[4:]))
            except ValueError:
                raise ReportError(f"unparsed limit line: {line}")
            # A corner's count names its worst pin when it is not zero
            if corner != "all" and (limits[(corner, check)][0] > 0) != (len(words) == 5):
                raise ReportError(f"unparsed limit line: {line}")
        elif words[0] == "nets" and len(words) == 4 and words[2] == "unrouted":
            nets = (int(words[1]), int(words[3]))
        elif words[0] == "unrouted" and len(words) == 2:
            unrouted_names.append(words[1])
        elif words[0] == "area" and len(words) == 4 and words[1] in AREA_GROUPS:
            try:
                areas[words[1]] = (int(words[2]), float(words[3]))
            except ValueError:
                raise ReportError(f"unparsed area line: {line}")
        else:
            raise ReportError(f"unparsed line in the final checks: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"no {check} slack for corner {corner}")
    for check, name in LIMITS.items():
        for corner in CORNERS + ("all",):
            if (corner, check) not in limits:
                raise ReportError(f"no {name} count for {corner} in the final checks")
        per_corner = [limits[(corner, check)][0] for corner in CORNERS]
        overall = limits[("all", check)][0]
        # Every pin over a limit at some corner is over it in the timer's count of all corners
        if not max(per_corner) <= overall <= sum(per_corner):
            raise ReportError(f"{name} counts per corner {per_corner} do not match the timer's "
                              f"count of {overall} over all corners")
    if nets is None:
        raise ReportError("no routed-net count in the final checks")
    if nets[0] == 0:
        raise ReportError("the final checks found no signal nets")
    for group in AREA_GROUPS:
        if group not in areas:
            raise ReportError(f"no {AREA_GROUPS[group]} area in the final checks")
    if areas["cells"][0] == 0:
        raise ReportError("the final checks found no standard cells")
    return slacks, limits, nets, unrouted_names, areas


def synthesis_macros(text):
    found = re.findall(r"^build \S+: (\d+) SRAM macros, ([0-9.]+) um\^2", text, re.MULTILINE)
    if not found:
        raise ReportError("no macro count in the synthesis report")
    return int(found[-1][0])


def count_drc(text):
    # The router writes one "violation type" line per marker.
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def route_log_violations(text):
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts:
        raise ReportError("no violation count in the detailed-route log")
    return int(counts[-1])


def design_area(text):
    found = re.findall(r"Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", text)
    if not found:
        raise ReportError("no design area in the final report log")
    area, utilization = found[-1]
    return float(area), float(utilization)


def count_cells(text):
    # Instances of the routed netlist, which leaves out fill and tap cells
    pattern = r"^\s*[A-Za-z_]\w*\s+(?:\\\S+\s+|[A-Za-z_][\w$]*\s*)\(\s*(?:\.|$)"
    return len(re.findall(pattern, text, re.MULTILINE))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--design", required=True)
    parser.add_argument("--flow", required=True, type=Path, help="WORK_HOME of the run")
    parser.add_argument("--variant", default="base")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--synth-area", type=Path,
                        help="synthesis report of the netlist, whose macro count must match")
    args = parser.parse_args()

    tail = Path(args.platform) / args.design / args.variant
    reports = args.flow / "reports" / tail
    results = args.flow / "results" / tail
    logs = args.flow / "logs" / tail
    failures = []

    try:
        slacks, limits, nets, unrouted_names, areas = parse_final_checks(
            read(reports / "6_final_checks.rpt"))
        drc_markers = count_drc(read(reports / "5_route_drc.rpt"))
        drc_logged = route_log_violations(read(logs / "5_2_route.log"))
        area, utilization = design_area(read(logs / "6_report.log"))
        cells = count_cells(read(results / "6_final.v"))
        synth_macros = synthesis_macros(read(args.synth_area)) if args.synth_area else None
    except ReportError as error:
        print(f"FAIL {args.design}: {error}")
        return 1

    print(f"{args.design}: design area {area:.1f} um^2 at {utilization:.1f} % utilization, "
          f"{cells} cells in the routed netlist")
    count, area = areas["macros"]
    print(f"{args.design}: {count} SRAM macros, {area:.1f} um^2 of macro footprint")
    count, area = areas["cells"]
    print(f"{args.design}: standard-cell area {area:.1f} um^2 in {count} cells, "
          f"{areas['physical'][1]:.1f} um^2 more in {areas['physical'][0]} taps and fillers")
    if synth_macros is not None and synth_macros != areas["macros"][0]:
        failures.append(f"{areas['macros'][0]} macros after layout, {synth_macros} from synthesis")
    for corner in CORNERS:
        for check in CHECKS:
            value, endpoint = slacks[(corner, check)]
            print(f"{args.design}: worst {check} slack at {corner} {value:.1f} ps ({endpoint})")
            if value < 0:
                failures.append(f"negative {check} slack at {corner}")
    for corner in CORNERS:
        counts = []
        for check, name in LIMITS.items():
            count, pin = limits[(corner, check)]
            counts.append(f"{count} {name}" + (f" (worst {pin})" if count else ""))
            if count:
                failures.append(f"{count} {name} violations at {corner}")
        print(f"{args.design}: violations at {corner}: " + ", ".join(counts))
    print(f"{args.design}: {nets[0]} signal nets, {nets[1]} without wires")
    if nets[1] or unrouted_names:
        failures.append(f"{nets[1]} nets not routed")
    print(f"{args.design}: {drc_markers} router DRC markers, last router count {drc_logged}")
    if drc_markers or drc_logged:
        failures.append("router DRC violations")

    if failures:
        print(f"FAIL {args.design}: " + ", ".join(failures))
        return 1
    print(f"PASS {args.design}: routed, no router DRC violation, no negative slack and no "
          f"slew, capacitance or fan-out violation at " + " or ".join(CORNERS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
