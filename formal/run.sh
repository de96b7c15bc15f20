#!/usr/bin/env bash
# Runs every proof in formal/ and fails on any failed or undecided one.
# usage: run.sh BUILD_DIR [NAME...]
set -uo pipefail

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/formal}
shift || true
mkdir -p "$build"
build=$(cd "$build" && pwd)

if [ "$#" -gt 0 ]; then
  names=("$@")
else
  names=()
  for file in "$here"/*.sby; do
    names+=("$(basename "$file" .sby)")
  done
fi

# PROOFS
# Every proof runs at once on its own core; the results are read when all have ended.
for name in "${names[@]}"; do
  (
    start=$(date +%s)
    # sby takes the paths in [files] from the folder it runs in
    (cd "$here" && sby -f -d "$build/$name" "$name.sby") > "$build/$name.log" 2>&1
    echo "$? $(( $(date +%s) - start ))" > "$build/$name.status"
  ) &
done
wait

# RESULTS
passed=0
failed=0
for name in "${names[@]}"; do
  log="$build/$name.log"
  read -r status seconds < "$build/$name.status"
  mode=$(awk '$1 == "mode" {print $2}' "$here/$name.sby")
  depth=$(awk '$1 == "depth" {print $2}' "$here/$name.sby")
  # Only a PASS counts. A timeout, an unknown or an error is a failure.
  if [ "$status" -eq 0 ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    result=PASS
    passed=$((passed + 1))
  else
    result=$(grep -o 'DONE ([A-Z]*' "$log" | tail -n 1 | cut -c7-)
    result=${result:-ERROR}
    failed=$((failed + 1))
    grep -E 'Assert failed|failed assertion|ERROR' "$log" | head -n 5
  fi
  printf '%-12s %-5s %-5s %-4s %4ss\n' "$name" "$mode" "${depth:--}" "$result" "$seconds"
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
