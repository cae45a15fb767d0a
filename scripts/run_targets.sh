#!/usr/bin/env bash
# ============================================================================
# run_targets.sh : run make targets in parallel and count the results
# ============================================================================

# Shared simulation binaries are built first (make prebuild), so targets that
# use one binary never build it twice at once. Targets named in NK_BESIDE use
# no simulation binary and start together with the prebuild. Targets named in
# NK_LAST run after all others, because they read the results of the first
# group. A target listed in the known-issues file still runs, and its failure
# is reported apart from the count.

set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 result-dir target..." >&2
  echo "0 passed, 1 failed"
  exit 1
fi

result_dir=$1
shift
mkdir -p "$result_dir"

jobs=${NK_JOBS:-$(nproc)}
last=" ${NK_LAST:-mutants} "
beside=" ${NK_BESIDE:-} "
known_file=${NK_KNOWN:-dv/known_issues.tsv}
make_cmd=${MAKE:-make}

export NK_TEST_STATUS=$result_dir/status.tsv
: > "$NK_TEST_STATUS"

# ============================================================================
# Known issues
# ============================================================================

declare -A known=()
if [ -f "$known_file" ]; then
  while IFS=$'\t' read -r target reason; do
    case "$target" in ''|'#'*) continue ;; esac
    known[$target]=$reason
  done < "$known_file"
fi

# ============================================================================
# Runs
# ============================================================================

# Each result line holds the target, its verdict, wall seconds, CPU seconds
# (user and system of every process under it) and the peak resident memory of
# its largest process in MB.
timed() {
  local usage=$1
  shift
  if [ -x /usr/bin/time ]; then
    /usr/bin/time -q -f '%U %S %M' -o "$usage" "$@"
  else
    echo "0 0 0" > "$usage"
    "$@"
  fi
}

run_one() {
  local target=$1
  local log=$result_dir/$target.log
  local usage=$result_dir/$target.usage
  local start=$SECONDS
  local result=FAIL
  timed "$usage" $make_cmd --no-print-directory "$target" > "$log" 2>&1 && result=PASS
  local seconds=$((SECONDS - start))
  local user system memory
  read -r user system memory < <(tail -n 1 "$usage")
  local cpu
  cpu=$(awk -v user="$user" -v kernel="$system" 'BEGIN { printf "%d", user + kernel + 0.5 }')
  printf '%s\t%s\t%d\t%d\t%d\n' "$target" "$result" "$seconds" "$cpu" $((memory / 1024)) \
    > "$result_dir/$target.result"
  if [ "$result" = PASS ]; then
    echo "=== $target: PASS ($seconds s, CPU $cpu s)"
  else
    echo "=== $target: FAIL ($seconds s, CPU $cpu s, log in $log)"
  fi
}

# $1 the most targets at once, then the targets
run_group() {
  local limit=$1
  shift
  local pids=()
  for target in "$@"; do
    run_one "$target" &
    pids+=($!)
    if [ ${#pids[@]} -ge "$limit" ]; then
      wait -n "${pids[@]}"
      local still=()
      for pid in "${pids[@]}"; do
        kill -0 "$pid" 2> /dev/null && still+=("$pid")
      done
      pids=("${still[@]}")
    fi
  done
  if [ ${#pids[@]} -ne 0 ]; then
    wait "${pids[@]}"
  fi
}

early=()
first=()
second=()
for target in "$@"; do
  rm -f "$result_dir/$target.result"
  if [[ "$last" == *" $target "* ]]; then
    second+=("$target")
  elif [[ "$beside" == *" $target "* ]]; then
    early+=("$target")
  else
    first+=("$target")
  fi
done

# Two at a time beside the prebuild
early_pid=
if [ ${#early[@]} -ne 0 ]; then
  run_group 2 "${early[@]}" &
  early_pid=$!
fi

# NK_PREBUILD=no leaves each target to build its own binaries, which is
# safe only with one target at a time
prebuild_cpu=0
if [ "${NK_PREBUILD:-yes}" = yes ]; then
  echo "=== prebuild"
  start=$SECONDS
  if ! timed "$result_dir/prebuild.usage" $make_cmd --no-print-directory -k -j"$jobs" prebuild \
    > "$result_dir/prebuild.log" 2>&1; then
    echo "=== prebuild: some binaries did not build, see $result_dir/prebuild.log"
  fi
  read -r user system memory < <(tail -n 1 "$result_dir/prebuild.usage")
  prebuild_cpu=$(awk -v user="$user" -v kernel="$system" 'BEGIN { printf "%d", user + kernel + 0.5 }')
  echo "=== prebuild: $((SECONDS - start)) s, CPU $prebuild_cpu s"
elif [ "$jobs" -ne 1 ]; then
  echo "NK_PREBUILD=no needs NK_JOBS=1" >&2
  echo "0 passed, 1 failed"
  exit 1
fi

if [ ${#first[@]} -ne 0 ]; then
  run_group "$jobs" "${first[@]}"
fi
if [ -n "$early_pid" ]; then
  wait "$early_pid"
fi
for target in "${early[@]}" "${first[@]}"; do
  if [ -f "$result_dir/$target.result" ]; then
    cat "$result_dir/$target.result" >> "$NK_TEST_STATUS"
  fi
done
if [ ${#second[@]} -ne 0 ]; then
  run_group "$jobs" "${second[@]}"
fi

# ============================================================================
# Summary
# ============================================================================

passed=0
failed=0
known_failed=0
cpu_total=$prebuild_cpu
echo
for target in "$@"; do
  result=FAIL
  cpu=0
  if [ -f "$result_dir/$target.result" ]; then
    IFS=$'\t' read -r _ result _ cpu _ < "$result_dir/$target.result"
  fi
  cpu_total=$((cpu_total + ${cpu:-0}))
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "${known[$target]+set}" ]; then
      echo "passed, although listed as a known issue: $target"
    fi
  elif [ -n "${known[$target]+set}" ]; then
    known_failed=$((known_failed + 1))
    echo "known issue: $target (${known[$target]})"
  else
    failed=$((failed + 1))
    echo "failed: $target (log in $result_dir/$target.log)"
  fi
done
echo "CPU time with the prebuild $((cpu_total / 60)) min, wall time $((SECONDS / 60)) min"
echo "$known_failed failed as listed known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
