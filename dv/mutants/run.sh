#!/usr/bin/env bash
# Apply rows of the mutant table to a copy of rtl/ and run the test that each row names.
# Usage: run.sh [ID...]   (every row when no ID is given)
# A test is a row of dv/tests/list, run through dv/dv.mk, or else a target of the top Makefile
# that takes RTL_DIR.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/table.tsv}
out=${MUTANT_OUT:-$root/build/mutants}
time_limit=${MUTANT_TIMEOUT:-1800}
test_list=$root/dv/tests/list
make_flags=(--no-print-directory -C "$root")
dv_flags=(-f dv/dv.mk "DV_OUT=$out/dv")

mkdir -p "$out"
results=$out/results.tsv
: > "$results"

rows=$(awk -F'\t' '!/^#/ && $1 != "id" && NF >= 8' "$table")
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ") > 0' <<< "$rows")
fi
if [ -z "$rows" ]; then
  echo "run.sh: no rows selected"
  exit 1
fi

in_test_list() {
  [ -f "$test_list" ] && awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' "$test_list"
}

# Build the testbench on one RTL folder; a failure here is never a kill
build_test() {
  local rtl=$1 test_name=$2 log=$3
  if in_test_list "$test_name"; then
    make "${make_flags[@]}" "${dv_flags[@]}" dv-sim "RTL_DIR=$rtl" "TEST=$test_name" > "$log" 2>&1
  else
    verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -F "$rtl/sq_ifu.f" \
      "$root"/dv/models/sram/*.sv --top-module sq_ifu_large > "$log" 2>&1
  fi
}

# Run one test; prints passed, failed or timeout
run_test() {
  local rtl=$1 test_name=$2 log=$3 status
  if in_test_list "$test_name"; then
    timeout "$time_limit" make "${make_flags[@]}" "${dv_flags[@]}" run "RTL_DIR=$rtl" \
      "TEST=$test_name" > "$log" 2>&1
  else
    timeout "$time_limit" make "${make_flags[@]}" "$test_name" "RTL_DIR=$rtl" > "$log" 2>&1
  fi
  status=$?
  if [ $status -eq 124 ]; then
    echo timeout
  elif [ $status -eq 0 ]; then
    echo passed
  else
    echo failed
  fi
}

# Every named test must pass on the unchanged RTL before a failure can count as a kill
baseline=$out/baseline
rm -rf "$baseline"
mkdir -p "$baseline"
cp -r "$root/rtl" "$baseline/rtl"
declare -A baseline_result
for test_name in $(cut -f7 <<< "$rows" | sort -u); do
  if build_test "$baseline/rtl" "$test_name" "$baseline/$test_name.build.log"; then
    baseline_result[$test_name]=$(run_test "$baseline/rtl" "$test_name" "$baseline/$test_name.log")
  else
    baseline_result[$test_name]="not built"
  fi
  echo "run.sh: baseline $test_name ${baseline_result[$test_name]}"
done

declare -A tally
while IFS=$'\t' read -r id file line operator old new test_name kind waiver; do
  started=$SECONDS
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r "$root/rtl" "$work/rtl"
  placed=$(python3 "$here/mutate.py" apply "$work/$file" "$line" "$old" "$new")

  if [ "$placed" = gone ]; then
    result="line gone"
  elif [ "${baseline_result[$test_name]}" != passed ]; then
    result="baseline failed"
  elif ! build_test "$work/rtl" "$test_name" "$work/build.log"; then
    result="not built"
  else
    case $(run_test "$work/rtl" "$test_name" "$work/run.log") in
      failed) result=killed ;;
      timeout) result="timed out" ;;
      *) result=$([ -n "$waiver" ] && echo waived || echo survived) ;;
    esac
  fi
  rm -rf "$out"/dv/sim-*

  tally[$result]=$((${tally[$result]:-0} + 1))
  printf '%s\t%s\t%s\t%s\t%s\t%ss\n' "$id" "$result" "$test_name" "$kind" "$placed" \
    $((SECONDS - started)) | tee -a "$results"
done <<< "$rows"

summary=""
for result in killed waived survived "timed out" "not built" "line gone" "baseline failed"; do
  summary="$summary, ${tally[$result]:-0} $result"
done
echo "mutants:${summary#,}"

# Killed and waived rows pass; survivors, time-outs and failing baselines need work
passed=$((${tally[killed]:-0} + ${tally[waived]:-0}))
failed=$((${tally[survived]:-0} + ${tally["timed out"]:-0} + ${tally["baseline failed"]:-0}))
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
