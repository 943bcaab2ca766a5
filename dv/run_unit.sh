#!/usr/bin/env bash
# Builds and runs the unit tests of dv/unit/tests.list under Verilator, in parallel.
# Usage: run_unit.sh BUILD_DIR [NAME...]. A test passes when it builds and its run exits 0.
# COVERAGE=1 instruments the design and leaves coverage.dat in each test's folder. A row whose last
# column is known_issue fails for a reason in the known-issues list: its failure is reported as
# KNOWN and does not fail the run, and its pass says that the tag can go. JOBS job slots (nproc by
# default, or those of a calling make -j) are shared by the tests and the files of their C++
# builds. BUILD_DIR/times.txt holds each test's build and run time in seconds.
set -uo pipefail
build=$1
shift
list=dv/unit/tests.list
jobs=${JOBS:-$(nproc)}
mkdir -p "$build"
. "$(dirname "$0")/pool.sh"

# Verilation, then the C++ build as a make of its own, which takes its jobs from the pool's slots
build_one() {
  local dir=$1 flag=$2 flist=$3 top=$4
  shift 4
  {
    verilator --cc --exe --main --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
      "${cov_build[@]}" "$flag" "$flist" --top-module "$top" "$@" -Mdir "$dir/obj" -o sim &&
      make --no-print-directory -C "$dir/obj" -f "V$top.mk" OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
  } >"$dir/build.log" 2>&1
}
export -f build_one

run_one() {
  local name=$1 flag=$2 flist=$3 top=$4 params=$5 args=$6 known=$7 build=$8
  local dir=$build/$name
  local fail=FAIL start=$SECONDS built
  [ "$known" = known_issue ] && fail=KNOWN
  local gparams=()
  [ "$params" != "-" ] && IFS=, read -r -a gparams <<<"$params"
  local plus=()
  [ "$args" != "-" ] && IFS=, read -r -a plus <<<"$args"
  local cov_build=() cov_run=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    cov_build=(--coverage-line dv/cov/scope.vlt)
    cov_run=(+verilator+coverage+file+"$dir/coverage.dat")
  fi
  mkdir -p "$dir"
  rm -f "$dir/coverage.dat" "$dir/times"
  # A C++ build can trip over its own precompiled header under load; one clean retry covers it
  if ! build_one "$dir" "$flag" "$flist" "$top" "${gparams[@]}" &&
     ! { rm -rf "$dir/obj"; build_one "$dir" "$flag" "$flist" "$top" "${gparams[@]}"; }; then
    echo "$name $((SECONDS - start)) -" >"$dir/times"
    echo "$fail $name (build, see $dir/build.log)"
    return 1
  fi
  built=$((SECONDS - start))
  if ! timeout 600 "$dir/obj/sim" +verilator+rand+reset+2 "${cov_run[@]}" "${plus[@]}" >"$dir/run.log" 2>&1; then
    echo "$name $built $((SECONDS - start - built))" >"$dir/times"
    echo "$fail $name (run, see $dir/run.log)"
    [ "$fail" = KNOWN ]
    return
  fi
  echo "$name $built $((SECONDS - start - built))" >"$dir/times"
  if [ "$fail" = KNOWN ]; then
    echo "PASS $name (tagged known_issue, which can now be removed)"
  else
    echo "PASS $name"
  fi
}
export -f run_one

# Bytes of source behind a file list, the order in which the tests start
weigh() {
  local flag=$1 file=$2 base=. word arg total=0
  [ "$flag" = -F ] && base=$(dirname "$file")
  while read -r word arg; do
    case $word in
      -F) total=$((total + $(weigh -F "$base/$arg"))) ;;
      -f) total=$((total + $(weigh -f "$arg"))) ;;
      '' | [#+-]* | //*) ;;
      *) total=$((total + $(stat -c %s "$base/$word" 2>/dev/null || echo 0))) ;;
    esac
  done <"$file"
  echo "$total"
}

# Largest first, so that the longest builds do not finish last
grep -vE '^\s*(#|$)' "$list" | while read -r name flag flist top params args known; do
  if [ $# -gt 0 ] && [[ ! " $* " == *" $name "* ]]; then continue; fi
  echo "$(weigh "$flag" "$flist") $name $flag $flist $top $params $args ${known:--}"
done | sort -s -k1,1nr >"$build/rows.txt"
while read -r _ name flag flist top params args known; do
  printf 'run_one %q %q %q %q %q %q %q %q\n' "$name" "$flag" "$flist" "$top" "$params" "$args" "$known" "$build"
done <"$build/rows.txt" | run_pool "$jobs" "$build/pool" | tee "$build/results.txt"

# A test that left no result line fails
: >"$build/times.txt"
while read -r _ name _; do
  grep -q "^[A-Z]* $name\( \|$\)" "$build/results.txt" || echo "FAIL $name (no result)" | tee -a "$build/results.txt"
  cat "$build/$name/times" >>"$build/times.txt" 2>/dev/null
done <"$build/rows.txt"
passed=$(grep -c '^PASS' "$build/results.txt")
failed=$(grep -c '^FAIL' "$build/results.txt")
known=$(grep -c '^KNOWN' "$build/results.txt")
echo "unit: $passed passed, $failed failed, $known known to fail"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
