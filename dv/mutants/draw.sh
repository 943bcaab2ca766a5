#!/usr/bin/env bash
# Draw lines of the unit RTL for one-line faults and add them to the mutant table.
# Usage: draw.sh UNIT_FILES... N SEED
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=${MUTANT_TABLE:-$here/table.tsv}
test_map=${MUTANT_TEST_MAP:-$here/tests.map}

if [ $# -lt 3 ]; then
  echo "usage: draw.sh UNIT_FILES... N SEED" >&2
  exit 2
fi
count=${*: -2:1}
seed=${*: -1}
files=("${@:1:$#-2}")

# Fixed byte stream per label, so that a seed always draws the same lines
random_source() {
  python3 -c 'import random, sys; sys.stdout.buffer.write(random.Random(sys.argv[1]).randbytes(1 << 20))' \
    "$1" 2> /dev/null
}

work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Unit files only, named from the repository root
units=()
for file in "${files[@]}"; do
  relative=$(realpath --relative-to="$root" "$file")
  case $(basename "$relative") in
    sq_pkg.sv | sq_ifu_large.sv | sq_ifu_small.sv | sq_sram_*.sv)
      echo "draw.sh: $relative is not a unit file, skipped" >&2
      continue
      ;;
  esac
  units+=("$relative")
done
if [ ${#units[@]} -eq 0 ]; then
  echo "draw.sh: no unit files" >&2
  exit 2
fi
(cd "$root" && python3 "$here/mutate.py" candidates "${units[@]}") > "$work/candidates.tsv"

# A line already in the table is not drawn again
awk -F'\t' '!/^#/ && $1 != "id" { print $2 "\t" $3 "\t" $5 }' "$table" > "$work/taken.tsv"
awk -F'\t' 'FILENAME == ARGV[1] { taken[$0]; next } !(($1 "\t" $2 "\t" $5) in taken)' \
  "$work/taken.tsv" "$work/candidates.tsv" > "$work/fresh.tsv"

# Half the lines from control logic
control=$((count / 2))
datapath=$((count - control))
awk -F'\t' '$3 == "control"' "$work/fresh.tsv" |
  shuf -n "$control" --random-source=<(random_source "$seed-control") > "$work/drawn.tsv"
awk -F'\t' '$3 == "datapath"' "$work/fresh.tsv" |
  shuf -n "$datapath" --random-source=<(random_source "$seed-datapath") >> "$work/drawn.tsv"

last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
added=0
while IFS=$'\t' read -r file line kind operators text; do
  operator=$(tr ',' '\n' <<< "$operators" |
    shuf -n 1 --random-source=<(random_source "$seed-$file-$line"))
  new=$(python3 "$here/mutate.py" rewrite "$operator" "$text")
  test_name=$(awk -v name="$(basename "$file")" '!/^#/ && NF >= 2 && ($1 == name || $1 == "*") { print $2; exit }' "$test_map")
  last=$((last + 1))
  added=$((added + 1))
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' \
    "$last" "$file" "$line" "$operator" "$text" "$new" "${test_name:-sort}" "$kind" >> "$table"
done < "$work/drawn.tsv"

drawn_control=$(awk -F'\t' '$3 == "control"' "$work/drawn.tsv" | wc -l)
echo "draw.sh: added $added rows to $(realpath --relative-to="$root" "$table"), $drawn_control of them in control logic"
if [ "$added" -lt "$count" ]; then
  echo "draw.sh: only $added mutable lines were left to draw" >&2
fi
