#!/usr/bin/env python3
"""Prints one line per property of a finished proof: result and depth."""
import re
import sys
from pathlib import Path

name, harness, task_dir = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])

# Proof properties are the labelled asserts and covers outside the simulation-only section
text = re.sub(r"`ifndef FORMAL.*?`endif", "", harness.read_text(), flags=re.S)
labels = re.findall(r"^\s*([ac]_\w+)\s*:\s*\n\s*(assert|cover) property", text, flags=re.M)

config = (task_dir / "config.sby").read_text() if (task_dir / "config.sby").exists() else ""
mode = re.search(r"^mode\s+(\w+)", config, flags=re.M)
mode = mode.group(1) if mode else "unknown"
depth = re.search(r"^depth\s+(\d+)", config, flags=re.M)
depth = depth.group(1) if depth else "20"
log = (task_dir / "logfile.txt").read_text() if (task_dir / "logfile.txt").exists() else ""
status = re.search(r"DONE \((\w+)", log)
status = status.group(1) if status else "NOT RUN"

failed = dict(re.findall(r"failed assertion \S+?\.(\w+) at \S+ step (\d+)", log))
reached = dict(re.findall(r"reached cover statement \S+?\.(\w+) at \S+ step (\d+)", log))

kind = "cover" if mode == "cover" else "assert"
rows = []
for label, what in labels:
    if what != kind:
        continue
    if mode == "prove" and status == "PASS":
        rows.append((label, "PASS", "unbounded"))
    elif mode == "bmc" and status == "PASS":
        rows.append((label, "PASS", f"bounded, depth {depth}"))
    elif mode == "cover" and label in reached:
        rows.append((label, "PASS", f"reached at step {reached[label]}"))
    elif label in failed:
        rows.append((label, "FAIL", f"counterexample at step {failed[label]}"))
    elif mode == "cover":
        rows.append((label, "FAIL", f"not reached within depth {depth} ({status})"))
    else:
        rows.append((label, "UNDECIDED", f"run ended {status}"))

if not rows:
    rows.append(("(no property)", "FAIL", f"run ended {status}"))
for label, result, detail in rows:
    print(f"{result:9} {name:18} {label:28} {detail}")
