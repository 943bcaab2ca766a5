#!/usr/bin/env bash
# Flop count from a synthesis log: the register count of the FLOW-040 summary line.
# Usage: flop_report.sh LOG BUILD [NETLIST]. Exits 1 when the line is missing or the count is over
# the limit. With the netlist, the flops are also counted per unit and must add up to the log's count.
set -euo pipefail
log=$1
build=$2
netlist=${3:-}
case "$build" in
  large) limit=49152 ;;
  small) limit=24576 ;;
  *) echo "flop_report: unknown build $build" >&2; exit 1 ;;
esac
line=$(grep -m1 -E '\[FLOW-040\] [0-9]+ cells, [0-9]+ of them registers' "$log" || true)
if [ -z "$line" ]; then
  echo "flop_report: no register count in $log" >&2
  exit 1
fi
regs=$(sed -E 's/.*cells, ([0-9]+) of them registers.*/\1/' <<<"$line")
slack=$(sed -nE 's/.*met with (-?[0-9]+) ps to spare.*/\1/p; s/.*missed by ([0-9]+) ps.*/-\1/p' <<<"$line")
echo "build $build: $regs flop bits outside SRAM macros, limit $limit (make synth)"
echo "build $build: estimated setup slack ${slack:-unparsed} ps at 2500 ps (make synth)"
if [ "$regs" -ge "$limit" ]; then
  echo "build $build: flop count is over the limit" >&2
  exit 1
fi

# Flops per unit, by the instance path below the core
[ -n "$netlist" ] || exit 0
if [ ! -s "$netlist" ]; then
  echo "flop_report: no netlist $netlist" >&2
  exit 1
fi
awk -v build="$build" -v total="$regs" '
  $1 ~ /^(DFF|DHL|DLL|SDF)/ && $2 ~ /^\\u_ifu\./ {
    n = split(substr($2, 2), part, ".")
    unit = part[2]
    if (unit !~ /^u_/) {
      unit = "u_ifu"
    } else if (n > 3 && part[3] ~ /^u_/) {
      unit = unit "." part[3]
    }
    count[unit]++
    sum++
  }
  END {
    for (unit in count) {
      printf "build %s: %6d flops in %s\n", build, count[unit], unit | "sort -k6"
    }
    close("sort -k6")
    if (sum != total) {
      printf "flop_report: %d flops in the netlist, %d in the log\n", sum, total > "/dev/stderr"
      exit 1
    }
  }
' "$netlist"
