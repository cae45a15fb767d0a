#!/usr/bin/env bash
# ============================================================================
# run_model.sh : model-check the sync startup protocol with rumur
# ============================================================================
set -euo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
model="$root/model/nk_sync_startup.m"
out="${BUILD_DIR:-$root/build}/model"
mkdir -p "$out"

for tool in rumur gcc; do
  command -v "$tool" >/dev/null || { echo "model: $tool not found" >&2; exit 1; }
done

# check MODEL_FILE NAME EXPECT: EXPECT is "pass" or the text of the failure
check() {
  local src="$1" name="$2" expect="$3" log
  rumur --deadlock-detection stuck --output "$out/$name.c" "$src" >"$out/$name.rumur.log" 2>&1
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  log="$out/$name.log"
  if ! timeout 300 "$out/$name" >"$log" 2>&1; then :; fi
  if [[ "$expect" == pass ]]; then
    if grep -q "No error found" "$log"; then
      echo "PASS $name ($(grep -m1 'states,' "$log" | sed 's/^[[:space:]]*//'))"
      return 0
    fi
  elif grep -q "$expect" "$log"; then
    echo "PASS $name fails as expected: $expect"
    return 0
  fi
  echo "FAIL $name (see $log)"
  return 1
}

# variant NAME SED_EXPR EXPECT: the model with one constant changed
variant() {
  sed "$2" "$model" >"$out/$1.m"
  if cmp -s "$model" "$out/$1.m"; then
    echo "FAIL $1: the edit did not apply"
    return 1
  fi
  check "$out/$1.m" "$1" "$3"
}

passed=0
failed=0
run() { if "$@"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi; }

# Specified protocol
run check "$model" nk_sync_startup pass

# Each threshold rule of the specification is needed
run variant cs_threshold_1 's/^  CS_THRESHOLD      : 2;/  CS_THRESHOLD      : 1;/' \
  "cluster started by the faulty master alone"
run variant int_threshold_1 's/^  INT_THRESHOLD     : 2;/  INT_THRESHOLD     : 1;/' \
  "integrated to the faulty master alone"
run variant cs_window_short 's/^  CS_WINDOW         : 3;/  CS_WINDOW         : 1;/' \
  "every correct node can reach synchronization\" violated"

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
