# Job slots of the test scripts, sourced by them

# run_make SLOTS MAKEFILE runs a make with SLOTS job slots, or with the slots of a calling make -j
# when one passes on its job server. Makes started by its jobs take their jobs from the same slots.
run_make() {
  local slots=$1 makefile=$2
  if [[ " ${MAKEFLAGS:-} " == *" --jobserver-auth="* ]]; then
    make --no-print-directory -f "$makefile"
  else
    make --no-print-directory -j "$slots" -f "$makefile"
  fi
}

# run_pool SLOTS DIR runs each line of standard input as a bash command through run_make, in the
# given order. Exported functions reach the commands, and a failing command does not stop the
# others.
run_pool() {
  local slots=$1 dir=$2 line count=0 jobs=()
  mkdir -p "$dir"
  rm -f "$dir"/job-*.sh
  while IFS= read -r line; do
    count=$((count + 1))
    printf '%s\n' "$line" >"$dir/job-$count.sh"
    jobs+=("job-$count")
  done
  [ "$count" -gt 0 ] || return 0
  {
    echo "SHELL := /bin/bash"
    echo "all: ${jobs[*]}"
    for job in "${jobs[@]}"; do
      printf '%s:\n\t+@bash %s/%s.sh || true\n' "$job" "$dir" "$job"
    done
  } >"$dir/pool.mk"
  run_make "$slots" "$dir/pool.mk"
}
