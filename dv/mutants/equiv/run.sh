#!/usr/bin/env bash
# Proves a mutant of ../table.tsv equivalent to the original, with eqy or with a SymbiYosys miter.
# usage: run.sh BUILD_DIR ID...
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=$1
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)

for id in "$@"; do
  work="$build/m$id"
  rm -rf "$work"
  mkdir -p "$work/src"
  cp "$root"/rtl/mdr_*.sv "$work/src/"

  # A miter harness beside this script takes the mutated module under its own name
  miter=0
  if [ -f "$here/m$id.sby" ]; then
    miter=1
    cp "$here/m${id}_check.sv" "$work/src/"
  fi

  # MUTATED COPY
  python3 - "$root/dv/mutants/table.tsv" "$id" "$work/src" "$miter" <<'PY'
import csv, sys
from pathlib import Path
table, wanted, src, miter = sys.argv[1], sys.argv[2], Path(sys.argv[3]), sys.argv[4] == "1"
row = next(r for r in csv.DictReader(open(table), delimiter="\t") if r["id"] == wanted)
lines = (src / row["file"]).read_text().splitlines(keepends=True)
number = int(row["line"])
if number > len(lines) or lines[number - 1].strip() != row["old"]:
    # A line that moved is found again by its text when it occurs once in the file
    places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
    assert len(places) == 1, f"line {number} of {row['file']} is gone"
    number = places[0]
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + row["new"] + "\n"
if miter:
    module = Path(row["file"]).stem
    header = [index for index, text in enumerate(lines) if text.rstrip() == f"module {module}"]
    assert len(header) == 1, f"no single header of {module}"
    lines[header[0]] = f"module {module}_mutant\n"
(src / "mutant.sv").write_text("".join(lines))
PY

  # PROOF
  # Both tools read the design files from the folder they start in. A proof
  # still open after the wall limit ends with the exit status 124 of timeout.
  status=0
  if [ "$miter" -eq 1 ]; then
    # The tasks of a miter run one after the other, each with its own wall limit
    tasks=$(awk '/^\[/ {section = $0; next} section == "[tasks]" && NF {print $1}' "$here/m$id.sby")
    : > "$here/m$id.result"
    for task in ${tasks:-""}; do
      step=0
      (cd "$work/src" && timeout "${SBY_WALL:-600}" sby -f -d "$work/sby_${task:-all}" "$here/m$id.sby" $task) \
        > "$work/proof_${task:-all}.log" 2>&1 || step=$?
      [ "$step" -eq 0 ] || status=$step
      # The work folder that the tool names on each line is left out of the kept result
      grep -E "summary|DONE|ERROR|Keyboard interrupt" "$work/proof_${task:-all}.log" \
        | sed -E "s/ \[[^]]*\]/ ${task:+$task:}/" >> "$here/m$id.result" || true
    done
  else
    (cd "$work/src" && timeout "${EQY_WALL:-300}" eqy -j "${EQY_JOBS:-$(nproc)}" -f -d "$work/eqy" "$here/m$id.eqy") \
      > "$work/proof.log" 2>&1 || status=$?
    # The work folder that eqy names on each line is left out of the kept result
    grep -E "designs equivalent|Failed to prove|Could not prove|DONE|ERROR|Keyboard interrupt" "$work/proof.log" \
      | sed -E 's/ \[[^]]*\]//' > "$here/m$id.result" || true
  fi
  echo "exit $status" >> "$here/m$id.result"
  echo "m$id: exit $status"
done
