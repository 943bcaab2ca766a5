#!/usr/bin/env bash
# Apply rows of the mutant table to copies of the work tree and run the test that each row names.
# Usage: run.sh [--ci] [ID...]   (every row when no ID is given; --ci skips rows whose file is not
# in rtl/ yet). A test is a row of dv/unit/tests.list, run by dv/run_unit.sh, or else a row of
# dv/tests/list, run through dv/dv.mk. JOBS rows run side by side (nproc by default, or the job
# slots of a calling make -j), each on its own copy of the tree. Exits non-zero when a row survives
# without a waiver.
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
. "$root/dv/pool.sh"
table=${MUTANT_TABLE:-$here/table.tsv}
out=$(realpath -m "${MUTANT_OUT:-$root/build/mutants}")
jobs=${JOBS:-$(nproc)}
time_limit=${MUTANT_TIMEOUT:-500}
build_limit=${MUTANT_BUILD_TIMEOUT:-1800}
started=$SECONDS

ci=0
if [ "${1:-}" = --ci ]; then
  ci=1
  shift
fi

rows=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/' "$table")
if [ $# -gt 0 ]; then
  rows=$(awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ") > 0' <<< "$rows")
fi
if [ $ci -eq 1 ]; then
  rows=$(while IFS=$'\t' read -r id file rest; do
    [ -f "$root/$file" ] && printf '%s\t%s\t%s\n' "$id" "$file" "$rest"
  done <<< "$rows")
fi
if [ -z "$rows" ]; then
  echo "run.sh: no rows selected"
  exit 1
fi

# Pristine copy of the work tree, copied again for every baseline and every row
rm -rf "$out"
mkdir -p "$out/tree"
tar -C "$root" --exclude=./build --exclude=./.git --exclude=./obj_dir -cf - . | tar -C "$out/tree" -xf -
cut -f1-8 <<< "$rows" > "$out/rows.tsv"

is_unit_test() {
  awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' "$root/dv/unit/tests.list"
}

# Programs and their traces for top-level tests, made once before the parallel runs
for test_name in $(cut -f7 <<< "$rows" | sort -u); do
  is_unit_test "$test_name" && continue
  program=$(awk -v name="$test_name" '$1 == name { print $2 }' "$root/dv/tests/list")
  if [ -n "$program" ]; then
    make --no-print-directory -C "$out/tree" -f dv/dv.mk "DV_OUT=$out/dv" "$out/dv/progs/$program.trace" \
      > "$out/programs.log" 2>&1 || echo "run.sh: program $program not made, see $out/programs.log"
  fi
done

# The testbench build of a tree, then one top-level test on it; each prints passed, failed,
# timed out or not built. The build has a time limit of its own, because a Verilator build of the
# whole testbench can take longer than any run on a loaded machine.
top_make() {
  local tree=$1 test_name=$2
  shift 2
  make --no-print-directory -C "$tree" -f dv/dv.mk "TEST=$test_name" "DV_OUT=$tree/build/dv" \
    "VENV=$out/dv/venv" "PROGS=$out/dv/progs" "JOBS=2" "$@"
}

build_top() {
  local tree=$1 test_name=$2 dir=$3 status
  timeout "$build_limit" bash -c 'top_make "$@"' _ "$tree" "$test_name" dv-sim > "$dir/build.log" 2>&1
  status=$?
  [ $status -eq 0 ] && echo built || ([ $status -eq 124 ] && echo "timed out" || echo "not built")
}

run_top() {
  local tree=$1 test_name=$2 dir=$3 status
  timeout "$time_limit" bash -c 'top_make "$@"' _ "$tree" "$test_name" run > "$dir/run.log" 2>&1
  status=$?
  [ $status -eq 0 ] && echo passed || ([ $status -eq 124 ] && echo "timed out" || echo failed)
}

# The baselines of the top-level tests of one build (basetop:BUILD) share one tree and one
# testbench build, because the pristine tree builds the same testbench for each of them
run_top_baselines() {
  local build=$1 test_name dir built tree=$out/basetop-$1/tree
  mkdir -p "$out/basetop-$build"
  cp -a "$out/tree" "$tree"
  for test_name in $(awk -v build="$build" '$2 == build { print $1 }' "$out/top-tests"); do
    dir=$out/base-$test_name
    mkdir -p "$dir"
    built=${built:-$(build_top "$tree" "$test_name" "$out/basetop-$build")}
    if [ "$built" = built ]; then
      run_top "$tree" "$test_name" "$dir" > "$dir/result"
    else
      echo "$built" > "$dir/result"
    fi
    printf 'run.sh: %-16s %-10s %4ss\n' "base:$test_name" "$(cat "$dir/result")" $SECONDS
  done
  rm -rf "$tree"
}

# One job: the top-level baselines of a build, a unit test's baseline (base:TEST) or a row; leaves
# each result in DIR/result
run_job() {
  local job=$1 dir test_name file line old new placed status tree
  if [[ $job == basetop:* ]]; then
    run_top_baselines "${job#basetop:}"
    return
  elif [[ $job == base:* ]]; then
    test_name=${job#base:}
    dir=$out/base-$test_name
  else
    dir=$out/$job
    IFS=$'\t' read -r _ file line _ old new test_name _ < <(awk -F'\t' -v id="$job" '$1 == id' "$out/rows.tsv")
  fi
  tree=$dir/tree
  mkdir -p "$dir"
  cp -a "$out/tree" "$tree"

  if [[ $job != base:* ]]; then
    placed=$(python3 "$here/mutate.py" apply "$tree/$file" "$line" "$old" "$new")
    echo "$placed" > "$dir/placed"
    if [ "$placed" = gone ]; then
      echo "line gone" > "$dir/result"
      rm -rf "$tree"
      echo "run.sh: $job line gone"
      return
    fi
  fi

  # Time-outs are never kills; the limit sits below the unit runner's own
  local result
  if is_unit_test "$test_name"; then
    (cd "$tree" && timeout "$time_limit" dv/run_unit.sh "$tree/build/unit" "$test_name") > "$dir/test.log" 2>&1
    status=$?
    cp "$tree/build/unit/$test_name"/*.log "$dir/" 2> /dev/null
    if [ $status -eq 124 ]; then
      result="timed out"
    elif grep -q "^PASS $test_name" "$dir/test.log"; then
      result=passed
    elif grep -q "^FAIL $test_name (run" "$dir/test.log"; then
      result=failed
    else
      result="not built"
    fi
  else
    result=$(build_top "$tree" "$test_name" "$dir")
    [ "$result" = built ] && result=$(run_top "$tree" "$test_name" "$dir")
  fi
  echo "$result" > "$dir/result"
  rm -rf "$tree"
  printf 'run.sh: %-16s %-10s %4ss\n' "$job" "$result" $SECONDS
}
export -f run_job top_make build_top run_top run_top_baselines is_unit_test
export here out time_limit build_limit root

# Top-level tests of the rows with their builds
for test_name in $(cut -f7 <<< "$rows" | sort -u); do
  is_unit_test "$test_name" && continue
  awk -v name="$test_name" '$1 == name { print $1, ($3 == "" ? "large" : $3); exit }' "$root/dv/tests/list"
done > "$out/top-tests"

# Baselines and rows in one make, top-level tests first because they build longest. A row waits
# for its baseline, so that the compiler cache gives it every file that its fault leaves alone.
{
  echo "SHELL := /bin/bash"
  jobs_list=""
  for build in $(awk '{ print $2 }' "$out/top-tests" | sort -u); do
    echo "basetop-$build: ; +@run_job basetop:$build || true"
    jobs_list="$jobs_list basetop-$build"
  done
  while IFS=$'\t' read -r id _ _ _ _ _ test_name _; do
    is_unit_test "$test_name" && continue
    build=$(awk -v name="$test_name" '$1 == name { print $2 }' "$out/top-tests")
    echo "$id: ${build:+basetop-$build} ; +@run_job $id || true"
    jobs_list="$jobs_list $id"
  done <<< "$rows"
  for test_name in $(cut -f7 <<< "$rows" | sort -u); do
    is_unit_test "$test_name" || continue
    echo "base-$test_name: ; +@run_job base:$test_name || true"
    jobs_list="$jobs_list base-$test_name"
  done
  while IFS=$'\t' read -r id _ _ _ _ _ test_name _; do
    is_unit_test "$test_name" || continue
    echo "$id: base-$test_name ; +@run_job $id || true"
    jobs_list="$jobs_list $id"
  done <<< "$rows"
  echo ".PHONY: all$jobs_list"
  echo "all:$jobs_list"
  echo ".DEFAULT_GOAL := all"
} > "$out/jobs.mk"
run_make "$jobs" "$out/jobs.mk"

# A row is judged only against a baseline that passed
declare -A tally
printf '%-6s %-22s %-9s %-13s %s\n' id file class test result > "$out/results.txt"
while IFS=$'\t' read -r id file _ _ _ _ test_name kind waiver; do
  baseline=$(cat "$out/base-$test_name/result" 2> /dev/null || echo missing)
  result=$(cat "$out/$id/result" 2> /dev/null || echo missing)
  if [ "$result" = "line gone" ]; then
    :
  elif [ "$baseline" != passed ]; then
    result="baseline $baseline"
  elif [ "$result" = failed ]; then
    result=killed
  elif [ "$result" = passed ]; then
    result=$([ -n "$waiver" ] && echo waived || echo survived)
  fi
  tally[$result]=$((${tally[$result]:-0} + 1))
  printf '%-6s %-22s %-9s %-13s %s\n' "$id" "$(basename "$file")" "$kind" "$test_name" "$result" >> "$out/results.txt"
done < <(awk -F'\t' 'FILENAME == ARGV[1] { keep[$1]; next } $1 in keep' "$out/rows.tsv" "$table")
cat "$out/results.txt"

summary=""
for result in "${!tally[@]}"; do
  summary="$summary, ${tally[$result]} $result"
done
echo "mutants:${summary#,} in $((SECONDS - started)) s"
if [ -n "${tally["not built"]:-}${tally["line gone"]:-}" ]; then
  echo "run.sh: rows that do not build or whose line is gone leave the table"
fi

# Killed and waived rows pass; survivors, time-outs and rows without a passing baseline fail
passed=$((${tally[killed]:-0} + ${tally[waived]:-0}))
failed=$(grep -cE ' (survived|timed out|baseline .*|missing)$' "$out/results.txt")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
