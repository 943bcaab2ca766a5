#!/usr/bin/env bash
# Runs the top-level test list: builds both testbenches and every trace first, then the rows in
# parallel. Usage: run_top.sh OUT_DIR [NAME...]. Closes with 'N passed, N failed'.
# RUN_TARGET gives the make words that run one row (default: the Verilator testbench), and
# BUILD_SIM=0 skips the Verilator build for a simulator that compiles as it runs. DV_OUT, when
# set, holds the programs and traces that OUT_DIR would otherwise hold. ROW_TAG, when set, keeps
# only the rows that carry that word among their knobs. COVERAGE=1 runs instrumented testbenches
# that leave coverage.dat in every run folder.
set -uo pipefail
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

# Shared products first, one at a time
for build in $( ((build_sim)) && awk '{ print $3 }' <<<"$rows" | sort -u); do
  # A parallel C++ build can trip over its own precompiled header; one clean retry covers it
  make --no-print-directory -f dv/dv.mk dv-sim BUILD="$build" DV_OUT="$dvout" \
    >"$out/sim-$build.log" 2>&1 ||
    { rm -rf "$dvout/sim-$build$sim_suffix"; make --no-print-directory -f dv/dv.mk dv-sim BUILD="$build" DV_OUT="$dvout" \
      >"$out/sim-$build.log" 2>&1; } ||
    { tail -30 "$out/sim-$build.log"; echo "top: testbench build failed"; exit 1; }
done
for program in $(awk '{ print $2 }' <<<"$rows" | sort -u); do
  make --no-print-directory -f dv/dv.mk "$dvout/progs/$program.trace" DV_OUT="$dvout" \
    >"$out/trace-$program.log" 2>&1 || { tail -30 "$out/trace-$program.log"; echo "top: trace of $program failed"; exit 1; }
done

awk '{ print $1 }' <<<"$rows" | xargs -P "$jobs" -I{} sh -c \
  "if timeout 900 make --no-print-directory -f dv/dv.mk $run_target TEST={} DV_OUT='$dvout' >'$out/{}.log' 2>&1; \
   then echo 'PASS {}'; else echo 'FAIL {}'; fi" | sort >"$out/results.txt"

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
