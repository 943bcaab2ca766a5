#!/usr/bin/env python3
"""Conditional MPKI table of the README from the row logs of a top-level run.

Usage: mpki_table.py RUN_DIR (the folder that dv/run_top.sh wrote, one NAME.log per row)
"""
import re
import sys
from pathlib import Path

PROGRAMS = ["sort", "interp", "recurse", "databranch", "twosite", "threebr", "bytecode",
            "treewalk", "deeprec", "dispatch", "bigloop", "bankloop", "loopcount", "looplong",
            "loopskip", "loopnest", "scbias", "uop_falsehit", "loop_one"]
RANDOM_DATA = {"databranch", "deeprec", "bigloop", "loopcount", "looplong", "loopskip", "loopnest", "scbias"}
NO_RATIO_ROWS = {"uop_falsehit", "loop_one"}

MEASURE = re.compile(
    r"^MEASURE conditional MPKI \[[^\]]*TEST=(?P<row>\S+)[^\]]*\]: RTL (?P<design>[0-9.]+), "
    r"reference (?P<timed>[0-9.]+), gshare (?P<gshare>[0-9.]+) at the design's timing.*"
    r"instant update: reference (?P<instant>[0-9.]+), gshare [0-9.]+")


def figure(value):
    return f"{value:.2f}" if value >= 1.0 else f"{value:.3f}"


def read_row(run_dir, row):
    log = run_dir / f"{row}.log"
    if not log.exists():
        return None
    for line in log.read_text(errors="replace").splitlines():
        match = MEASURE.match(line)
        if match and match.group("row") == row:
            return {key: float(match.group(key)) for key in ("design", "timed", "gshare", "instant")}
    sys.exit(f"mpki_table: {log} has no timed MEASURE line of row {row}")


def cell(run_dir, row):
    figures = read_row(run_dir, row)
    if figures is None:
        return "not run"
    return ", ".join(figure(figures[key]) for key in ("design", "timed", "gshare", "instant"))


def main():
    if len(sys.argv) != 2:
        sys.exit(__doc__.strip())
    run_dir = Path(sys.argv[1])
    print("| program | large: design, reference, gshare, instant reference | large: off | "
          "small: design, reference, gshare, instant reference | gshare ratio |")
    print("|---|---|---|---|---|")
    for program in PROGRAMS:
        off = read_row(run_dir, f"{program}_nolpsc")
        if program in RANDOM_DATA:
            ratio = "no (random data)"
        elif program in NO_RATIO_ROWS:
            ratio = "no"
        else:
            ratio = "yes"
        print(f"| `{program}` | {cell(run_dir, program)} | "
              f"{figure(off['design']) if off else ''} | {cell(run_dir, program + '_small')} | "
              f"{ratio} |")


if __name__ == "__main__":
    main()
