#!/usr/bin/env bash
# Run each mutant of the table on a copy of the tree against its test.
# A mutant is killed when its test fails at run time; a build error is no kill.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
work=build/mutants
mkdir -p "$work"
survivors=0
declare -A resolved
while IFS=$'\t' read -r id outcome reason; do
  [[ "$id" == \#* || -z "$id" ]] && continue
  resolved[$id]=$outcome
done < dv/mutants/resolved.tsv

while IFS=$'\t' read -r id file line kind old new target; do
  [[ "$id" == \#* ]] && continue
  copy="$work/$id"
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools Makefile "$copy"/
  # Edits above the drawn line move it, so the drawn text is looked for within 40 lines.
  if ! python3 - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
near = sorted(range(len(lines)), key=lambda k: abs(k + 1 - number))
hits = [k for k in near if abs(k + 1 - number) <= 40 and lines[k].strip() == old]
if not hits:
    sys.exit(1)
k = hits[0]
indent = lines[k][: len(lines[k]) - len(lines[k].lstrip())]
lines[k] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo "$id GONE  $file:$line no longer holds the drawn text"
    survivors=$((survivors + 1))
    continue
  fi
  log="$copy/run.log"
  make -C "$copy" --no-print-directory SEEDS=1 "$target" > "$log" 2>&1
  status=$?
  if [[ $status -eq 0 && -n "${resolved[$id]:-}" ]]; then
    echo "$id survived, ${resolved[$id]} (see dv/mutants/resolved.tsv)"
  elif [[ $status -eq 0 ]]; then
    echo "$id SURVIVED  $file:$line ($target)"
    survivors=$((survivors + 1))
  elif grep -qE "ERROR|FATAL|FAIL |Assertion|failed|watchdog" "$log" \
       && ! grep -qE "^%Error|error: |syntax error" "$log"; then
    echo "$id killed  $file:$line ($target)"
  else
    echo "$id NO BUILD  $file:$line, see $log"
    survivors=$((survivors + 1))
  fi
done < "$table"
echo "mutants not killed: $survivors"
[[ $survivors -eq 0 ]]
