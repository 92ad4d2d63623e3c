#!/usr/bin/env bash
set -u -o pipefail

make_command=$1
log_file=$2
shift 2

if [ $# -eq 0 ]; then
  echo "no targets to run"
  echo "0 passed, 0 failed"
  exit 1
fi

mkdir -p "$(dirname "$log_file")"

# RUN
# One make call runs every target, so shared prerequisites are built once and
# the order between targets holds. Under -k a failure stops only the targets
# that depend on it. Make's messages are read in English.
export LC_ALL=C
$make_command --no-print-directory -k --output-sync=target "$@" 2>&1 | tee "$log_file"
make_status=$?

# RESULTS
# A target failed if make names it in a failed recipe, as a target without a
# rule, or as not remade because a prerequisite failed.
declare -A failed_targets=()
while IFS= read -r target; do
  failed_targets[$target]=1
done < <(sed -n \
  -e "s/^make.*: \*\*\* \[[^]]*: \([^] ]*\)\] .*$/\1/p" \
  -e "s/^make.*: \*\*\* No rule to make target '\([^']*\)'.*$/\1/p" \
  -e "s/^make.*: Target '\([^']*\)' not remade because of errors\.$/\1/p" \
  "$log_file")

passed=0
failed=0
for target in "$@"; do
  if [ -n "${failed_targets[$target]:-}" ]; then
    failed=$((failed + 1))
    echo "FAIL $target"
  else
    passed=$((passed + 1))
    echo "PASS $target"
  fi
done

# A make that failed without naming any target cannot vouch for the rest.
if [ $make_status -ne 0 ] && [ $failed -eq 0 ]; then
  echo "make exited $make_status without naming a failed target"
  passed=0
  failed=$#
fi

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
