#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
operators=$here/operators.tsv

if (( $# < 5 )); then
  echo "usage: draw.sh UNIT TARGET CONTROL_COUNT DATAPATH_COUNT RTL_FILE..." >&2
  echo "  with DRAW_SINCE=REVISION, only lines added or changed since that revision are drawn" >&2
  exit 2
fi

unit=$1
target=$2
control_count=$3
datapath_count=$4
shift 4

# A fixed key gives the same byte stream, and so the same draw, on every machine.
stream() {
  openssl enc -aes-256-ctr -md sha256 -nosalt -pass pass:"umbriel-mutants:$1" < /dev/zero 2> /dev/null
}

if [[ ! -f $table ]]; then
  {
    echo "# Deliberate one-line faults for testing the testbenches. Each is planted only in a copy of rtl/ under build/mutants, never in the product."
    printf 'id\tunit\tclass\tfile\tline\toperator\told\tnew\ttarget\tresolution\n'
  } > "$table"
fi

cd "$root"

# CANDIDATES
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$@"; do
  [[ -f $file ]] || { echo "draw: no file $file" >&2; exit 1; }
  awk -v mode=scan -f "$here/lines.awk" "$operators" "$file" | sed "s|^|$file\t|"
done > "$candidates"

# CHANGED LINES
# A later feature draws only over its own new and changed lines.
if [[ -n ${DRAW_SINCE:-} ]]; then
  git rev-parse --verify --quiet "$DRAW_SINCE^{commit}" > /dev/null \
    || { echo "draw: no revision $DRAW_SINCE" >&2; exit 1; }
  changed=$(mktemp)
  trap 'rm -f "$candidates" "$changed"' EXIT
  for file in "$@"; do
    if git cat-file -e "$DRAW_SINCE:$file" 2> /dev/null; then
      git diff --no-color --no-ext-diff -U0 "$DRAW_SINCE" -- "$file" | awk -v f="$file" '
        /^@@/ {
          split($3, span, ",")
          start = substr(span[1], 2) + 0
          count = (2 in span) ? span[2] + 0 : 1
          for (n = start; n < start + count; n++) print f "\t" n
        }'
    else
      awk -v f="$file" '{ print f "\t" NR }' "$file"
    fi
  done > "$changed"
  awk -F'\t' 'NR == FNR { keep[$1 "\t" $2] = 1; next } ($1 "\t" $2) in keep' \
    "$changed" "$candidates" > "$candidates.kept"
  mv "$candidates.kept" "$candidates"
fi

# DRAW
# Rows go to the table only once the whole draw has succeeded.
drawn=$(mktemp)
trap 'rm -f "$candidates" "${changed:-}" "$drawn"' EXIT
last=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
taken_control=0
taken_datapath=0

while IFS=$'\t' read -r file line class operators_here; do
  if [[ $class == control ]]; then
    (( taken_control < control_count )) || continue
  else
    (( taken_datapath < datapath_count )) || continue
  fi
  # a line already drawn may since have moved
  text=$(sed -n "${line}p" "$file")
  if TEXT=$text awk -F'\t' -v f="$file" -v l="$line" '
    $4 == f && ($5 == l || $7 == ENVIRON["TEXT"]) { found = 1 }
    END { exit !found }' "$table"; then
    continue
  fi

  operator=$(tr ',' '\n' <<< "$operators_here" | shuf -n 1 --random-source=<(stream "$file:$line"))
  old=$text
  new=$(LINE_TEXT=$old OPERATOR=$operator awk -v mode=apply -f "$here/lines.awk" "$operators" /dev/null)

  last=$((last + 1))
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' \
    "$last" "$unit" "$class" "$file" "$line" "$operator" "$old" "$new" "$target" >> "$drawn"

  if [[ $class == control ]]; then
    taken_control=$((taken_control + 1))
  else
    taken_datapath=$((taken_datapath + 1))
  fi
done < <(shuf --random-source=<(stream "$unit") "$candidates")

if (( taken_control < control_count || taken_datapath < datapath_count )); then
  echo "draw: $unit has only $taken_control control and $taken_datapath datapath lines left" >&2
  exit 1
fi
cat "$drawn" >> "$table"
awk -F'\t' '{ print $1 " " $4 ":" $5 " " $6 }' "$drawn"
