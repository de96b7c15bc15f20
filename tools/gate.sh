#!/usr/bin/env bash
# Runs the gate-level frame of dv/gate on a netlist of the top in Poppy, from unknown start values.
# usage: gate.sh NETLIST OUTDIR
set -euo pipefail
netlist=$(cd "$(dirname "$1")" && pwd)/$(basename "$1"); out=$2
root=$(cd "$(dirname "$0")/.." && pwd)
: "${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/case"
python3 "$root/dv/gate/gate_case.py" prepare "$out/case"

{
  echo "$netlist"
  echo "$kit/sg13g2_stdcell/verilog/sg13g2_stdcell.v"
  echo "$kit/sg13g2_stdcell/verilog/sg13g2_udp.v"
  for words in 64 256 512 1024 2048; do
    echo "$kit/sg13g2_sram/verilog/RM_IHPSG13_1P_${words}x64_c2_bm_bist.v"
  done
  echo "$kit/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v"
  echo "$root/dv/gate/tb_gate.sv"
} > "$out/files.f"

# One thread for both build and run: the default build of the full-size netlist ran out of
# memory at 7 GB, while one thread takes 2.5 GB. Poppy starts in four states, so every
# register starts unknown.
status=0
(cd "$out" && poppy sim -F files.f --top tb_gate -nospecify --timescale 1ns/1ps --threads 1 --build-threads 1 \
   +case=case) > "$out/sim.log" 2>&1 || status=$?
grep -E "reset from unknown|fence written|frame done|Error|error" "$out/sim.log" | head -20 || true
if [ "$status" -ne 0 ]; then
  echo "gate-level run failed with exit $status, see $out/sim.log"
  exit 1
fi
python3 "$root/dv/gate/gate_case.py" check "$out/case"
