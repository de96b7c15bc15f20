#!/usr/bin/env bash
# Runs each proof harness in formal/ on the team simulator with its random stimulus.
# usage: formal_sim.sh BUILD_DIR [SEED]
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
build=${1:-build/formal_sim}
seed=${2:-1}
mkdir -p "$build"
build=$(cd "$build" && pwd)

passed=0
failed=0
for list in "$root"/formal/*.f; do
  name=$(basename "$list" .f)
  log="$build/$name.log"
  # Poppy exits non-zero on a failed assertion or $error
  (cd "$build" && poppy sim -F "$list" --top "${name}_check" --seed "$seed") > "$log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && ! grep -q 'ERROR' "$log" && grep -q 'no assertion failed' "$log"; then
    passed=$((passed + 1))
    echo "$name: PASS"
  else
    failed=$((failed + 1))
    echo "$name: FAIL"
    grep -m 5 'ERROR' "$log"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
