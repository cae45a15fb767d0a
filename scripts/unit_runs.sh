#!/usr/bin/env bash
# ============================================================================
# unit_runs.sh : run a unit bench over test:seed pairs
# ============================================================================

set -u

# Bench, log folder, coverage data prefix (empty for none), test:seed runs
bench=$1
log_dir=$2
coverage=$3
shift 3

passed=0
failed=0
for run in "$@"; do
  name=${run%%:*}
  seed=${run##*:}
  log=$log_dir/$name.$seed.log
  flags=(+verilator+rand+reset+2 +verilator+seed+"$seed" +test="$name" +seed="$seed")
  if [ -n "$coverage" ]; then
    flags+=(+verilator+coverage+file+"$coverage-$name-$seed.dat")
  fi

  "$bench" "${flags[@]}" > "$log" 2>&1
  status=$?
  grep -E '^(FAIL|%Error)' "$log" | head -n 8

  # A run that stops early prints no count and adds one failure
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ -z "$line" ]; then
    echo "$name seed $seed: no result, exit status $status"
    failed=$((failed + 1))
    continue
  fi
  run_passed=${line%% passed*}
  run_failed=${line#*passed, }
  run_failed=${run_failed%% failed}
  if [ "$status" -ne 0 ] && [ "$run_failed" -eq 0 ]; then
    run_failed=1
  fi
  echo "$name seed $seed: $line"
  passed=$((passed + run_passed))
  failed=$((failed + run_failed))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
