#!/usr/bin/env bash
set -euo pipefail

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-2}
limit=${MUTANT_TIMEOUT:-900}
make_command=${MAKE:-make}

[[ -f $table ]] || { echo "mutants: no table $table" >&2; exit 1; }

# Make runs a recipe that names $(MAKE) even under -n, -q or -t, and every
# mutant would then pass without a build, so such a run is refused.
make_flags=${MAKEFLAGS:-}
make_flags=${make_flags%% *}
if [[ $make_flags != *[-=]* && $make_flags == *[nqt]* ]]; then
  echo "mutants: refused under a dry run of make (MAKEFLAGS '$MAKEFLAGS')" >&2
  exit 1
fi

# ROWS
rows=$out/rows.tsv
mkdir -p "$out"
awk -F'\t' -v pick="$*" '
  BEGIN { n = split(pick, wanted, " "); for (i = 1; i <= n; i++) want[wanted[i]] = 1 }
  $1 ~ /^M[0-9]+$/ && (n == 0 || ($1 in want) || ($2 in want))
' "$table" > "$rows"
[[ -s $rows ]] || { echo "mutants: no rows selected" >&2; exit 1; }

# SOURCE SNAPSHOT
# Every run starts from one copy of the work tree, so edits made meanwhile do not leak in.
snapshot=$out/snapshot
rm -rf "$snapshot"
mkdir -p "$snapshot"
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$snapshot" -xf -

copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  tar -C "$snapshot" --exclude=./build -cf - . | tar -C "$1" -xf -
  (( PIPESTATUS[0] == 0 && PIPESTATUS[1] == 0 ))
}

# Elaborate the one module of a file on its own with slang, which is enough to
# tell a mutant that does not build from one that the test kills. A package
# holds no module and is read with the other packages.
elaborates() {
  local tree=$1 file=$2 module
  module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$tree/$file" | head -n 1)
  if [[ -z $module ]]; then
    (cd "$tree" && slang -q -I rtl/include rtl/*_pkg.sv)
    return
  fi
  (cd "$tree" && slang -q --ignore-unknown-modules -I rtl/include rtl/*_pkg.sv "$file" --top "$module")
}

run_target() {
  local tree=$1 target=$2 log=$3
  timeout --kill-after=30 "$limit" "$make_command" -C "$tree" --no-print-directory "$target" > "$log" 2>&1
}

# BASELINES
# A mutant counts as killed only against a target that passes on the unchanged tree.
baseline() {
  local target=$1 tree=$out/baseline/$1 status=passed
  if ! copy_tree "$tree" || ! run_target "$tree" "$target" "$out/baseline/$target.log"; then
    status=failed
  fi
  echo "$status" > "$out/baseline/$target.result"
  rm -rf "$tree"
  echo "baseline $target $status"
}
export -f baseline copy_tree run_target
export out snapshot limit make_command

rm -rf "$out/baseline"
mkdir -p "$out/baseline"
cut -f 9 "$rows" | sort -u | xargs -P "$jobs" -I {} bash -c 'baseline "$1"' _ {}

# ONE MUTANT
mutant() {
  local id unit class file line operator old new target resolution
  IFS=$'\t' read -r id unit class file line operator old new target resolution \
    < <(awk -F'\t' -v id="$1" '$1 == id' "$out/rows.tsv")
  local tree=$out/$id result detail=""
  rm -f "$out/$id".*
  if ! copy_tree "$tree"; then
    printf '%s\tno-check\tcopy of the tree failed\n' "$id" > "$out/$id.result"
    return
  fi

  if [[ $(cat "$out/baseline/$target.result") != passed ]]; then
    printf '%s\tbaseline-failed\t%s\n' "$id" "$target" > "$out/$id.result"
    return
  fi

  if ! elaborates "$tree" "$file" > "$out/$id.build.log" 2>&1; then
    printf '%s\tno-check\t%s does not elaborate on its own\n' "$id" "$file" > "$out/$id.result"
    return
  fi

  # Apply at the recorded line, or where the same text now stands once among
  # the lines that the draw could pick.
  local hits at=0
  hits=$(OLD=$old awk '$0 == ENVIRON["OLD"] { print FNR }' "$tree/$file")
  if grep -qx "$line" <<< "$hits"; then
    at=$line
  elif [[ -n $hits ]]; then
    hits=$(awk -v mode=scan -f "$snapshot/dv/mutants/lines.awk" "$snapshot/dv/mutants/operators.tsv" \
      "$tree/$file" | cut -f 1 | grep -Fx -f - <(echo "$hits") || true)
    (( $(grep -c . <<< "$hits") != 1 )) || at=$hits
  fi
  if [[ $at == 0 ]]; then
    printf '%s\tline-gone\t%s:%s\n' "$id" "$file" "$line" > "$out/$id.result"
    return
  fi
  [[ $at == "$line" ]] || detail="moved to line $at"
  NEW=$new AT=$at awk '{ print (FNR == ENVIRON["AT"] + 0) ? ENVIRON["NEW"] : $0 }' \
    "$tree/$file" > "$tree/$file.mutant"
  mv "$tree/$file.mutant" "$tree/$file"

  if ! elaborates "$tree" "$file" > "$out/$id.build.log" 2>&1; then
    result=build-error
  elif run_target "$tree" "$target" "$out/$id.log"; then
    result=survived
    case $resolution in
      waived:*) result=waived ;;
      equivalent*)
        if PROVE_DIR=$out/prove bash "$snapshot/dv/mutants/prove.sh" "$id" > "$out/$id.prove.log" 2>&1; then
          result=equivalent
        fi
        ;;
    esac
  else
    case $? in
      124 | 137) result=timeout ;;
      *) result=killed ;;
    esac
  fi
  printf '%s\t%s\t%s\n' "$id" "$result" "$detail" > "$out/$id.result"
  rm -rf "$tree"
}
export -f mutant elaborates

cut -f 1 "$rows" | xargs -P "$jobs" -I {} bash -c 'mutant "$1"' _ {}

# SUMMARY
results=$out/results.tsv
cut -f 1 "$rows" | while read -r id; do
  if [[ -f $out/$id.result ]]; then cat "$out/$id.result"; else printf '%s\tmissing\t\n' "$id"; fi
done > "$results"

awk -F'\t' '
  { count[$2]++; if ($2 != "killed") print "mutant " $1 ": " $2 ($3 == "" ? "" : " (" $3 ")") }
  END {
    printf "mutants: %d killed, %d equivalent, %d waived, %d survived, %d timed out, %d build errors, %d lines gone, %d other\n",
      count["killed"], count["equivalent"], count["waived"], count["survived"], count["timeout"], count["build-error"],
      count["line-gone"], NR - count["killed"] - count["equivalent"] - count["waived"] - count["survived"] - count["timeout"] - count["build-error"] - count["line-gone"]
  }
' "$results"

waived=$(awk -F'\t' '$1 ~ /^M[0-9]+$/ && $10 ~ /^waived:/' "$table" | wc -l)
if (( waived > 2 )); then
  echo "mutants: $waived rows are waived, at most 2 may be" >&2
  exit 1
fi
awk -F'\t' '$2 != "killed" && $2 != "equivalent" && $2 != "waived" { bad = 1 } END { exit bad }' "$results"
