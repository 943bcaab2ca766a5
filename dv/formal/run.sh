#!/usr/bin/env bash
# Runs the proofs of dv/formal/proofs.list and prints every property's result and depth.
# Usage: run.sh OUT_DIR [NAME...]. Without names it runs the rows marked for make formal. It fails
# unless every property of every proof run has passed. JOBS proofs (two by default, or the job
# slots of a calling make -j) run side by side.
set -uo pipefail
. "$(dirname "$0")/../pool.sh"
out=$1
shift
list=dv/formal/proofs.list
jobs=${JOBS:-2}
mkdir -p "$out"
out=$(cd "$out" && pwd)
start=$(date +%s)

# The proof front end has no $onehot0, so the design is read from copies that spell it out
rm -rf "$out/src"
mkdir -p "$out/src/rtl"
for file in rtl/*.sv; do
  sed -E 's/\$onehot0\(([^()]*)\)/($countones(\1) <= 1)/g' "$file" \
    >"$out/src/rtl/$(basename "$file")"
done
cp dv/formal/*.sv dv/formal/*.sby dv/formal/report.py "$out/src/"

run_one() {
  local name=$1 sby=$2 task=$3 harness=$4 out=$5
  rm -rf "${out:?}/$name"
  (cd "$out/src" && timeout 600 sby -f -d "$out/$name" "$sby" "$task") >"$out/$name.log" 2>&1
  python3 "$out/src/report.py" "$name" "$out/src/$harness" "$out/$name" >"$out/$name.result"
}
export -f run_one

grep -vE '^\s*(#|$)' "$list" | while read -r name sby task harness default; do
  if [ $# -gt 0 ]; then
    [[ " $* " == *" $name "* ]] || continue
  elif [ "$default" != "yes" ]; then
    continue
  fi
  echo "$name $sby $task $harness"
done >"$out/jobs.txt"

while read -r name sby task harness; do
  printf 'run_one %q %q %q %q %q\n' "$name" "$sby" "$task" "$harness" "$out"
done <"$out/jobs.txt" | run_pool "$jobs" "$out/pool"

: >"$out/results.txt"
while read -r name _; do
  if [ -s "$out/$name.result" ]; then
    cat "$out/$name.result" >>"$out/results.txt"
  else
    echo "FAIL      $name (no result, see $out/$name.log)" >>"$out/results.txt"
  fi
done <"$out/jobs.txt"
cat "$out/results.txt"

passed=$(grep -c '^PASS' "$out/results.txt")
failed=$(grep -vc '^PASS' "$out/results.txt")
echo "formal run time: $(($(date +%s) - start)) s"
echo "formal: $passed passed, $failed failed"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
