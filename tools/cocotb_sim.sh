#!/usr/bin/env bash
# Runs one cocotb test module on the team simulator and fails on any failed or missing test.
# usage: cocotb_sim.sh BUILD_DIR TOPLEVEL TEST_MODULE TEST_DIR FILELIST [extra simulator args]
set -euo pipefail
build=$1; top=$2; module=$3; testdir=$4; filelist=$5; shift 5
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
testdir=$(cd "$testdir" && pwd)
py=$(python3 -c 'import sys; print(sys.executable)')
vpi=$(cocotb-config --lib-name-path vpi icarus)
results="$build/results_${module}.xml"
rm -f "$results"
(
  cd "$build"
  PYTHONPATH="$testdir:$root/dv/tb${PYTHONPATH:+:$PYTHONPATH}" \
  COCOTB_TEST_MODULES="$module" COCOTB_TOPLEVEL="$top" TOPLEVEL_LANG=verilog \
  PYGPI_PYTHON_BIN="$py" GPI_USERS="$(cocotb-config --libpython);$(python3 -m cocotb_tools.config --pygpi-entry-point)" \
  COCOTB_RESULTS_FILE="$results" \
  poppy sim --stop-after-errors 1 -F "$root/$filelist" --top "$top" --timescale 1ns/1ps -vpi "$vpi" "$@"
) > "$build/${module}.log" 2>&1 || true
python3 "$root/tools/cocotb_results.py" "$results" "$build/${module}.log"
