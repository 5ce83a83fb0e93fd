#!/usr/bin/env bash
# Run each mutant of the table on a copy of the tree against its test.
# A mutant is killed when its test fails at run time; a build error is no kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=build/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"
declare -A resolved
while IFS=$'\t' read -r id outcome reason; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  resolved[$id]=$outcome
done < dv/mutants/resolved.tsv

# one row: copy, edit, run its test, and leave a one-line verdict in the copy
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 target=$6
  local copy="$work/$id" drawn_at status
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools model syn Makefile "$copy"/

  # Edits since the draw move the line, so it is followed from the file as it was when its row
  # was committed (dv/mutants/locate.py).
  drawn_at=$(git log --format=%H -S "$id"$'\t'"$file"$'\t'"$line"$'\t' --reverse -- "$table" | head -n 1)
  git show "$drawn_at:$file" > "$copy/drawn.sv" 2>/dev/null || : > "$copy/drawn.sv"
  if ! PYTHONPATH=dv/mutants python3 - "$copy/$file" "$line" "$old" "$new" "$copy/drawn.sv" <<'PY'
import sys
from locate import locate
path, number, old, new, drawn = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4], sys.argv[5]
lines = open(path).read().split("\n")
k = locate(open(drawn).read().split("\n"), lines, number, old)
if k is None:
    sys.exit(1)
indent = lines[k][: len(lines[k]) - len(lines[k].lstrip())]
lines[k] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "GONE $id GONE  $file:$line no longer holds the drawn text" > "$copy/verdict"
    return
  fi

  # one job a copy, as the rows run side by side
  make -C "$copy" --no-print-directory -j1 SEEDS=1 "$target" > "$copy/run.log" 2>&1
  status=$?
  if [[ $status -eq 0 && -n "${resolved[$id]:-}" ]]; then
    echo "ok $id survived, ${resolved[$id]} (see dv/mutants/resolved.tsv)"
  elif [[ $status -eq 0 ]]; then
    echo "SURVIVED $id SURVIVED  $file:$line ($target)"
  elif grep -qE "ERROR|FATAL|FAIL |Assertion|failed|watchdog" "$copy/run.log" \
       && ! grep -qE "^%Error|error: |syntax error" "$copy/run.log"; then
    echo "ok $id killed  $file:$line ($target)"
  else
    echo "NOBUILD $id NO BUILD  $file:$line, see $copy/run.log"
  fi > "$copy/verdict"
}

# Arguments, if any, name the rows to run.
rows=()
while IFS=$'\t' read -r id file line kind old new target; do
  [[ "$id" == \#* ]] && continue
  [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
  rows+=("$id")
  rm -f "$work/$id/verdict"
  while (( $(jobs -rp | wc -l) >= jobs )); do wait -n; done
  run_row "$id" "$file" "$line" "$old" "$new" "$target" < /dev/null &
done < "$table"
wait

# verdicts in table order; a row that left none counts against the run
survivors=0
for id in "${rows[@]}"; do
  if [[ ! -s "$work/$id/verdict" ]]; then
    echo "$id NO VERDICT, see $work/$id"
    survivors=$((survivors + 1))
    continue
  fi
  read -r kind text < "$work/$id/verdict"
  echo "$text"
  [[ "$kind" == ok ]] || survivors=$((survivors + 1))
done
echo "mutants not killed: $survivors"
[[ $survivors -eq 0 ]]
