#!/usr/bin/env bash
# Proves a mutant of ../table.tsv equal to the original module with eqy.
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

  # MUTATED COPY
  python3 - "$root/dv/mutants/table.tsv" "$id" "$work/src" <<'PY'
import csv, sys
from pathlib import Path
table, wanted, src = sys.argv[1], sys.argv[2], Path(sys.argv[3])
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
(src / "mutant.sv").write_text("".join(lines))
PY

  # PROOF
  # eqy reads the design files from the folder it starts in. A proof still open
  # after EQY_WALL seconds ends with the exit status 124 of timeout.
  status=0
  (cd "$work/src" && timeout "${EQY_WALL:-300}" eqy -j "${EQY_JOBS:-$(nproc)}" -f -d "$work/eqy" "$here/m$id.eqy") > "$work/eqy.log" 2>&1 \
    || status=$?
  # The work folder that eqy names on each line is left out of the kept result
  grep -E "designs equivalent|Failed to prove|Could not prove|DONE|ERROR|Keyboard interrupt" "$work/eqy.log" \
    | sed -E 's/ \[[^]]*\]//' > "$here/m$id.result" || true
  echo "exit $status" >> "$here/m$id.result"
  echo "m$id: exit $status"
done
