#!/usr/bin/env python3
"""Flops, SRAM macros and cell area of one build from gatesyn's cell reports (--stat).

The totals come from the flat run, whose FLOW-040 line the flop limit is checked against. The
split per unit comes from a second run that keeps the unit modules, so its totals can differ from
the flat run's a little; both are printed.
"""

import argparse
import re
import sys
from collections import Counter

FLOP_LIMIT = {"large": 49152, "small": 24576}
FLOP_CELL = re.compile(r"^(ASYNC_DFF|DFF|DHL|DLL|SDF)")
SUMMARY = re.compile(r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+);")
SLACK = re.compile(r"met with (-?\d+) ps to spare|missed by (\d+) ps")
SECTION = re.compile(r"^=== (.+) ===$")
CELL_LINE = re.compile(r"^(\d+)\s+([0-9.]+)\s+(\S+)$")
CELLS_LINE = re.compile(r"^(\d+)\s+([0-9.]+) cells$")
COUNT_LINE = re.compile(r"^(\d+)\s+- (ports|port bits|submodules)$")
SUBMODULE_LINE = re.compile(r"^(\d+)\s+-\s+(\S+)$")
AREA_LINE = re.compile(r"^Chip area for (?:top )?module '\\?(.+)': ([0-9.]+)$")
SEQUENTIAL_LINE = re.compile(r"^of which used for sequential elements: ([0-9.]+) ")


class ReportError(Exception):
    pass


def read_stat(path):
    """Sections of a --stat report: cells by type, submodules, area and sequential area."""
    sections = {}
    section = None
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line:
                continue
            match = SECTION.match(line)
            if match:
                if match.group(1) in sections:
                    raise ReportError(f"{path}:{number}: module {match.group(1)} listed twice")
                section = {"cells": Counter(), "area": {}, "submodules": Counter(), "total": None,
                           "sequential": None, "count": None}
                sections[match.group(1)] = section
                continue
            if section is None:
                raise ReportError(f"{path}:{number}: line before the first module")
            if match := CELLS_LINE.match(line):
                section["count"] = int(match.group(1))
            elif match := CELL_LINE.match(line):
                if match.group(3) in section["cells"]:
                    raise ReportError(f"{path}:{number}: cell {match.group(3)} listed twice")
                section["cells"][match.group(3)] = int(match.group(1))
                section["area"][match.group(3)] = float(match.group(2))
            elif COUNT_LINE.match(line):
                pass
            elif match := SUBMODULE_LINE.match(line):
                section["submodules"][match.group(2)] += int(match.group(1))
            elif match := AREA_LINE.match(line):
                section["total"] = float(match.group(2))
            elif match := SEQUENTIAL_LINE.match(line):
                section["sequential"] = float(match.group(1))
            else:
                raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for name, section in sections.items():
        if section["total"] is None or section["sequential"] is None or section["count"] is None:
            raise ReportError(f"{path}: module {name} has no area or cell count")
        check_sum(path, name, section)
    return sections


def check_sum(path, name, section):
    """The cell lines must add up to the module's own count, area and sequential area."""
    cells, area = section["cells"], section["area"]
    count = sum(cells.values())
    total = sum(area.values())
    sequential = sum(value for cell, value in area.items() if FLOP_CELL.match(cell))
    slack = 0.0005 * (len(area) + 1)
    if count != section["count"] or abs(total - section["total"]) > slack \
            or abs(sequential - section["sequential"]) > slack:
        raise ReportError(f"{path}: module {name}: cell lines give {count} cells, {total:.3f} um^2, "
                          f"{sequential:.3f} um^2 in flops; the module has {section['count']}, "
                          f"{section['total']:.3f}, {section['sequential']:.3f}")


def split(section, macros):
    """Flops, macros and standard-cell area of one module's own cells."""
    flops = sum(n for cell, n in section["cells"].items() if FLOP_CELL.match(cell))
    macro_count = Counter({c: n for c, n in section["cells"].items() if c in macros})
    macro_area = sum(section["area"][c] for c in macro_count)
    return flops, macro_count, macro_area, section["total"] - macro_area


def module_of(path):
    return "sq_" + path.split(".")[-1].removeprefix("u_")


def find_module(sections, module):
    names = [name for name in sections
             if name == module or name.startswith(module + "__") or name.startswith(module + "$")]
    if len(names) != 1:
        raise ReportError(f"module {module}: {len(names)} sections in the hierarchical report")
    return names[0]


def macro_names(paths):
    names = set()
    for path in paths:
        with open(path, errors="replace") as handle:
            names.update(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", handle.read(), re.M))
    if not names:
        raise ReportError("no macro in the macro libraries")
    return names


def read_flat(args, macros):
    """The FLOW-040 line and the flat cell report, which must agree on flops and area."""
    with open(args.flat_log, errors="replace") as handle:
        log = handle.read()
    summary = SUMMARY.search(log)
    if not summary:
        raise ReportError(f"no FLOW-040 line in {args.flat_log}")
    slack = SLACK.search(log[summary.start():].splitlines()[0])
    registers, area = int(summary.group(2)), float(summary.group(3))
    flat = read_stat(args.flat_stat)
    if list(flat) != [args.top]:
        raise ReportError(f"{args.flat_stat}: modules {list(flat)}, not the flat {args.top}")
    section = flat[args.top]
    flops = split(section, macros)[0]
    if flops != registers:
        raise ReportError(f"{flops} flops in {args.flat_stat}, {registers} registers in FLOW-040")
    if abs(section["total"] - area) > 0.05:
        raise ReportError(f"{section['total']:.3f} um^2 in {args.flat_stat}, {area} in FLOW-040")
    if slack:
        slack = slack.group(1) or "-" + slack.group(2)
    return section, slack or "unparsed"


def read_units(args):
    """Sections of the hierarchical report by unit: each kept module sits once in its parent."""
    hier = read_stat(args.hier_stat)
    design = hier.pop("design hierarchy", None)
    if design is None:
        raise ReportError(f"{args.hier_stat}: no design hierarchy section")
    if not args.units:
        raise ReportError("no units given beside the hierarchical report")
    top = find_module(hier, args.top)
    units = {path: find_module(hier, module_of(path)) for path in args.units}
    core = args.units[0]
    parents = {core: top}
    for path in args.units[1:]:
        parents[path] = units[path.rsplit(".", 1)[0]] if "." in path else units[core]
    for path, parent in parents.items():
        if hier[parent]["submodules"][units[path]] != 1:
            raise ReportError(f"{units[path]} is not kept once in {parent}")
    known = set(units.values()) | {top}
    if set(hier) != known:
        raise ReportError(f"kept modules that are no unit: {sorted(set(hier) - known)}")
    for name, section in hier.items():
        if set(section["submodules"]) - known:
            raise ReportError(f"{name} holds modules that are no unit")
    rows = [(path, hier[units[path]]) for path in args.units]
    rows.append((f"top ({args.top})", hier[top]))
    return rows, design


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, choices=sorted(FLOP_LIMIT))
    parser.add_argument("--top", required=True)
    parser.add_argument("--flat-log", required=True)
    parser.add_argument("--flat-stat", required=True)
    parser.add_argument("--hier-stat", help="cell report of the run that keeps the units")
    parser.add_argument("--units", nargs="+", default=[],
                        help="instance paths of the kept units below the top, the core first")
    parser.add_argument("--macro-lib", nargs="+", required=True)
    parser.add_argument("--source", default="make synth")
    args = parser.parse_args()
    build, source = args.build, args.source

    try:
        macros = macro_names(args.macro_lib)
        flat, slack = read_flat(args, macros)
        rows, design = read_units(args) if args.hier_stat else ([], None)
    except (ReportError, OSError) as error:
        print(f"synth_report: build {build}: {error}", file=sys.stderr)
        return 1

    # Figures of the flat run
    registers, macro_count, macro_area, cell_area = split(flat, macros)
    limit = FLOP_LIMIT[build]
    print(f"build {build}: {registers} flop bits outside SRAM macros, limit {limit} ({source})")
    print(f"build {build}: estimated setup slack {slack} ps at 2500 ps ({source})")
    print(f"build {build}: {sum(macro_count.values())} SRAM macros, {macro_area:.1f} um^2 ({source})")
    for cell in sorted(macro_count):
        print(f"build {build}: {macro_count[cell]:5d} x {cell}, {flat['area'][cell]:.1f} um^2")
    print(f"build {build}: standard-cell area {cell_area:.1f} um^2, "
          f"{flat['count'] - sum(macro_count.values())} cells ({source})")
    status = 0
    if registers >= limit:
        print(f"synth_report: build {build}: flop count is over the limit", file=sys.stderr)
        status = 1
    if design is None:
        return status

    # Split of the hierarchical run, with the top's own cells beside the core
    totals = Counter()
    for label, section in rows:
        flops, unit_macros, unit_macro_area, area = split(section, macros)
        totals.update(flops=flops, macros=sum(unit_macros.values()), macro_area=unit_macro_area,
                      area=area)
        print(f"build {build}: unit {label}: {area:.1f} um^2, {flops} flops, "
              f"{sum(unit_macros.values())} macros, {unit_macro_area:.1f} um^2 in macros")
    print(f"build {build}: units of the hierarchical run: {totals['area']:.1f} um^2, "
          f"{totals['flops']} flops, {totals['macros']} macros, {totals['macro_area']:.1f} um^2 "
          f"in macros")
    print(f"build {build}: flat run less hierarchical run: {cell_area - totals['area']:+.1f} um^2, "
          f"{registers - totals['flops']:+d} flops, "
          f"{sum(macro_count.values()) - totals['macros']:+d} macros")

    design_flops, design_macros, _, _ = split(design, macros)
    margin = max(0.0005 * (len(design["area"]) + len(rows)), 0.05)
    if totals["flops"] != design_flops or totals["macros"] != sum(design_macros.values()) \
            or abs(totals["area"] + totals["macro_area"] - design["total"]) > margin:
        print(f"synth_report: build {build}: the units add up to {totals['flops']} flops, "
              f"{totals['macros']} macros, {totals['area'] + totals['macro_area']:.1f} um^2; the "
              f"hierarchical design holds {design_flops}, {sum(design_macros.values())}, "
              f"{design['total']:.1f}", file=sys.stderr)
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
