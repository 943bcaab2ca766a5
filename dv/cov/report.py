#!/usr/bin/env python3
"""Line and branch coverage of rtl/ from the data that the instrumented test runs left behind."""

import argparse
import glob
import os
import re
import subprocess
import sys
from collections import defaultdict

BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
FIELD_RE = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")
CORNER_RE = re.compile(r"^MEASURE corner cases \[[^\]]*\]: (.*); required: (.*)$")


class CoverageError(Exception):
    pass


def list_rows(path, min_fields):
    rows = []
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if not fields or fields[0].startswith("#") or len(fields) < min_fields:
                continue
            rows.append(fields)
    return rows


def read_results(path):
    if not os.path.isfile(path):
        raise CoverageError(f"no results at {path}: run make test first")
    results = {}
    with open(path) as handle:
        for text in handle:
            fields = text.split()
            if len(fields) >= 2 and fields[0] in ("PASS", "FAIL", "KNOWN"):
                results[fields[1]] = fields[0]
    return results


def check_runs(kind, names, results, data_of, newest_source):
    """Every row must have passed and left data that is newer than the design."""
    problems = []
    for name in names:
        status = results.get(name)
        data = data_of(name)
        if status is None:
            problems.append(f"{kind} {name}: not in the results")
        elif status == "KNOWN" and not os.path.isfile(data):
            print(f"coverage: {kind} {name} fails as a known issue and left no data")
        elif status not in ("PASS", "KNOWN"):
            problems.append(f"{kind} {name}: failed")
        elif not os.path.isfile(data):
            problems.append(f"{kind} {name}: no coverage data ({data}), which make test leaves "
                            "with COVERAGE=1 (the default)")
        elif os.path.getmtime(data) < newest_source:
            problems.append(f"{kind} {name}: coverage data older than rtl/")
    return problems


def read_exclusions(path, root):
    """Entries are 'file|lines|range FILE PATTERN -- REASON'; see the header of the file."""
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            if " -- " not in text:
                raise CoverageError(f"{path}:{number}: exclusion without a reason")
            rule, reason = text.split(" -- ", 1)
            fields = rule.split(None, 2)
            if len(fields) < 2 or fields[0] not in ("file", "lines", "range") or not reason.strip():
                raise CoverageError(f"{path}:{number}: cannot read '{text}'")
            kind, name = fields[0], fields[1]
            pattern = fields[2] if len(fields) > 2 else ""
            if kind != "file" and not pattern:
                raise CoverageError(f"{path}:{number}: {kind} needs a pattern")
            if not glob.glob(os.path.join(root, name)):
                raise CoverageError(f"{path}:{number}: no file {name}")
            entries.append((number, kind, name, pattern, reason.strip()))
    return entries


def excluded_lines(entries, root, path):
    """Map file -> excluded line numbers; an entry that matches nothing is an error."""
    excluded = defaultdict(set)
    for number, kind, names, pattern, _ in entries:
        hits = 0
        for name in sorted(glob.glob(os.path.join(root, names))):
            matched = match_lines(kind, pattern, name, f"{path}:{number}")
            hits += len(matched)
            if matched:
                excluded[os.path.relpath(name, root)] |= matched
        if not hits:
            raise CoverageError(f"{path}:{number}: exclusion matches no line of {names}")
    return excluded


def match_lines(kind, pattern, name, where):
    """Line numbers of one file that an entry covers."""
    with open(name) as handle:
        source = handle.read().splitlines()
    matched = set()
    if kind == "file":
        matched = set(range(1, len(source) + 1))
    elif kind == "lines":
        regex = re.compile(pattern)
        matched = {i for i, text in enumerate(source, 1) if regex.search(text)}
    else:
        if " ... " not in pattern:
            raise CoverageError(f"{where}: range needs 'START ... END'")
        start, end = (re.compile(part) for part in pattern.split(" ... ", 1))
        inside = False
        for i, text in enumerate(source, 1):
            if inside:
                matched.add(i)
                inside = not end.search(text)
            elif start.search(text):
                matched.add(i)
                inside = True
        if inside:
            raise CoverageError(f"{where}: range in {name} does not end")
    return matched


def line_span(fields):
    spec = fields.get("S")
    line = int(fields["l"])
    if not spec:
        return [line]
    lines = []
    for part in spec.split(","):
        first, _, last = part.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def read_points(path, root):
    """Sum the counts of each source point over instances and builds."""
    rtl = os.path.join(root, "rtl") + os.sep
    points = defaultdict(int)
    spans = {}
    others = 0
    with open(path, encoding="latin-1") as handle:
        for text in handle:
            match = POINT_RE.match(text.rstrip("\n"))
            if not match:
                continue
            fields = dict(FIELD_RE.findall(match.group(1)))
            if "f" not in fields or "l" not in fields:
                raise CoverageError(f"cannot read coverage point {text.strip()!r}")
            name = os.path.normpath(os.path.join(root, fields["f"]))
            if not name.startswith(rtl):
                others += 1
                continue
            name = os.path.relpath(name, root)
            key = (name, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""))
            points[key] += int(match.group(2))
            spans[key] = line_span(fields)
    return points, spans, others


def corner_cases(run_dirs):
    """Counter -> (total, rows that reached it); a run without the line is an error."""
    totals = {}
    for name, run_dir in run_dirs:
        log = os.path.join(run_dir, "sim.log")
        found = None
        if os.path.isfile(log):
            with open(log, errors="replace") as handle:
                for text in handle:
                    match = CORNER_RE.match(text.strip())
                    if match:
                        found = match
        if not found:
            raise CoverageError(f"top {name}: no corner-case line in {log}")
        for item in found.group(1).split(", "):
            counter, _, value = item.rpartition(" ")
            total, rows = totals.setdefault(counter, [0, []])
            if value == "n/a":
                continue
            if not value.isdigit():
                raise CoverageError(f"top {name}: cannot read corner case '{item}'")
            totals[counter][0] += int(value)
            if int(value) > 0:
                rows.append(name)
    return totals


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build")
    parser.add_argument("--exclusions", default="dv/cov/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = os.path.abspath(args.root)
    build = os.path.abspath(args.build)
    out = os.path.join(build, "cov")
    os.makedirs(out, exist_ok=True)

    # Runs and their data
    rtl_dir = os.path.join(root, "rtl")
    newest = max(os.path.getmtime(os.path.join(rtl_dir, f)) for f in os.listdir(rtl_dir)
                 if f.endswith((".sv", ".f")))
    units = [row[0] for row in list_rows(os.path.join(root, "dv/unit/tests.list"), 1)]
    tops = list_rows(os.path.join(root, "dv/tests/list"), 4)
    top_dirs = {row[0]: os.path.join(build, "dv", "run", f"{row[0]}-{row[2]}-{row[3]}")
                for row in tops}

    def unit_data(name):
        return os.path.join(build, "unit", name, "coverage.dat")

    def top_data(name):
        return os.path.join(top_dirs[name], "coverage.dat")

    problems = check_runs("unit", units, read_results(os.path.join(build, "unit/results.txt")),
                          unit_data, newest)
    problems += check_runs("top", list(top_dirs), read_results(os.path.join(build, "dv/results.txt")),
                           top_data, newest)
    if problems:
        raise CoverageError("\n".join(problems))
    data = [path for path in [unit_data(name) for name in units] +
            [top_data(name) for name in top_dirs] if os.path.isfile(path)]

    # Merge with the simulator's own tool
    merged = os.path.join(out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True, cwd=root,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--write-info", os.path.join(out, "merged.info"), merged],
                   check=True, cwd=root, stdout=subprocess.DEVNULL)
    points, spans, others = read_points(merged, root)
    if not points:
        raise CoverageError(f"no coverage point of rtl/ in {merged}")

    entries = read_exclusions(os.path.join(root, args.exclusions), root)
    excluded = excluded_lines(entries, root, args.exclusions)

    # Lines: a line is hit when any point on it ran; branches: every arm point on its own
    line_hits = defaultdict(dict)
    arms = defaultdict(dict)
    for key, count in points.items():
        name, line, _, comment = key
        skip = excluded.get(name, set())
        if comment in BRANCH_ARMS and line not in skip:
            arms[name][key] = count
        for number in spans[key]:
            if number not in skip:
                line_hits[name][number] = max(line_hits[name].get(number, 0), count)

    files = sorted(f"rtl/{f}" for f in os.listdir(rtl_dir) if f.endswith(".sv"))
    measured = {key[0] for key in points}
    report = [f"{'file':28} {'lines':>17} {'branches':>17}"]
    sums = [0, 0, 0, 0]
    below = []
    for name in files:
        lines = line_hits.get(name, {})
        line_hit = sum(1 for count in lines.values() if count > 0)
        branch = arms.get(name, {})
        branch_hit = sum(1 for count in branch.values() if count > 0)
        if not lines and not branch:
            reason = "excluded" if name in measured else "no points"
            report.append(f"{name:28} {reason:>17} {'':>17}")
            continue
        figures = (line_hit, len(lines), branch_hit, len(branch))
        sums = [a + b for a, b in zip(sums, figures)]
        line_pct, branch_pct = percent(line_hit, len(lines)), percent(branch_hit, len(branch))
        report.append(f"{name:28} {line_hit:6}/{len(lines):<5} {line_pct:5.1f}% "
                      f"{branch_hit:6}/{len(branch):<5} {branch_pct:5.1f}%")
        if min(line_pct, branch_pct) < args.target:
            below.append(name)
    line_pct, branch_pct = percent(sums[0], sums[1]), percent(sums[2], sums[3])
    report.append(f"{'total':28} {sums[0]:6}/{sums[1]:<5} {line_pct:5.1f}% "
                  f"{sums[2]:6}/{sums[3]:<5} {branch_pct:5.1f}%")
    report.append(f"merged {len(data)} runs ({len(units)} unit, {len(top_dirs)} top), "
                  f"{len(entries)} exclusions, {others} points outside rtl/ ignored")

    # Uncovered lines and arms, for whoever writes the next test
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        for name in files:
            path = os.path.join(root, name)
            with open(path) as source_file:
                source = source_file.read().splitlines()
            missed = sorted(n for n, count in line_hits.get(name, {}).items() if count == 0)
            missed_arms = sorted((key[1], key[3]) for key, count in arms.get(name, {}).items()
                                 if count == 0)
            for number in missed:
                handle.write(f"{name}:{number}: line: {source[number - 1].strip()}\n")
            for number, comment in missed_arms:
                handle.write(f"{name}:{number}: {comment}: {source[number - 1].strip()}\n")

    # Corner cases of the test plan
    totals = corner_cases([(name, top_dirs[name]) for name in top_dirs])
    cover_missed = [counter for counter, (total, _) in totals.items() if total == 0]
    report.append("corner cases (total, rows that reached it):")
    for counter, (total, rows) in totals.items():
        report.append(f"  {counter:28} {total:8} {len(rows):4}")

    verdict = []
    missed = bool(cover_missed)
    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        state = "met" if value >= args.target else "MISSED"
        missed = missed or value < args.target
        verdict.append(f"{label} {value:.1f} % ({state})")
    verdict.append(f"corner cases {len(totals) - len(cover_missed)} of {len(totals)} reached"
                   + (f" (MISSED: {', '.join(cover_missed)})" if cover_missed else ""))
    report.append(f"coverage target {args.target:g} %: " + ", ".join(verdict))
    if below:
        report.append(f"files under {args.target:g} %: {' '.join(below)}")
    report.append(f"uncovered lines and arms: {os.path.join(out, 'uncovered.txt')}")
    with open(os.path.join(out, "report.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))
    return 1 if missed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        print(f"coverage: {error}", file=sys.stderr)
        sys.exit(1)
