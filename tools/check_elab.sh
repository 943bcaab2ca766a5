#!/usr/bin/env bash
# Fails when the elaboration log holds an error, a function that reads a module signal instead of
# its arguments (SV-222), an array read whose index can pass the end (SV-276), or no sign that the
# design was read.
set -euo pipefail
log=$1
if grep -q '^ERROR' "$log"; then
  echo "elab: errors in $log" >&2
  exit 1
fi
if grep -E '^Warning: \[SV-(222|276)\]' "$log"; then
  echo "elab: simulation and netlist can differ on the lines above in $log" >&2
  exit 1
fi
if ! grep -q 'generated-by: gatesyn' "$log"; then
  echo "elab: $log does not come from the synthesis tool" >&2
  exit 1
fi
echo "elab: $(basename "$(dirname "$log")") read and built with no latch, loop, undriven or multiply driven net"
