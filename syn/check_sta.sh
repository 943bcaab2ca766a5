#!/usr/bin/env bash
# Worst setup path of a report written by sta.tcl
# Usage: check_sta.sh REPORT BUILD. Exits 1 on a missing or unparsed report, a constraint
# problem, an error of the timer, or negative setup slack. Pins over the slew, load and fan-out
# limits are counted and pass, because layout repairs them and its own check fails on any left.
set -euo pipefail
report=$1
build=$2

fail() {
  echo "check_sta: build $build: $1 ($report)" >&2
  exit 1
}

section() {
  sed -n "/^== $1\$/,/^== end $1\$/p" "$report" | grep -v '^=='
}

[ -s "$report" ] || fail "no timing report"
if grep -q '^Error' "$report"; then
  grep '^Error' "$report" >&2
  fail "the timer stopped on an error"
fi
grep -q '^== end check_setup$' "$report" || fail "the constraint checks did not finish"
for check in max_slew max_capacitance max_fanout; do
  grep -q "^== end $check\$" "$report" || fail "the $check check did not finish"
done

# Unclocked registers, unconstrained endpoints and loops
problems=$(section check_setup | grep -c . || true)
if [ "$problems" -ne 0 ]; then
  section check_setup | head -20 >&2
  fail "$problems lines of constraint problems"
fi

# The worst path of each path group comes before the slack figures
read -r path_slack start end < <(awk '
  /^worst slack max/ { exit }
  /^Startpoint: / { start = $2 }
  /^Endpoint: / { end = $2 }
  / slack \((MET|VIOLATED)\)$/ {
    if (best == "" || $1 + 0 < best + 0) { best = $1; best_start = start; best_end = end }
  }
  END { if (best != "") print best, best_start, best_end }
' "$report") || true
setup=$(sed -nE 's/^worst slack max (-?[0-9]+\.[0-9]+)$/\1/p' "$report")
hold=$(sed -nE 's/^worst slack min (-?[0-9]+\.[0-9]+)$/\1/p' "$report")
tns=$(sed -nE 's/^tns max (-?[0-9]+\.[0-9]+)$/\1/p' "$report")
[ -n "$start" ] && [ -n "$end" ] || fail "no worst path"
[ -n "$path_slack" ] && [ -n "$setup" ] && [ -n "$hold" ] && [ -n "$tns" ] || fail "no slack figures"
[ "$path_slack" = "$setup" ] || fail "the worst path ($path_slack ps) is not the worst slack ($setup ps)"

# Pins over the slew, load and fan-out limits: the lines of each report against the timer's count
declare -A over
for check in max_slew max_capacitance max_fanout; do
  over[$check]=$(section $check | grep -c '(VIOLATED)$' || true)
  count=$(sed -nE "s/^violations $check ([0-9]+)\$/\1/p" "$report")
  [ -n "$count" ] || fail "no $check count"
  [ "$count" = "${over[$check]}" ] || fail "$count $check violations counted, ${over[$check]} listed"
done

echo "build $build: static timing setup slack $setup ps at 2500 ps, total negative $tns ps (make synth)"
echo "build $build: worst setup path from $start to $end"
echo "build $build: hold slack $hold ps with an ideal clock"
echo "build $build: ${over[max_slew]} max-slew, ${over[max_capacitance]} max-capacitance and" \
  "${over[max_fanout]} max-fanout violations before layout, not failed here because layout repairs them"
if awk -v s="$setup" 'BEGIN { exit !(s < 0) }'; then
  fail "negative setup slack"
fi
