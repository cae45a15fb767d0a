#!/usr/bin/env bash
# ============================================================================
# run_targets.sh : run make targets, continue on failure, count results
# ============================================================================

set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 result-dir target..." >&2
  echo "no targets to run" >&2
  exit 1
fi

result_dir=$1
shift
mkdir -p "$result_dir"

# Later targets (mutants) read which tests passed in this run
export NK_TEST_STATUS=$result_dir/status.tsv
: > "$NK_TEST_STATUS"

passed=0
failed=0
failures=()

for target in "$@"; do
  log="$result_dir/$target.log"
  echo "=== $target"
  if ${MAKE:-make} --no-print-directory "$target" 2>&1 | tee "$log"; then
    echo "=== $target: PASS"
    passed=$((passed + 1))
    printf '%s\tPASS\n' "$target" >> "$NK_TEST_STATUS"
  else
    echo "=== $target: FAIL (log in $log)"
    failed=$((failed + 1))
    printf '%s\tFAIL\n' "$target" >> "$NK_TEST_STATUS"
    failures+=("$target")
  fi
done

echo
for target in "${failures[@]}"; do
  echo "failed: $target"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
