#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv

[[ -f $table ]] || { echo "mutants: no table $table" >&2; exit 1; }
cd "$root"

# Every row must find its old text at its own line. A row whose text stands
# elsewhere is listed with the lines that hold it, so it can be pointed again.
rows=0
stale=0
while IFS=$'\t' read -r id _ _ file line _ old new _ _; do
  [[ $id =~ ^M[0-9]+$ ]] || continue
  rows=$((rows + 1))
  if [[ ! -f $file ]]; then
    echo "$id: no file $file"
    stale=$((stale + 1))
    continue
  fi
  if [[ $old == "$new" ]]; then
    echo "$id: old and new text are the same"
    stale=$((stale + 1))
    continue
  fi
  [[ $(sed -n "${line}p" "$file") == "$old" ]] && continue
  hits=$(OLD=$old awk '$0 == ENVIRON["OLD"] { printf "%s%d", (n++ ? " " : ""), FNR }' "$file")
  echo "$id: $file:$line does not hold its text (found at: ${hits:-none})"
  stale=$((stale + 1))
done < "$table"

echo "mutants: $rows rows, $stale not at their lines"
(( rows > 0 && stale == 0 ))
