#!/usr/bin/env bash
# Builds and runs the benches of dv/formal/benches.list under Verilator, where the concurrent
# forms of the proof properties are checked. Usage: run_sim.sh OUT_DIR [SEED].
set -uo pipefail
. "$(dirname "$0")/../pool.sh"
out=$1
seed=${2:-1}
list=dv/formal/benches.list
mkdir -p "$out"

run_one() {
  local name=$1 top=$2 params=$3 flist=$4 out=$5 seed=$6
  local dir=$out/$name
  local gparams=()
  [ "$params" != "-" ] && gparams=("$params")
  mkdir -p "$dir"
  if ! verilator --binary --assert --timing -Wno-fatal -F "dv/formal/$flist" --top-module "$top" \
      "${gparams[@]}" -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
      -Mdir "$dir/obj" -o sim \
      >"$dir/build.log" 2>&1; then
    echo "FAIL $name (build, see $dir/build.log)"
    return 1
  fi
  if ! timeout 300 "$dir/obj/sim" "+seed=$seed" >"$dir/run.log" 2>&1 ||
      ! grep -q "^FORMAL-TB .* PASS" "$dir/run.log"; then
    echo "FAIL $name (run, see $dir/run.log)"
    return 1
  fi
  echo "PASS $name"
}
export -f run_one

grep -vE '^\s*(#|$)' "$list" | while read -r name top params flist; do
  printf 'run_one %q %q %q %q %q %q\n' "$name" "$top" "$params" "$flist" "$out" "$seed"
done | run_pool "${JOBS:-2}" "$out/pool" | tee "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -c '^FAIL' "$out/results.txt")
echo "formal benches: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
