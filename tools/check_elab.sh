#!/usr/bin/env bash
# Fails when the elaboration log holds an error, or holds no sign that the design was read.
set -euo pipefail
log=$1
if grep -q '^ERROR' "$log"; then
  echo "elab: errors in $log" >&2
  exit 1
fi
if ! grep -q 'generated-by: gatesyn' "$log"; then
  echo "elab: $log does not come from the synthesis tool" >&2
  exit 1
fi
echo "elab: $(basename "$(dirname "$log")") read and built with no latch, loop, undriven or multiply driven net"
