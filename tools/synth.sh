#!/usr/bin/env bash
# Synthesizes the block at full size to the slow corner of IHP SG13G2 and keeps the log with its path estimate.
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1; filelist=$2; out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
mkdir -p "$out"
gatesyn "$root/tools/synth.tcl" "$top" "$filelist" "$out" 2>&1 | tee "$out/synth.log"
grep -q "FLOW-040" "$out/synth.log"

# Cells, registers and area of each unit, from the flat netlist
{
  echo
  echo "Cells by unit"
  python3 "$root/syn/unit_table.py" "$out/$top.v" \
    "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib" \
    "$kit"/sg13g2_sram/lib/RM_IHPSG13_1P_*x64_c2_bm_bist_slow_1p08V_125C.lib
} | tee -a "$out/synth.log"
