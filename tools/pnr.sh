#!/usr/bin/env bash
# Lays out one unit: gatesyn, the stock OpenROAD flow on laypnr, and eqcheck of the routed netlist against the RTL.
# usage: pnr.sh UNIT OUTDIR [PARAMETER=VALUE ..]
set -uo pipefail
unit=$1; out=$2; shift 2
top=mdr_$unit
root=$(cd "$(dirname "$0")/.." && pwd)
: "${PDK_ROOT:?PDK_ROOT must name the folder of the process kits}"
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
mkdir -p "$out"
out=$(cd "$out" && pwd)
rm -rf "$out/synth" "$out/flow" "$out/equiv" "$out/equivalence.txt"
kit=$PDK_ROOT/ihp-sg13g2/libs.ref
sram_libs=("$kit"/sg13g2_sram/lib/RM_IHPSG13_1P_*x64_c2_bm_bist_slow_1p08V_125C.lib)

# SYNTHESIS
params=("$@")
if ! gatesyn "$root/tools/synth_unit.tcl" "$top" rtl/mdr_rast.f pnr/mdr_unit.sdc "$out/synth" "${params[@]}" \
     > "$out/synth.log" 2>&1; then
  echo "$unit: synthesis failed, see $out/synth.log"
  exit 1
fi
grep "FLOW-040" "$out/synth.log"

# LAYOUT
# The second call names the copied netlist and constraints as old, so that make does not run synthesis again.
mkdir -p "$out/flow"
results=$out/flow/results/ihp-sg13g2/$top/base
# The flow runs its stages in order: a parallel make of the layout list must not reach it.
flow=(env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$out/flow" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/pnr/config.mk" WORK_HOME="$out/flow"
      OPENROAD_EXE="$(command -v laypnr)" PNR_TOP="$top" PNR_NETLIST="$out/synth/$top.v"
      POST_DETAIL_ROUTE_TCL="$root/tools/pnr_route_repair.tcl" NUM_CORES="${PNR_CORES:-3}")
start=$SECONDS
"${flow[@]}" synth > "$out/flow.log" 2>&1 &&
  "${flow[@]}" -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" finish >> "$out/flow.log" 2>&1
status=$?
echo "$unit: layout took $((SECONDS - start)) s, exit $status"
if [ "$status" -ne 0 ]; then
  tail -20 "$out/flow.log"
  exit 1
fi

# EQUIVALENCE
# The routed netlist is proved equal to the synthesized one, and that one to the RTL with the
# stages of synthesis as hints. A direct proof of the routed netlist against the RTL found no
# relation between the registers within 900 s on the smallest unit.
# eqcheck refuses inputs in its working folder, so they lie one folder below it.
equiv=$out/equiv
mkdir -p "$equiv/in"
cp "$out/synth/$top.v" "$equiv/in/synth.v"
cp "$results/6_final.v" "$equiv/in/routed.v"
cp -r "$out/synth/stages" "$equiv/in/stages"
cp "$kit/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib" "${sram_libs[@]}" "$equiv/in/"
ref_params=()
for param in "${params[@]}"; do
  ref_params+=(-G "$param")
done
lib_args=()
for lib in "$equiv"/in/*.lib; do
  lib_args+=(--lib "$lib")
done
if ! (cd "$root" && gatesyn ref --top "$top" -D MDR_SRAM_MACROS=1 --ignore-assertions "${ref_params[@]}" \
        "${lib_args[@]}" -F rtl/mdr_rast.f rtl/mdr_sram_macro.sv -o "$equiv/in/ref.v" \
        --findings "$equiv/in/findings.txt") > "$equiv/ref.log" 2>&1; then
  echo "exit 4" > "$out/equivalence.txt"
  echo "$unit: no reference for the equivalence check, see $equiv/ref.log"
  exit 1
fi
libs=$(cd "$equiv" && printf "'%s', " in/*.lib)

write_job() {
  local name=$1 golden=$2 candidate=$3
  shift 3
  {
    echo "input_paths:"
    echo "  - [$golden]"
    echo "  - [$candidate]"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [${libs%, }]"
    echo "mode: replace"
    echo "reset: {rst_ni: 0}"
    echo "reset_cycles: 2"
    echo "clock: ['clk_i']"
    echo "budget_wall_s: ${EQUIV_BUDGET:-1800}"
    echo "threads: 2"
    echo "report_json: '$name.json'"
    printf '%s\n' "$@"
  } > "$equiv/$name.yaml"
}
# The findings name reads past the end of arrays, which the RTL leaves unknown, hence dont_care
write_job rtl_synth "'in/ref.v', 'in/ref.v.boxes'" "'in/synth.v', 'in/ref.v.boxes'" \
  "golden_x: dont_care" "coarse_cells: true" "hints: ['in/stages']"
write_job synth_routed "'in/synth.v', 'in/ref.v.boxes'" "'in/routed.v', 'in/ref.v.boxes'"

verdict=0
for job in rtl_synth synth_routed; do
  start=$SECONDS
  (cd "$equiv" && eqcheck --config "$job.yaml") > "$equiv/$job.log" 2>&1
  status=$?
  echo "$unit: equivalence $job took $((SECONDS - start)) s, exit $status"
  grep -E "Verdict" "$equiv/$job.log"
  if [ "$verdict" -eq 0 ]; then
    verdict=$status
  fi
done
echo "exit $verdict" > "$out/equivalence.txt"
