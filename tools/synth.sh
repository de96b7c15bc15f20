#!/usr/bin/env bash
# Synthesizes the block at full size to the slow corner of IHP SG13G2 and keeps the log with its path estimate.
# usage: synth.sh TOP FILELIST OUTDIR
set -euo pipefail
top=$1; filelist=$2; out=$3
root=$(cd "$(dirname "$0")/.." && pwd)
: "${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}"
mkdir -p "$out"
gatesyn "$root/tools/synth.tcl" "$top" "$filelist" "$out" 2>&1 | tee "$out/synth.log"
grep -q "FLOW-040" "$out/synth.log"
