#!/usr/bin/env bash
set -euo pipefail

if (( $# != 1 )); then
  echo "usage: prove.sh ID" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
id=$1
work=${PROVE_DIR:-$root/build/mutants/prove}/$id

IFS=$'\t' read -r _ _ _ file line operator old new target resolution \
  < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[[ -n ${file:-} ]] || { echo "prove: no row $id" >&2; exit 1; }

rm -rf "$work"
mkdir -p "$work"
cd "$root"

# GOLD AND GATE SOURCES
# Both sides read the unit test's own RTL file list, the gate with the one line changed.
# A row whose test runs at the top level reads the small build's list.
unit=${target#test-}
list=dv/unit/$unit/files.f
# Bench folders name multi-word units with underscores (test-ff-table runs dv/unit/ff_table)
[[ -f $list ]] || list=dv/unit/${unit//-/_}/files.f
[[ $target == test-top-* ]] && list=rtl/ub_llrf_small.f
[[ -f $list ]] || { echo "prove: no file list $list" >&2; exit 1; }
sources=()
while read -r entry; do
  path=$(realpath -m --relative-to="$root" "$(dirname "$list")/$entry")
  [[ $path == rtl/* ]] && sources+=("$path")
done < <(grep -E '^[^+#/].*\.sv$' "$list")

at=$(OLD=$old awk '$0 == ENVIRON["OLD"] { print FNR; exit }' "$file")
[[ -n $at ]] || { echo "prove: line of $id is gone from $file" >&2; exit 1; }
NEW=$new AT=$at awk '{ print (FNR == ENVIRON["AT"] + 0) ? ENVIRON["NEW"] : $0 }' "$file" > "$work/gate.sv"

module=$(sed -n 's/^module[[:space:]]\+\([A-Za-z0-9_]\+\).*/\1/p' "$file" | head -n 1)
gold_sources="${sources[*]/#/$root/}"
gate_sources=${gold_sources/$root\/$file/$work/gate.sv}

# EQUIVALENCE JOB
# Registers are matched by name, so a one-line change leaves every partition
# combinational and a SAT proof of depth 1 decides it.
cat > "$work/$id.eqy" <<EOF
[gold]
read_slang -D UB_NO_ASSERT -I $root/rtl/include $gold_sources --top $module
prep -top $module

[gate]
read_slang -D UB_NO_ASSERT -I $root/rtl/include $gate_sources --top $module
prep -top $module

[strategy sat]
use sat
depth 1
EOF

# A large unit splits into thousands of partitions, so they are proved in parallel.
cd "$work"
if eqy -j "${PROVE_JOBS:-$(nproc)}" -f "$id.eqy" > eqy.log 2>&1; then
  echo "prove $id: $module is unchanged by the mutant"
else
  tail -n 20 eqy.log
  echo "prove $id: no equivalence proof for $module" >&2
  exit 1
fi
