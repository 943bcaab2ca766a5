#!/usr/bin/env bash
# Runs the top-level test list: builds the testbenches and traces, and runs each row once its
# testbench is built. Usage: run_top.sh OUT_DIR [NAME...]. Closes with 'N passed, N failed'. JOBS
# job slots (nproc by default, or those of a calling make -j) are shared by the rows and by the
# files of the builds, and OUT_DIR/times.txt holds the build and run times in seconds.
# RUN_TARGET gives the make words that run one row (default: the Verilator testbench), and
# BUILD_SIM=0 skips the Verilator build for a simulator that compiles as it runs. DV_OUT, when
# set, holds the programs and traces that OUT_DIR would otherwise hold. ROW_TAG, when set, keeps
# only the rows that carry that word among their knobs. COVERAGE=1 runs instrumented testbenches
# that leave coverage.dat in every run folder.
set -uo pipefail
. "$(dirname "$0")/pool.sh"
out=$(realpath -m "$1")
shift
list=dv/tests/list
jobs=${JOBS:-$(nproc)}
run_target=${RUN_TARGET:-run}
build_sim=${BUILD_SIM:-1}
row_tag=${ROW_TAG:-}
dvout=$(realpath -m "${DV_OUT:-$out}")
sim_suffix=$([ "${COVERAGE:-0}" = 1 ] && echo -cov)
mkdir -p "$out" "$dvout"

all_rows=$(awk '!/^#/ && NF >= 4 { print $1, $2, $3 }' "$list")
rows=$all_rows

# A tagged subset must keep a row of every program and every build of the list, so that a new
# program fails here until one of its rows is tagged
if [ -n "$row_tag" ]; then
  rows=$(awk -v tag="$row_tag" '!/^#/ && NF >= 4 {
    for (i = 5; i <= NF; i++) if ($i == tag) { print $1, $2, $3; break } }' "$list")
  : >"$out/results.txt"
  for column in 2:program 3:build; do
    for value in $(awk -v c="${column%:*}" '{ print $c }' <<<"$all_rows" | sort -u); do
      awk -v c="${column%:*}" '{ print $c }' <<<"$rows" | grep -qx "$value" ||
        echo "FAIL subset: no row of ${column#*:} $value is tagged $row_tag in $list" \
          >>"$out/results.txt"
    done
  done
  if [ -s "$out/results.txt" ]; then
    cat "$out/results.txt"
    echo "top: 0 passed, $(wc -l <"$out/results.txt") failed"
    exit 1
  fi
fi

if [ $# -gt 0 ]; then
  rows=$(grep -wE "^($(IFS='|'; echo "$*"))" <<<"$rows")
fi
[ -n "$rows" ] || { echo "top: no test selected"; exit 1; }

# Both testbench builds, the traces and the rows are one make, so a row starts as soon as its build
# and the traces are there, and every make below takes its jobs from the same slots. A row whose
# build or trace failed fails.
make_sim() {
  local build=$1 start=$SECONDS
  # A parallel C++ build can trip over its own precompiled header; one clean retry covers it
  make --no-print-directory -f dv/dv.mk dv-sim BUILD="$build" DV_OUT="$dvout" >"$out/sim-$build.log" 2>&1 ||
    { rm -rf "$dvout/sim-$build$sim_suffix"
      make --no-print-directory -f dv/dv.mk dv-sim BUILD="$build" DV_OUT="$dvout" >"$out/sim-$build.log" 2>&1; } ||
    { tail -30 "$out/sim-$build.log"; echo "top: testbench build of $build failed"; return 1; }
  echo "sim-$build $((SECONDS - start)) -" >"$out/times-sim-$build"
}

# Traces of another run of this script on the same DV_OUT are waited for, not made again
make_traces() {
  local programs=("$@")
  flock "$dvout/.traces.lock" make --no-print-directory -f dv/dv.mk DV_OUT="$dvout" \
    "${programs[@]/#/$dvout/progs/}" >"$out/traces.log" 2>&1 ||
    { tail -30 "$out/traces.log"; echo "top: traces failed"; return 1; }
}

run_row() {
  local name=$1 build=$2 start=$SECONDS
  if ((build_sim)) && [ ! -s "$out/times-sim-$build" ]; then
    echo "FAIL $name (testbench build of $build failed, see $out/sim-$build.log)" >"$out/$name.result"
  elif [ ! -e "$out/traces.done" ]; then
    echo "FAIL $name (traces failed, see $out/traces.log)" >"$out/$name.result"
  elif timeout 900 make --no-print-directory -f dv/dv.mk $run_target TEST="$name" DV_OUT="$dvout" \
      >"$out/$name.log" 2>&1; then
    echo "PASS $name" >"$out/$name.result"
  else
    echo "FAIL $name" >"$out/$name.result"
  fi
  echo "$name - $((SECONDS - start))" >"$out/times-$name"
}
export -f make_sim make_traces run_row
export out dvout sim_suffix build_sim run_target

rm -f "$out"/times-* "$out"/*.result "$out/traces.done"
programs=$(awk '{ print $2 ".trace" }' <<<"$rows" | sort -u)
builds=$( ((build_sim)) && awk '{ print $3 }' <<<"$rows" | sort -u)
{
  echo "SHELL := /bin/bash"
  echo "all: $(awk '{ printf " row-%s", $1 }' <<<"$rows")"
  echo "traces: ; +@make_traces $(echo $programs) && touch $out/traces.done || true"
  for build in $builds; do
    echo "sim-$build: ; +@make_sim $build || true"
  done
  while read -r name program build; do
    echo "row-$name: traces $( ((build_sim)) && echo "sim-$build") ; +@run_row $name $build"
  done <<<"$rows"
} >"$out/top.mk"
run_make "$jobs" "$out/top.mk"
for name in $(awk '{ print $1 }' <<<"$rows"); do
  cat "$out/$name.result" 2>/dev/null || echo "FAIL $name (no result)"
done | sort >"$out/results.txt"
cat "$out"/times-* >"$out/times.txt" 2>/dev/null

# A row tagged +known_issue fails for a reason in the known-issues list; it is reported as KNOWN and
# does not fail the run, and a pass is reported so that the tag can be removed
known=$(awk '!/^#/ && NF >= 4 { for (i = 5; i <= NF; i++) if ($i == "+known_issue") print $1 }' "$list")
for name in $known; do
  sed -i -e "s/^FAIL $name\$/KNOWN $name (failing, see the known issues)/" \
    -e "s/^PASS $name\$/PASS $name (tagged +known_issue, which can now be removed)/" "$out/results.txt"
done

# A row whose +known_miss knob names limits that it missed passed every other check; it is reported
# as KNOWN with the limits, and a row that missed none of them is reported so that the knob can go
for name in $(awk '!/^#/ && NF >= 4 { for (i = 5; i <= NF; i++) if ($i ~ /^\+known_miss=/) print $1 }' "$list"); do
  grep -q "^PASS $name\$" "$out/results.txt" || continue
  missed=$(sed -n 's/^SQ-TB: KNOWN limits missed: //p' "$out/$name.log" | head -1)
  if [ -n "$missed" ]; then
    sed -i "s/^PASS $name\$/KNOWN $name (limits missed: $missed, see the known issues)/" "$out/results.txt"
  else
    sed -i "s/^PASS $name\$/PASS $name (no limit of its +known_miss missed, the knob can go)/" \
      "$out/results.txt"
  fi
done

cat "$out/results.txt"
grep -h '^MEASURE' "$out"/*.log 2>/dev/null | sort -u >"$out/measures.txt"
passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
known_failing=$(grep -c '^KNOWN' "$out/results.txt")
echo "top: $passed passed, $failed failed, $known_failing known to fail"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
